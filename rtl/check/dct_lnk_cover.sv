// Cover points of the link alignment modes
//
// Bound into dct_lnk. Each point names the test plan case that must reach it.

module dct_lnk_cover (
    input logic clk,
    input logic rst_n,
    input logic lnk_cfg_locked,
    input logic align_lnk_exchange
);

  // A lock in each mode (top_latency on duplicated links, top_exchange_latency in
  // exchange mode)
  c_lock_duplicated :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(lnk_cfg_locked) && !align_lnk_exchange);

  c_lock_exchange :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(lnk_cfg_locked) && align_lnk_exchange);

endmodule

bind dct_lnk dct_lnk_cover u_dct_lnk_cover (
    .clk               (clk),
    .rst_n             (rst_n),
    .lnk_cfg_locked    (lnk_cfg_locked),
    .align_lnk_exchange(align_lnk_exchange)
);
