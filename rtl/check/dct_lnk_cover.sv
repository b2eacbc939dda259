// Cover points of the link alignment modes and of the exchange outputs
//
// Bound into dct_lnk. Each point names the test plan case that must reach it.

module dct_lnk_cover
  import dct_pkg::*;
#(
    parameter  int CORE     = 16,
    localparam int HX_LANES = hx_lanes(CORE)
) (
    input logic                clk,
    input logic                rst_n,
    input logic                lnk_cfg_locked,
    input logic                align_lnk_exchange,
    input logic [ HX_DIRS-1:0] cfg_lnk_hx_tx_en,
    input logic [HX_LANES-1:0] hx_valid
);

  // A lock in each mode (top_hx_duplicated_latency on duplicated links,
  // top_hx_latency in exchange mode)
  c_lock_duplicated :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(lnk_cfg_locked) && !align_lnk_exchange);

  c_lock_exchange :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(lnk_cfg_locked) && align_lnk_exchange);

  // A valid word forwarded on an exchange output of every direction while its
  // TX_EN bit is set (top_hx_tx_en). The enable of the cycle before counts,
  // because the output register takes it one cycle after the port word.
  logic [HX_DIRS-1:0] tx_en_q;
  logic [HX_DIRS-1:0] direction_forwarded;

  always_ff @(posedge clk) begin
    tx_en_q <= cfg_lnk_hx_tx_en;
  end

  always_comb begin
    direction_forwarded = '0;
    for (int index = 0; index < HX_LANES; index++) begin
      if (hx_valid[index] && tx_en_q[hx_output_dir(CORE, index)]) begin
        direction_forwarded[hx_output_dir(CORE, index)] = 1'b1;
      end
    end
  end

  c_tx_eta_plus :
  cover property (@(posedge clk) disable iff (!rst_n) direction_forwarded[HX_DIR_ETA_PLUS]);

  c_tx_eta_minus :
  cover property (@(posedge clk) disable iff (!rst_n) direction_forwarded[HX_DIR_ETA_MINUS]);

  c_tx_phi_plus :
  cover property (@(posedge clk) disable iff (!rst_n) direction_forwarded[HX_DIR_PHI_PLUS]);

  c_tx_phi_minus :
  cover property (@(posedge clk) disable iff (!rst_n) direction_forwarded[HX_DIR_PHI_MINUS]);

  c_tx_eta_plus_phi_plus :
  cover property (@(posedge clk) disable iff (!rst_n) direction_forwarded[HX_DIR_ETA_PLUS_PHI_PLUS]);

  c_tx_eta_minus_phi_plus :
  cover property (@(posedge clk) disable iff (!rst_n) direction_forwarded[HX_DIR_ETA_MINUS_PHI_PLUS]);

  c_tx_eta_plus_phi_minus :
  cover property (@(posedge clk) disable iff (!rst_n) direction_forwarded[HX_DIR_ETA_PLUS_PHI_MINUS]);

  c_tx_eta_minus_phi_minus :
  cover property (@(posedge clk) disable iff (!rst_n)
      direction_forwarded[HX_DIR_ETA_MINUS_PHI_MINUS]);

endmodule

bind dct_lnk dct_lnk_cover #(
    .CORE(CORE)
) u_dct_lnk_cover (
    .clk               (clk),
    .rst_n             (rst_n),
    .lnk_cfg_locked    (lnk_cfg_locked),
    .align_lnk_exchange(align_lnk_exchange),
    .cfg_lnk_hx_tx_en  (cfg_lnk_hx_tx_en),
    .hx_valid          (hx_valid)
);
