// Interface checks of dct_lnk

module dct_lnk_chk
  import dct_pkg::*;
  import dct_lnk_pkg::*;
#(
    parameter  int CORE  = 16,
    localparam int LANES = lane_count(CORE),
    localparam int TPC   = towers_per_cycle(CORE)
) (
    input logic                                               clk,
    input logic                                               rst_n,
    input logic           [       LANES-1:0]                  deskew_valid,
    input logic           [       LANES-1:0][LANE_WORD_W-1:0] deskew_data,
    input logic           [       LANES-1:0]                  cfg_lnk_lane_mask,
    input logic                                               cfg_lnk_resync,
    input logic                                               mem_all_clear_done,
    input logic                                               lanes_ready,
    input logic                                               locked,
    input logic           [       BCN_W-1:0]                  cfg_lnk_orbit_len,
    input dct_timing_t                                        lnk_all_timing,
    input dct_raw_tower_t [         TPC-1:0]                  lnk_cal_towers,
    input logic           [         TPC-1:0]                  lnk_cal_bad,
    input dct_xing_t                                          lnk_cal_xing,
    input logic                                               lnk_cfg_locked,
    input logic                                               lnk_cfg_seeking,
    input dct_lnk_err_t                                       lnk_mon_errors,
    input logic                                               timing_lnk_issue,
    input logic           [WORD_INDEX_W-1:0]                  timing_lane_word_s1
);

  logic [PHASE_W-1:0] phase;
  logic data_phase;
  logic bad_tower_with_data;

  assign phase = lnk_all_timing.phase;
  assign data_phase = phase < PHASE_W'(DATA_PHASES);

  always_comb begin
    bad_tower_with_data = 1'b0;
    for (int index = 0; index < TPC; index++) begin
      if (lnk_cal_bad[index] && lnk_cal_towers[index] != '0) begin
        bad_tower_with_data = 1'b1;
      end
    end
  end

  // Phase sequence: 0 to 8, and only phase 8 may be held
  a_phase_range :
  assert property (@(posedge clk) disable iff (!rst_n) phase <= MAINT_PHASE);

  a_phase_step :
  assert property (@(posedge clk) disable iff (!rst_n) phase != MAINT_PHASE |=> phase == $past(
      phase
  ) + 1'b1);

  a_phase_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase == MAINT_PHASE |=> phase == MAINT_PHASE || phase == '0);

  a_phase_waits_for_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      !mem_all_clear_done |-> phase == MAINT_PHASE);

  // A running schedule never stretches phase 8
  a_no_hold_while_running :
  assert property (@(posedge clk) disable iff (!rst_n)
      lnk_all_timing.running && phase == MAINT_PHASE |=> phase == '0);

  // A processed crossing enters calibration with its word 8 in the alignment register
  a_issue_in_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      timing_lnk_issue |-> int'(timing_lane_word_s1) == WORDS_PER_XING - 1);

  // Sideband and timing change only into phase 0
  a_xing_stable :
  assert property (@(posedge clk) disable iff (!rst_n) phase != '0 |-> $stable(lnk_cal_xing));

  a_timing_stable :
  assert property (@(posedge clk) disable iff (!rst_n) phase != '0 |-> $stable(
      {lnk_all_timing.running, lnk_all_timing.bcn, lnk_all_timing.orbit}
  ));

  a_running_is_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      lnk_all_timing.running == lnk_cal_xing.valid);

  a_xing_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      lnk_cal_xing.valid |-> (lnk_cal_xing.bcn == lnk_all_timing.bcn)
      && (lnk_cal_xing.orbit == lnk_all_timing.orbit)
      && (lnk_cal_xing.bc0 == (lnk_cal_xing.bcn == '0))
      && !lnk_cal_xing.bank && !lnk_cal_xing.mem_ue);

  if (LANES < LANES_MAX) begin : g_unused_lanes
    a_no_bad_past_lanes :
    assert property (@(posedge clk) disable iff (!rst_n)
        lnk_cal_xing.lane_bad[LANES_MAX-1:LANES] == '0);
  end

  // A bad lane sends zero towers
  a_bad_tower_zero :
  assert property (@(posedge clk) disable iff (!rst_n) data_phase |-> !bad_tower_with_data);

  // Consecutive processed crossings count up through the orbit
  logic               last_valid_q;
  logic [  BCN_W-1:0] last_bcn_q;
  logic [ORBIT_W-1:0] last_orbit_q;
  logic [  BCN_W-1:0] count_orbit_len_q;
  logic [  BCN_W-1:0] last_orbit_len_q;
  logic [    BCN_W:0] last_bcn_plus_one;
  logic [  BCN_W-1:0] expected_bcn;
  logic [ORBIT_W-1:0] expected_orbit;

  // A crossing's wrap follows ORBIT_LEN as it stood when word ORBIT_LEN_WORD of the
  // crossing before it was in the alignment register, not that of its phase 0.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_orbit_len_q <= '0;
    end else if (locked && int'(timing_lane_word_s1) == ORBIT_LEN_WORD) begin
      count_orbit_len_q <= cfg_lnk_orbit_len;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q     <= 1'b0;
      last_bcn_q       <= '0;
      last_orbit_q     <= '0;
      last_orbit_len_q <= '0;
    end else if (phase == '0) begin
      last_valid_q     <= lnk_cal_xing.valid;
      last_bcn_q       <= lnk_cal_xing.bcn;
      last_orbit_q     <= lnk_cal_xing.orbit;
      last_orbit_len_q <= count_orbit_len_q;
    end
  end

  assign last_bcn_plus_one = {1'b0, last_bcn_q} + 1'b1;
  assign expected_bcn = last_bcn_plus_one >= {1'b0, last_orbit_len_q} ? '0
      : last_bcn_plus_one[BCN_W-1:0];
  assign expected_orbit = expected_bcn == '0 ? last_orbit_q + 1'b1 : last_orbit_q;

  a_bcn_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase == '0 && lnk_cal_xing.valid && last_valid_q |->
      lnk_cal_xing.bcn == expected_bcn && lnk_cal_xing.orbit == expected_orbit);

  // Lane words count from LANE_START_DELAY cycles after the clear
  a_lanes_wait_for_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      !lanes_ready |-> !lnk_cfg_seeking && !lnk_cfg_locked);

  a_lanes_start :
  assert property (@(posedge clk) disable iff (!rst_n) mem_all_clear_done && !$past(
      mem_all_clear_done
  ) |-> ##LANE_START_DELAY lanes_ready && !$past(
      lanes_ready
  ));

  // Status and the monitor strobe
  a_seeking_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n) lnk_cfg_seeking |-> !lnk_cfg_locked);

  a_error_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
      lnk_mon_errors.valid |=> !lnk_mon_errors.valid);

  // Lock timing. The first BC0 header of a collection is watched at the deskew
  // inputs, and LOCKED may rise only LOCK_RISE cycles after such a header.
  localparam int LOCK_RISE = 12;
  localparam int BC0_BIT = LANE_WORD_W - SYNC_MARKER_W - 1;
  localparam int COLLECT_W = $clog2(WORDS_PER_XING);

  logic [LANES-1:0] port_header;
  logic collect_open;
  logic [COLLECT_W-1:0] collect_left_q;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_port_header
    assign port_header[lane] = deskew_valid[lane] && deskew_data[lane][BC0_BIT]
        && (deskew_data[lane][LANE_WORD_W-1-:SYNC_MARKER_W] == SYNC_MARKER)
        && !cfg_lnk_lane_mask[lane];
  end

  assign collect_open = lnk_cfg_seeking && |port_header && (collect_left_q == '0)
      && !cfg_lnk_resync;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      collect_left_q <= '0;
    end else if (cfg_lnk_resync) begin
      collect_left_q <= '0;
    end else if (collect_open) begin
      collect_left_q <= COLLECT_W'(WORDS_PER_XING - 1);
    end else if (collect_left_q != '0) begin
      collect_left_q <= collect_left_q - 1'b1;
    end
  end

  // Openings of the last LOCK_RISE cycles, the oldest on top
  logic [LOCK_RISE-1:0] open_history_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_history_q <= '0;
    end else if (collect_open || (open_history_q != '0)) begin
      open_history_q <= {open_history_q[LOCK_RISE-2:0], collect_open};
    end
  end

  a_lock_after_first_header :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      lnk_cfg_locked
  ) |-> open_history_q[LOCK_RISE-1]);

  // Only a resync unlocks, in the cycle after its strobe
  a_unlock_after_resync :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_lnk_resync |=> !lnk_cfg_locked);

  a_unlock_only_by_resync :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      lnk_cfg_locked
  ) |-> $past(
      cfg_lnk_resync
  ));

endmodule

bind dct_lnk dct_lnk_chk #(
    .CORE(CORE)
) u_dct_lnk_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .deskew_valid       (deskew_valid_s0),
    .deskew_data        (deskew_data_s0),
    .cfg_lnk_lane_mask  (cfg_lnk_lane_mask),
    .cfg_lnk_resync     (cfg_lnk_resync),
    .mem_all_clear_done (mem_all_clear_done),
    .lanes_ready        (lanes_ready),
    .locked             (lnk_cfg_locked),
    .cfg_lnk_orbit_len  (cfg_lnk_orbit_len),
    .lnk_all_timing     (lnk_all_timing),
    .lnk_cal_towers     (lnk_cal_towers),
    .lnk_cal_bad        (lnk_cal_bad),
    .lnk_cal_xing       (lnk_cal_xing),
    .lnk_cfg_locked     (lnk_cfg_locked),
    .lnk_cfg_seeking    (lnk_cfg_seeking),
    .lnk_mon_errors     (lnk_mon_errors),
    .timing_lnk_issue   (timing_lnk_issue),
    .timing_lane_word_s1(timing_lane_word_s1)
);
