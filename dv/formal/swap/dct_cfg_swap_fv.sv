// Formal harness of the bank pointer, commit and drain, and of the bank tag that
// dct_cal (CORE 8, table data and towers tied to zero) takes at phase 0
module dct_cfg_swap_fv
  import dct_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           fv_phase_hold,
    input logic                           fv_issue,
    input logic          [     BCN_W-1:0] fv_issue_bcn,
    input logic          [   ORBIT_W-1:0] fv_issue_orbit,
    input logic                           lnk_cfg_locked,
    input logic                           apb_swap_commit,
    input logic                           apb_swap_cancel,
    input logic                           apb_swap_rollback,
    input logic                           apb_swap_shadow_written,
    input logic          [CHECKSUM_W-1:0] apb_swap_commit_crc,
    input logic          [   ORBIT_W-1:0] apb_swap_commit_orbit,
    input logic          [APB_DATA_W-1:0] apb_swap_param_word,
    input logic                           apb_swap_walk_granted,
    input dct_walk_rsp_t                  mem_cfg_walk,
    input logic                           mem_cfg_scrub_ue,
    input logic                           mem_cfg_scrub_ue_bank,
    input logic                           apb_swap_shadow_read_ue
);

  localparam int COUNT_W = $clog2(DRAIN_XINGS + 1);
  localparam int CAL_CORE = 8;
  localparam int CAL_GRID = grid_edge(CAL_CORE);
  localparam int CAL_TPC = towers_per_cycle(CAL_CORE);
  localparam int CAL_POS = CAL_GRID * CAL_GRID / 32;
  localparam int CAL_LATENCY = MEM_RD_LATENCY + 2;
  localparam logic [ORBIT_W-1:0] FUTURE_LIMIT = ORBIT_W'((1 << (ORBIT_W - 1)) - 1);

  logic                            swap_apb_walk_request;
  logic                            swap_all_active_bank;
  logic                            swap_cal_bank;
  logic        [              1:0] swap_out_configured;
  logic                            swap_apb_shadow_in_use;
  logic                            swap_apb_commit_pending;
  logic                            swap_apb_armed;
  logic                            swap_apb_rollback_pending;
  logic                            swap_apb_flip;
  logic                            swap_apb_dirty;
  logic                            swap_apb_swapped;
  dct_result_e                     swap_apb_result;
  logic                            swap_apb_result_valid;
  logic        [   CHECKSUM_W-1:0] swap_apb_walk_crc;
  logic        [PARAM_INDEX_W-1:0] swap_apb_param_index;
  dct_timing_t                     lnk_all_timing;
  logic                            lnk_cfg_issue_bc0;
  logic        [      ORBIT_W-1:0] lnk_cfg_issue_orbit;
  logic                            fv_issue_now;

  dct_cfg_swap u_swap (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .lnk_all_timing           (lnk_all_timing),
      .lnk_cfg_issue_bc0        (lnk_cfg_issue_bc0),
      .lnk_cfg_issue_orbit      (lnk_cfg_issue_orbit),
      .lnk_cfg_locked           (lnk_cfg_locked),
      .apb_swap_commit          (apb_swap_commit),
      .apb_swap_cancel          (apb_swap_cancel),
      .apb_swap_rollback        (apb_swap_rollback),
      .apb_swap_shadow_written  (apb_swap_shadow_written),
      .apb_swap_commit_crc      (apb_swap_commit_crc),
      .apb_swap_commit_orbit    (apb_swap_commit_orbit),
      .swap_apb_param_index     (swap_apb_param_index),
      .apb_swap_param_word      (apb_swap_param_word),
      .swap_apb_walk_request    (swap_apb_walk_request),
      .apb_swap_walk_granted    (apb_swap_walk_granted),
      .mem_cfg_walk             (mem_cfg_walk),
      .mem_cfg_scrub_ue         (mem_cfg_scrub_ue),
      .mem_cfg_scrub_ue_bank    (mem_cfg_scrub_ue_bank),
      .apb_swap_shadow_read_ue  (apb_swap_shadow_read_ue),
      .swap_all_active_bank     (swap_all_active_bank),
      .swap_cal_bank            (swap_cal_bank),
      .swap_out_configured      (swap_out_configured),
      .swap_apb_shadow_in_use   (swap_apb_shadow_in_use),
      .swap_apb_commit_pending  (swap_apb_commit_pending),
      .swap_apb_armed           (swap_apb_armed),
      .swap_apb_rollback_pending(swap_apb_rollback_pending),
      .swap_apb_flip            (swap_apb_flip),
      .swap_apb_dirty           (swap_apb_dirty),
      .swap_apb_swapped         (swap_apb_swapped),
      .swap_apb_result          (swap_apb_result),
      .swap_apb_result_valid    (swap_apb_result_valid),
      .swap_apb_walk_crc        (swap_apb_walk_crc)
  );

  // Calibration with the datapath abstracted away
  dct_xing_t                 lnk_cal_xing;
  dct_tbl_rd_t               cal_mem_rd;
  dct_tower_t  [CAL_TPC-1:0] cal_all_row;
  logic                      cal_all_row_valid;
  logic        [        2:0] cal_all_row_index;
  dct_xing_t                 cal_all_xing;

  always_comb begin
    lnk_cal_xing       = '0;
    lnk_cal_xing.valid = lnk_all_timing.running;
    lnk_cal_xing.bcn   = lnk_all_timing.bcn;
    lnk_cal_xing.bc0   = lnk_all_timing.bcn == '0;
    lnk_cal_xing.orbit = lnk_all_timing.orbit;
  end

  dct_cal #(
      .CORE(CAL_CORE)
  ) u_cal (
      .clk              (clk),
      .rst_n            (rst_n),
      .lnk_all_timing   (lnk_all_timing),
      .lnk_cal_towers   ('0),
      .lnk_cal_bad      ('0),
      .lnk_cal_xing     (lnk_cal_xing),
      .lnk_cal_issue    (fv_issue_now),
      .cfg_cal_bank     (swap_cal_bank),
      .cal_mem_rd       (cal_mem_rd),
      .mem_cal_rdata    ({CAL_POS{dct_tbl_rdata_t'('0)}}),
      .cal_all_row      (cal_all_row),
      .cal_all_row_valid(cal_all_row_valid),
      .cal_all_row_index(cal_all_row_index),
      .cal_all_xing     (cal_all_xing)
  );

  // Start in reset
  logic fv_started = 1'b0;
  always_ff @(posedge clk) fv_started <= 1'b1;
  always_comb if (!fv_started) assume (!rst_n);

  // Crossing timing as dct_lnk_timing makes it: the phase counter may hold only in
  // phase 8, and the phase 8 that leaves issues a crossing or not. BCN and orbit of an
  // issued crossing are free, and the issuing cycle shows them a cycle ahead.
  logic               fv_slot_start;
  logic [PHASE_W-1:0] fv_phase_q;
  logic               fv_running_q;
  logic [  BCN_W-1:0] fv_bcn_q;
  logic [ORBIT_W-1:0] fv_orbit_q;

  assign fv_slot_start = (fv_phase_q == MAINT_PHASE) && !fv_phase_hold;
  assign fv_issue_now  = fv_slot_start && fv_issue;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_phase_q   <= MAINT_PHASE;
      fv_running_q <= 1'b0;
      fv_bcn_q     <= '0;
      fv_orbit_q   <= '0;
    end else begin
      if (fv_phase_q != MAINT_PHASE) begin
        fv_phase_q <= fv_phase_q + 1'b1;
      end else if (fv_slot_start) begin
        fv_phase_q <= '0;
      end
      if (fv_slot_start) begin
        fv_running_q <= fv_issue_now;
      end
      if (fv_issue_now) begin
        fv_bcn_q   <= fv_issue_bcn;
        fv_orbit_q <= fv_issue_orbit;
      end
    end
  end

  assign lnk_all_timing.running = fv_running_q;
  assign lnk_all_timing.phase   = fv_phase_q;
  assign lnk_all_timing.bcn     = fv_bcn_q;
  assign lnk_all_timing.orbit   = fv_orbit_q;
  assign lnk_cfg_issue_bc0      = fv_issue_now && (fv_issue_bcn == '0);
  assign lnk_cfg_issue_orbit    = fv_issue_orbit;

  // COMMIT_CRC and COMMIT_ORBIT refuse writes while a commit is pending
  logic                  fv_pending_q;
  logic [   ORBIT_W-1:0] fv_commit_orbit_hold_q;
  logic [CHECKSUM_W-1:0] fv_commit_crc_hold_q;

  always_ff @(posedge clk) begin
    fv_pending_q           <= swap_apb_commit_pending;
    fv_commit_orbit_hold_q <= apb_swap_commit_orbit;
    fv_commit_crc_hold_q   <= apb_swap_commit_crc;
  end

  always_comb begin
    if (fv_started && fv_pending_q) begin
      assume (apb_swap_commit_orbit == fv_commit_orbit_hold_q);
      assume (apb_swap_commit_crc == fv_commit_crc_hold_q);
    end
  end

  // Walk port: one walk at a time, done only for a granted walk
  logic fv_walk_busy_q;
  logic fv_walk_ue_q;

  always_comb begin
    if (apb_swap_walk_granted) assume (swap_apb_walk_request && !fv_walk_busy_q);
    if (mem_cfg_walk.done) assume (fv_walk_busy_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_walk_busy_q <= 1'b0;
      fv_walk_ue_q   <= 1'b0;
    end else if (mem_cfg_walk.done) begin
      fv_walk_busy_q <= 1'b0;
      fv_walk_ue_q   <= mem_cfg_walk.ue;
    end else if (apb_swap_walk_granted) begin
      fv_walk_busy_q <= 1'b1;
    end
  end

  // Expected swap point. Whether a crossing is the target's BC0 is recorded when it is
  // issued, from the orbit that its phase 0 will carry. PDR cannot learn the 24-bit
  // equality of two registers as clauses, and the target cannot change in between.
  logic fv_target_q;
  logic fv_phase0_bc0;
  logic fv_flip;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_target_q <= 1'b0;
    end else if (fv_issue_now) begin
      fv_target_q <= fv_issue_orbit == apb_swap_commit_orbit;
    end
  end

  assign fv_phase0_bc0 = lnk_all_timing.running && (lnk_all_timing.phase == '0) &&
      (lnk_all_timing.bcn == '0);
  assign fv_flip = fv_phase0_bc0 && ((swap_apb_armed && fv_target_q) || swap_apb_rollback_pending);

  // History of the previous cycle, valid once a cycle out of reset has passed
  logic                  fv_history_q;
  logic                  fv_flip_q;
  logic                  fv_active_bank_q;
  logic                  fv_armed_q;
  logic [CHECKSUM_W-1:0] fv_commit_crc_q;
  logic [   ORBIT_W-1:0] fv_orbit_ahead_q;
  logic                  fv_flipped_q;
  logic [   COUNT_W-1:0] fv_phase0_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_history_q     <= 1'b0;
      fv_flip_q        <= 1'b0;
      fv_active_bank_q <= 1'b0;
      fv_armed_q       <= 1'b0;
      fv_commit_crc_q  <= '0;
      fv_orbit_ahead_q <= '0;
    end else begin
      fv_history_q     <= 1'b1;
      fv_flip_q        <= fv_flip;
      fv_active_bank_q <= swap_all_active_bank;
      fv_armed_q       <= swap_apb_armed;
      fv_commit_crc_q  <= apb_swap_commit_crc;
      fv_orbit_ahead_q <= apb_swap_commit_orbit - lnk_all_timing.orbit;
    end
  end

  // Phase 0s since the last swap
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_flipped_q      <= 1'b0;
      fv_phase0_count_q <= '0;
    end else if (fv_flip) begin
      fv_flipped_q      <= 1'b1;
      fv_phase0_count_q <= '0;
    end else if ((lnk_all_timing.phase == '0) && (fv_phase0_count_q != COUNT_W'(DRAIN_XINGS))) begin
      fv_phase0_count_q <= fv_phase0_count_q + 1'b1;
    end
  end

  // Pointer moves exactly at an armed BC0
  always_comb begin
    if (rst_n && fv_history_q) begin
      assert ((swap_all_active_bank != fv_active_bank_q) == fv_flip_q);
    end
  end

  // Calibration takes the new bank from the swap crossing on
  always_comb begin
    if (rst_n) begin
      assert (swap_cal_bank == (swap_all_active_bank ^ fv_flip));
    end
  end

  // Old bank in use for DRAIN_XINGS phase 0s after the swap
  always_comb begin
    if (rst_n) begin
      assert (swap_apb_shadow_in_use ==
          (fv_flipped_q && (fv_phase0_count_q != COUNT_W'(DRAIN_XINGS))));
    end
  end

  // Arming needs a clean walk, a matching CRC and a target ahead
  always_comb begin
    if (rst_n && fv_history_q && swap_apb_armed && !fv_armed_q) begin
      assert (!fv_walk_ue_q);
      assert (swap_apb_walk_crc == fv_commit_crc_q);
      assert (fv_orbit_ahead_q != '0 && fv_orbit_ahead_q <= FUTURE_LIMIT);
    end
  end

  // A ROLLBACK taken in the phase 8 that issues a BC0 crossing swaps at its phase 0,
  // and one taken in any other cycle waits for a later BC0 crossing
  logic fv_rollback_taken;
  logic fv_rollback_taken_q;
  logic fv_rollback_at_issue_q;

  assign fv_rollback_taken = apb_swap_rollback && lnk_cfg_locked && !apb_swap_cancel &&
      !swap_apb_rollback_pending && !swap_apb_commit_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_rollback_taken_q    <= 1'b0;
      fv_rollback_at_issue_q <= 1'b0;
    end else begin
      fv_rollback_taken_q    <= fv_rollback_taken;
      fv_rollback_at_issue_q <= lnk_cfg_issue_bc0;
    end
  end

  always_comb begin
    if (rst_n && fv_rollback_taken_q) begin
      assert (swap_apb_rollback_pending);
      assert ((swap_cal_bank != swap_all_active_bank) == fv_rollback_at_issue_q);
    end
  end

  // Bank of each CAL read and of the tag that the row groups carry downstream
  logic                   fv_read0_q;
  logic                   fv_read_bank_q;
  logic [CAL_LATENCY-1:0] fv_read_pipe_q;
  logic [CAL_LATENCY-1:0] fv_read_bank_pipe_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_read0_q          <= 1'b0;
      fv_read_bank_q      <= 1'b0;
      fv_read_pipe_q      <= '0;
      fv_read_bank_pipe_q <= '0;
    end else begin
      fv_read0_q          <= cal_mem_rd.en && (lnk_all_timing.phase == '0);
      fv_read_pipe_q      <= {fv_read_pipe_q[CAL_LATENCY-2:0], cal_mem_rd.en};
      fv_read_bank_pipe_q <= {fv_read_bank_pipe_q[CAL_LATENCY-2:0], cal_mem_rd.bank};
      if (cal_mem_rd.en && (lnk_all_timing.phase == '0)) begin
        fv_read_bank_q <= cal_mem_rd.bank;
      end
    end
  end

  // The read request, registered a cycle ahead in dct_cal, reads in every phase 0 to 7
  // of a processed crossing and in no other cycle, at row = phase
  always_comb begin
    if (rst_n) begin
      assert (cal_mem_rd.en == (lnk_all_timing.running &&
          (lnk_all_timing.phase < PHASE_W'(DATA_PHASES))));
    end
    if (rst_n && cal_mem_rd.en) begin
      assert (int'(cal_mem_rd.row) == int'(lnk_all_timing.phase));
    end
  end

  // The first read of a crossing uses the bank that is active from its phase 0 on, and
  // the later reads of the crossing use the same bank, which stays active
  always_comb begin
    if (rst_n && fv_read0_q) begin
      assert (swap_all_active_bank == fv_read_bank_q);
    end
    if (rst_n && cal_mem_rd.en && (lnk_all_timing.phase != '0)) begin
      assert (cal_mem_rd.bank == fv_read_bank_q);
      assert (cal_mem_rd.bank == swap_all_active_bank);
    end
  end

  // Every row group carries the bank of its own table read as the crossing's tag, which
  // the units downstream use to select their parameters and JET bank
  always_comb begin
    if (rst_n && cal_all_row_valid) begin
      assert (fv_read_pipe_q[CAL_LATENCY-1]);
      assert (cal_all_xing.bank == fv_read_bank_pipe_q[CAL_LATENCY-1]);
    end
  end

  // Both kinds of swap and a full drain are reachable
  always_comb begin
    if (rst_n && fv_history_q) begin
      cover (fv_flip_q && fv_armed_q);
      cover (fv_flip_q && !fv_armed_q);
      cover (fv_flip_q && fv_read0_q);
      cover (fv_flipped_q && (fv_phase0_count_q == COUNT_W'(DRAIN_XINGS - 1)) &&
             (lnk_all_timing.phase == '0));
    end
  end

endmodule
