// Deskew tap range and relock rules of dct_lnk_lane

module dct_lnk_lane_chk
  import dct_pkg::*;
  import dct_lnk_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   align_lane_exchange,
    input logic                   align_lane_lock,
    input logic                   align_lane_unlock,
    input logic                   timing_lane_relock,
    input logic                   cfg_lane_mask,
    input logic [DESKEW_TAPS-1:0] position_bc0,
    input logic                   relock_take,
    input logic [      TAP_W-1:0] relock_tap,
    input logic [      TAP_W-1:0] tap_q,
    input logic                   aligned_q
);

  int   span;
  int   range_end;
  logic header_in_range;
  logic newer_header;

  assign span = align_lane_exchange ? DESKEW_SPAN_EXCHANGE : DESKEW_SPAN_DUPLICATED;
  assign range_end = 2 * span;

  always_comb begin
    header_in_range = 1'b0;
    newer_header = 1'b0;
    for (int position = 0; position < DESKEW_TAPS; position++) begin
      if (position <= range_end && position_bc0[position]) begin
        header_in_range = 1'b1;
        if (position < int'(relock_tap)) begin
          newer_header = 1'b1;
        end
      end
    end
  end

  // Every tap of an aligned lane within 0 to 2S of the mode held since the lock
  a_tap_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) aligned_q |-> int'(tap_q) <= range_end);

  // A relock only at a BCN 0 crossing, on an unmasked lane with a header in range
  a_relock_when_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      relock_take == (timing_lane_relock && !cfg_lane_mask && header_in_range));

  // The new tap holds a header in range. An aligned lane whose tap holds a header
  // keeps it, and otherwise no header is newer than the one taken.
  a_relock_tap_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      relock_take |-> int'(relock_tap) <= range_end && position_bc0[relock_tap]);

  a_relock_keeps_tap :
  assert property (@(posedge clk) disable iff (!rst_n)
      relock_take && aligned_q && position_bc0[tap_q] && int'(tap_q) <= range_end
      |-> relock_tap == tap_q);

  a_relock_newest :
  assert property (@(posedge clk) disable iff (!rst_n)
      relock_take && !(aligned_q && position_bc0[tap_q]) |-> !newer_header);

  a_relock_aligns :
  assert property (@(posedge clk) disable iff (!rst_n)
      relock_take && !align_lane_unlock && !align_lane_lock |=> aligned_q && tap_q == $past(
      relock_tap
  ));

endmodule

bind dct_lnk_lane dct_lnk_lane_chk u_dct_lnk_lane_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .align_lane_exchange(align_lane_exchange),
    .align_lane_lock    (align_lane_lock),
    .align_lane_unlock  (align_lane_unlock),
    .timing_lane_relock (timing_lane_relock),
    .cfg_lane_mask      (cfg_lane_mask),
    .position_bc0       (position_bc0),
    .relock_take        (relock_take),
    .relock_tap         (relock_tap),
    .tap_q              (tap_q),
    .aligned_q          (aligned_q)
);
