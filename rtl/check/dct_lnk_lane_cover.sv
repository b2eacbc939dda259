// Cover points of the lane joins and of the lane ID expectation
//
// Bound into every dct_lnk_lane, so a point counts over the lanes. Each point names
// the test plan case that must reach it.

module dct_lnk_lane_cover
  import dct_pkg::*;
  import dct_lnk_pkg::*;
#(
    parameter int CORE    = 16,
    parameter int LANE_ID = 0
) (
    input logic             clk,
    input logic             rst_n,
    input logic             align_lane_exchange,
    input logic             cfg_lane_rx_en,
    input logic             align_lane_lock,
    input logic [TAP_W-1:0] align_lane_lock_tap,
    input logic             align_lane_lock_aligned,
    input logic             relock_take,
    input logic [TAP_W-1:0] relock_tap,
    input logic             aligned_q,
    input logic             timing_lane_check,
    input logic             frame_bad_s1
);

  localparam int DIRECTION = hx_lane_dir(CORE, LANE_ID);

  logic received_good;

  assign received_good = timing_lane_check && aligned_q && !frame_bad_s1 && cfg_lane_rx_en;

  // A lane absent at the lock joins at the earliest tap, 2S, in each mode (top_hx_join)
  c_join_earliest_tap_duplicated :
  cover property (@(posedge clk) disable iff (!rst_n)
      relock_take && !aligned_q && !align_lane_exchange
      && relock_tap == TAP_W'(2 * DESKEW_SPAN_DUPLICATED));

  c_join_earliest_tap_exchange :
  cover property (@(posedge clk) disable iff (!rst_n)
      relock_take && !aligned_q && align_lane_exchange
      && relock_tap == TAP_W'(2 * DESKEW_SPAN_EXCHANGE));

  // A link of latency h + 1 aligned at an exchange-mode lock. With the detector
  // lanes within DESKEW_MAX words of each other and every link at h, no lane comes
  // later than the window's offset DESKEW_MAX, so a halo lane at tap 0 (the
  // window's last offset, DESKEW_SPAN_EXCHANGE words after its first) can only
  // come over a link of h + 1 (top_hx_latency).
  if (DIRECTION != HX_DIR_NONE) begin : g_halo
    c_hop_late_aligned :
    cover property (@(posedge clk) disable iff (!rst_n)
        align_lane_lock && align_lane_exchange && cfg_lane_rx_en && align_lane_lock_aligned
        && align_lane_lock_tap == '0);
  end

  // A good frame with the source ID on a halo lane of every direction whose RX_EN
  // bit is set (top_hx_latency)
  if (DIRECTION == HX_DIR_ETA_PLUS) begin : g_eta_plus
    c_rx_eta_plus :
    cover property (@(posedge clk) disable iff (!rst_n) received_good);
  end
  if (DIRECTION == HX_DIR_ETA_MINUS) begin : g_eta_minus
    c_rx_eta_minus :
    cover property (@(posedge clk) disable iff (!rst_n) received_good);
  end
  if (DIRECTION == HX_DIR_PHI_PLUS) begin : g_phi_plus
    c_rx_phi_plus :
    cover property (@(posedge clk) disable iff (!rst_n) received_good);
  end
  if (DIRECTION == HX_DIR_PHI_MINUS) begin : g_phi_minus
    c_rx_phi_minus :
    cover property (@(posedge clk) disable iff (!rst_n) received_good);
  end
  if (DIRECTION == HX_DIR_ETA_PLUS_PHI_PLUS) begin : g_eta_plus_phi_plus
    c_rx_eta_plus_phi_plus :
    cover property (@(posedge clk) disable iff (!rst_n) received_good);
  end
  if (DIRECTION == HX_DIR_ETA_MINUS_PHI_PLUS) begin : g_eta_minus_phi_plus
    c_rx_eta_minus_phi_plus :
    cover property (@(posedge clk) disable iff (!rst_n) received_good);
  end
  if (DIRECTION == HX_DIR_ETA_PLUS_PHI_MINUS) begin : g_eta_plus_phi_minus
    c_rx_eta_plus_phi_minus :
    cover property (@(posedge clk) disable iff (!rst_n) received_good);
  end
  if (DIRECTION == HX_DIR_ETA_MINUS_PHI_MINUS) begin : g_eta_minus_phi_minus
    c_rx_eta_minus_phi_minus :
    cover property (@(posedge clk) disable iff (!rst_n) received_good);
  end

endmodule

bind dct_lnk_lane dct_lnk_lane_cover #(
    .CORE   (CORE),
    .LANE_ID(LANE_ID)
) u_dct_lnk_lane_cover (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .align_lane_exchange    (align_lane_exchange),
    .cfg_lane_rx_en         (cfg_lane_rx_en),
    .align_lane_lock        (align_lane_lock),
    .align_lane_lock_tap    (align_lane_lock_tap),
    .align_lane_lock_aligned(align_lane_lock_aligned),
    .relock_take            (relock_take),
    .relock_tap             (relock_tap),
    .aligned_q              (aligned_q),
    .timing_lane_check      (timing_lane_check),
    .frame_bad_s1           (frame_bad_s1)
);
