// Lock bound and taps of dct_lnk_align

module dct_lnk_align_chk
  import dct_pkg::*;
  import dct_lnk_pkg::*;
#(
    parameter int LANES = 36
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic [       LANES-1:0]            lane_align_bc0_s0,
    input logic [       LANES-1:0]            cfg_lnk_lane_mask,
    input logic                               cfg_lnk_resync,
    input logic                               collect_open,
    input logic                               align_all_locked,
    input logic                               align_lane_lock,
    input logic [       LANES-1:0][TAP_W-1:0] align_lane_lock_tap,
    input logic [       LANES-1:0]            align_lane_lock_aligned,
    input logic [WORD_INDEX_W-1:0]            align_timing_lock_word
);

  localparam int LOCK_CYCLE = 11;
  localparam int AGE_W = $clog2(LOCK_CYCLE + 1);

  // Arrival offsets of the event's first headers. An event is followed only
  // while the mask holds and no resync or other lock cuts it short.
  logic pending_q;
  logic [AGE_W-1:0] age_q;
  logic [LANES-1:0] arrived_q;
  logic [LANES-1:0] late_q;
  logic [LANES-1:0][TAP_W-1:0] offset_q;
  logic [LANES-1:0] mask_q;
  logic lock_due;
  logic taps_match;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      age_q     <= '0;
      arrived_q <= '0;
      late_q    <= '0;
      offset_q  <= '0;
      mask_q    <= '0;
    end else if (collect_open) begin
      pending_q <= !cfg_lnk_resync && !align_lane_lock;
      age_q     <= AGE_W'(1);
      arrived_q <= lane_align_bc0_s0;
      late_q    <= '0;
      offset_q  <= '0;
      mask_q    <= cfg_lnk_lane_mask;
    end else if (pending_q) begin
      pending_q <= !cfg_lnk_resync && !align_lane_lock && (cfg_lnk_lane_mask == mask_q) &&
          (age_q != AGE_W'(LOCK_CYCLE));
      age_q <= age_q + 1'b1;
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane_align_bc0_s0[lane] && !arrived_q[lane] && !late_q[lane]) begin
          if (age_q <= AGE_W'(DESKEW_MAX)) begin
            arrived_q[lane] <= 1'b1;
            offset_q[lane]  <= TAP_W'(age_q);
          end else if (age_q < AGE_W'(WORDS_PER_XING)) begin
            late_q[lane] <= 1'b1;
          end
        end
      end
    end
  end

  // Due when every unmasked lane's first header lies in the first window
  assign lock_due = pending_q && (age_q == AGE_W'(LOCK_CYCLE)) && !cfg_lnk_resync &&
      (cfg_lnk_lane_mask == mask_q) && (&(arrived_q | mask_q)) && !(|late_q);

  always_comb begin
    taps_match = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (align_lane_lock_aligned[lane] != arrived_q[lane]) begin
        taps_match = 1'b0;
      end
      if (arrived_q[lane] && (align_lane_lock_tap[lane] != TAP_W'(DESKEW_MAX) - offset_q[lane])) begin
        taps_match = 1'b0;
      end
    end
  end

  // Lock 11 cycles after the first header, with R = first header cycle + 4
  a_lock_within_bound :
  assert property (@(posedge clk) disable iff (!rst_n) lock_due |-> align_lane_lock);

  a_lock_taps :
  assert property (@(posedge clk) disable iff (!rst_n) lock_due |-> taps_match);

  a_lock_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      lock_due |-> (align_timing_lock_word == WORD_INDEX_W'(LOCK_CYCLE - DESKEW_MAX)));

  a_locked_after_lock :
  assert property (@(posedge clk) disable iff (!rst_n)
      (align_lane_lock && !cfg_lnk_resync) |=> align_all_locked);

endmodule

bind dct_lnk_align dct_lnk_align_chk #(
    .LANES(LANES)
) u_dct_lnk_align_chk (
    .clk(clk),
    .rst_n(rst_n),
    .lane_align_bc0_s0(lane_align_bc0_s0),
    .cfg_lnk_lane_mask(cfg_lnk_lane_mask),
    .cfg_lnk_resync(cfg_lnk_resync),
    .collect_open(collect_open),
    .align_all_locked(align_all_locked),
    .align_lane_lock(align_lane_lock),
    .align_lane_lock_tap(align_lane_lock_tap),
    .align_lane_lock_aligned(align_lane_lock_aligned),
    .align_timing_lock_word(align_timing_lock_word)
);
