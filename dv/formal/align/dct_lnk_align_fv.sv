// Formal harness of the lane aligner with a few lanes
module dct_lnk_align_fv
  import dct_pkg::*;
  import dct_lnk_pkg::*;
#(
    parameter int LANES = 3
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               mem_all_clear_done,
    input logic [LANES-1:0]                   cfg_lnk_lane_mask,
    input logic                               cfg_lnk_resync,
    input logic                               cfg_lnk_force_lock,
    input logic                               timing_align_issue,
    input logic                               fv_orbit_start,
    input logic [LANES-1:0][TAP_W-1:0]        fv_skew
);

  localparam int LOCK_CYCLE = 11;
  localparam int ORBIT_GAP = int'(ORBIT_LEN_MIN) * WORDS_PER_XING;
  localparam int GAP_W = $clog2(ORBIT_GAP + 1);
  localparam int AGE_W = $clog2(LOCK_CYCLE + 2);

  logic [LANES-1:0]                   lane_align_bc0_s0;
  logic                               align_all_locked;
  logic                               align_cfg_seeking;
  logic                               align_cfg_force_pending;
  logic                               align_lane_lock;
  logic [LANES-1:0][       TAP_W-1:0] align_lane_lock_tap;
  logic [LANES-1:0]                   align_lane_lock_aligned;
  logic [WORD_INDEX_W-1:0]            align_timing_lock_word;

  dct_lnk_align #(
      .LANES(LANES)
  ) u_align (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .lnk_align_ready        (mem_all_clear_done),
      .lane_align_bc0_s0      (lane_align_bc0_s0),
      .cfg_lnk_lane_mask      (cfg_lnk_lane_mask),
      .cfg_lnk_resync         (cfg_lnk_resync),
      .cfg_lnk_force_lock     (cfg_lnk_force_lock),
      .timing_align_issue     (timing_align_issue),
      .align_all_locked       (align_all_locked),
      .align_cfg_seeking      (align_cfg_seeking),
      .align_cfg_force_pending(align_cfg_force_pending),
      .align_lane_lock        (align_lane_lock),
      .align_lane_lock_tap    (align_lane_lock_tap),
      .align_lane_lock_aligned(align_lane_lock_aligned),
      .align_timing_lock_word (align_timing_lock_word)
  );

  // Start in reset
  logic fv_started = 1'b0;
  always_ff @(posedge clk) fv_started <= 1'b1;
  always_comb if (!fv_started) assume (!rst_n);

  // Lane sources: each lane has a fixed skew of 0 to 4 and sends one BC0 header
  // per orbit, and an orbit is at least ORBIT_LEN_MIN crossings. The lane gates
  // the header of a masked lane, and the mask holds still.
  logic [LANES-1:0][TAP_W-1:0] fv_skew_q;
  logic [LANES-1:0]            fv_mask_q;
  logic [DESKEW_MAX:0]         fv_orbit_history;
  logic [DESKEW_MAX:1]         fv_orbit_history_q;
  logic [GAP_W-1:0]            fv_gap_q;

  always_ff @(posedge clk) begin
    fv_skew_q <= fv_skew;
    fv_mask_q <= cfg_lnk_lane_mask;
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      assume (fv_skew[lane] <= TAP_W'(DESKEW_MAX));
    end
    if (fv_started) begin
      assume (fv_skew == fv_skew_q);
      assume (cfg_lnk_lane_mask == fv_mask_q);
    end
    if (fv_orbit_start) assume (fv_gap_q == GAP_W'(ORBIT_GAP));
  end

  always_ff @(posedge clk) begin
    if (!fv_started) begin
      fv_gap_q <= GAP_W'(ORBIT_GAP);
      fv_orbit_history_q <= '0;
    end else begin
      fv_orbit_history_q <= fv_orbit_history[DESKEW_MAX-1:0];
      if (fv_orbit_start) begin
        fv_gap_q <= GAP_W'(1);
      end else if (fv_gap_q != GAP_W'(ORBIT_GAP)) begin
        fv_gap_q <= fv_gap_q + 1'b1;
      end
    end
  end

  assign fv_orbit_history = {fv_orbit_history_q, fv_orbit_start};

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_align_bc0_s0[lane] = 1'b0;
      for (int skew = 0; skew <= DESKEW_MAX; skew++) begin
        if (fv_skew[lane] == TAP_W'(skew) && fv_orbit_history[skew]) begin
          lane_align_bc0_s0[lane] = !cfg_lnk_lane_mask[lane];
        end
      end
    end
  end

  // First header of an orbit, and the arrival offsets after it
  logic [DESKEW_MAX-1:0]              fv_header_q;
  logic                               fv_first_header;
  logic                               fv_pending_q;
  logic [AGE_W-1:0]                   fv_age_q;
  logic [LANES-1:0]                   fv_arrived_q;
  logic [LANES-1:0][TAP_W-1:0]        fv_offset_q;

  always_ff @(posedge clk) begin
    if (!fv_started) fv_header_q <= '0;
    else fv_header_q <= {fv_header_q[DESKEW_MAX-2:0], |lane_align_bc0_s0};
  end

  assign fv_first_header = |lane_align_bc0_s0 && !(|fv_header_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_pending_q <= 1'b0;
      fv_age_q     <= '0;
      fv_arrived_q <= '0;
      fv_offset_q  <= '0;
    end else if (fv_first_header && align_cfg_seeking && !cfg_lnk_resync) begin
      fv_pending_q <= 1'b1;
      fv_age_q     <= AGE_W'(1);
      fv_arrived_q <= lane_align_bc0_s0;
      fv_offset_q  <= '0;
    end else if (fv_pending_q) begin
      fv_pending_q <= !cfg_lnk_resync && (fv_age_q != AGE_W'(LOCK_CYCLE + 1));
      fv_age_q     <= fv_age_q + 1'b1;
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane_align_bc0_s0[lane] && !fv_arrived_q[lane] && fv_age_q <= AGE_W'(DESKEW_MAX)) begin
          fv_arrived_q[lane] <= 1'b1;
          fv_offset_q[lane]  <= TAP_W'(fv_age_q);
        end
      end
    end
  end

  // Lock 11 cycles after the first header, with R = first header cycle + 4
  always_comb begin
    if (rst_n && fv_pending_q && !cfg_lnk_resync && fv_age_q == AGE_W'(LOCK_CYCLE)) begin
      assert (align_lane_lock);
      assert (align_timing_lock_word == WORD_INDEX_W'(LOCK_CYCLE - DESKEW_MAX));
      for (int lane = 0; lane < LANES; lane++) begin
        assert (align_lane_lock_aligned[lane] == !cfg_lnk_lane_mask[lane]);
        if (!cfg_lnk_lane_mask[lane]) begin
          assert (align_lane_lock_tap[lane] == TAP_W'(DESKEW_MAX) - fv_offset_q[lane]);
        end
      end
    end
    if (rst_n && fv_pending_q && fv_age_q == AGE_W'(LOCK_CYCLE + 1)) begin
      assert (align_all_locked);
    end
  end

  // A lock with every lane at a different skew is reachable
  always_comb begin
    if (rst_n && fv_pending_q && fv_age_q == AGE_W'(LOCK_CYCLE) && align_lane_lock) begin
      cover (cfg_lnk_lane_mask == '0 && fv_skew[0] == '0 && fv_skew[LANES-1] == TAP_W'(DESKEW_MAX));
      cover (cfg_lnk_lane_mask == '0 && fv_skew[0] == TAP_W'(2) && fv_skew[LANES-1] == TAP_W'(DESKEW_MAX));
    end
  end

endmodule
