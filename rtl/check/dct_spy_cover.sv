// Cover points of the spy tests
//
// Bound into dct_spy, so they exist only in the builds with the spy. Each point
// names the test plan case that must reach it.

module dct_spy_cover
  import dct_pkg::*;
  import dct_spy_pkg::*;
#(
    parameter int LANES = 36
) (
    input logic clk,
    input logic rst_n,

    // Register window
    input dct_reg_req_t                           cfg_spy_req,
    input logic                                   error,
    input logic                                   step,
    input logic                                   command_arm,
    input logic                                   command_trigger,
    input logic                                   command_stop,
    input logic         [         SPY_CTRL_W-1:0] command,
    input logic                                   one_command,
    input logic                                   status_busy,
    input logic         [        SPY_ENTRY_W-1:0] address_entry,
    input logic         [             WORD_W-1:0] address_word,
    input logic         [       LANE_FIELD_W-1:0] address_lane,
    input logic                                   address_ring,
    input logic         [        SPY_ENTRY_W-1:0] post_count_q,
    input logic         [SPY_TRIGGER_SOURCES-1:0] trigger_enable_q,
    input logic                                   capture_out_q,
    input logic         [              LANES-1:0] play_lanes_q,

    // Trigger sources
    input logic [LANES-1:0] lnk_mon_lane_error,
    input logic             lane_lost,
    input logic             memory_ue,
    input logic             commit_failed,

    // Capture and playback state
    input logic                               locked,
    input logic                               armed_q,
    input logic                               triggered_q,
    input logic                               crossing_q,
    input logic                               draining_q,
    input logic             [SPY_COUNT_W-1:0] filled_q,
    input logic             [SPY_ENTRY_W-1:0] remaining_q,
    input logic                               capture_start,
    input logic                               capture_end,
    input logic                               trigger_take,
    input logic                               records_idle_after,
    input logic                               regs_ctrl_stop,
    input logic                               regs_ctrl_play_loop,
    input spy_play_state_e                    play_q,
    input spy_play_state_e                    play_next,
    input dct_play_result_e                   result_next,
    input logic                               last_pass_q,
    input logic                               decide,
    input logic                               pass_over,
    input logic                               match_q,
    input logic                               no_bcn_q,
    input logic                               play_done,
    input logic                               play_error,
    input logic                               record_push,
    input logic                               played_q
);

  localparam logic [SPY_ENTRY_W-1:0] LAST_ENTRY = SPY_ENTRY_W'(SPY_ENTRIES - 1);
  localparam logic [SPY_COUNT_W-1:0] RING_FULL = SPY_COUNT_W'(SPY_ENTRIES);
  localparam logic [LANE_FIELD_W-1:0] LAST_LANE = LANE_FIELD_W'(LANES - 1);

  logic ready_to_trigger;
  logic window_request;
  logic ctrl_write;

  assign ready_to_trigger = armed_q && !triggered_q;
  assign window_request = cfg_spy_req.valid;
  assign ctrl_write = window_request && cfg_spy_req.write &&
      (cfg_spy_req.addr == REG_SPY_CTRL[UNIT_WINDOW_ADDR_W-1:0]);

  // Trigger sources (top_spy_capture_register, top_spy_capture_lane,
  // top_spy_capture_mem_ue, top_spy_capture_commit)
  c_spy_arm :
  cover property (@(posedge clk) disable iff (!rst_n) command_arm);

  c_spy_trigger_command :
  cover property (@(posedge clk) disable iff (!rst_n) command_trigger);

  c_spy_trigger_lane_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      ready_to_trigger && trigger_enable_q[SPY_TRIGGER_LANE_ERROR] && (lnk_mon_lane_error != '0));

  c_spy_trigger_lane_lost :
  cover property (@(posedge clk) disable iff (!rst_n)
      ready_to_trigger && trigger_enable_q[SPY_TRIGGER_LANE_LOST] && lane_lost);

  c_spy_trigger_mem_ue :
  cover property (@(posedge clk) disable iff (!rst_n)
      ready_to_trigger && trigger_enable_q[SPY_TRIGGER_MEM_UE] && memory_ue);

  c_spy_trigger_commit_fail :
  cover property (@(posedge clk) disable iff (!rst_n)
      ready_to_trigger && trigger_enable_q[SPY_TRIGGER_COMMIT_FAIL] && commit_failed);

  // Post-trigger count and the ring (top_spy_capture_register)
  c_spy_post_count_0 :
  cover property (@(posedge clk) disable iff (!rst_n) trigger_take && (post_count_q == '0));

  c_spy_post_count_63 :
  cover property (@(posedge clk) disable iff (!rst_n) trigger_take && (post_count_q == LAST_ENTRY));

  c_spy_trigger_after_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) trigger_take && (filled_q == RING_FULL));

  c_spy_last_crossing :
  cover property (@(posedge clk) disable iff (!rst_n)
      capture_end && triggered_q && (remaining_q == '0));

  // Freeze after the output words, and STOP (top_spy_smoke, top_spy_registers)
  c_spy_frozen_after_drain :
  cover property (@(posedge clk) disable iff (!rst_n) draining_q && records_idle_after);

  c_spy_stop_untriggered :
  cover property (@(posedge clk) disable iff (!rst_n) command_stop && ready_to_trigger);

  c_spy_stop_empty :
  cover property (@(posedge clk) disable iff (!rst_n)
      capture_end && records_idle_after && (filled_q == '0));

  // Capture cut by a resync (top_spy_lock_lost)
  c_spy_capture_cut :
  cover property (@(posedge clk) disable iff (!rst_n) armed_q && crossing_q && !locked);

  // Playback (top_spy_replay, top_spy_review_case, top_spy_no_bcn, top_spy_lock_lost)
  c_spy_pass_start :
  cover property (@(posedge clk) disable iff (!rst_n)
      decide && (play_q == PLAY_WAIT) && (play_next == PLAY_PASS));

  c_spy_play_done :
  cover property (@(posedge clk) disable iff (!rst_n)
      play_done && (result_next == PLAY_RESULT_DONE));

  c_spy_loop_next_pass :
  cover property (@(posedge clk) disable iff (!rst_n)
      decide && pass_over && regs_ctrl_play_loop && !last_pass_q && !no_bcn_q);

  c_spy_stop_in_pass :
  cover property (@(posedge clk) disable iff (!rst_n)
      play_done && last_pass_q && (result_next == PLAY_RESULT_STOPPED));

  c_spy_stop_waiting :
  cover property (@(posedge clk) disable iff (!rst_n)
      play_done && regs_ctrl_stop && (play_q == PLAY_WAIT));

  c_spy_no_bcn :
  cover property (@(posedge clk) disable iff (!rst_n)
      play_error && (result_next == PLAY_RESULT_NO_BCN));

  c_spy_play_resync :
  cover property (@(posedge clk) disable iff (!rst_n)
      play_error && (result_next == PLAY_RESULT_RESYNC));

  c_spy_capture_out :
  cover property (@(posedge clk) disable iff (!rst_n)
      record_push && !capture_start && capture_out_q);

  c_spy_play_lane_subset :
  cover property (@(posedge clk) disable iff (!rst_n)
      played_q && (play_lanes_q != '0) && !(&play_lanes_q));

  c_spy_play_refused_unlocked :
  cover property (@(posedge clk) disable iff (!rst_n)
      ctrl_write && one_command && command[SPY_CTRL_PLAY] && !locked && error);

  // Reset in mid-capture and mid-playback (top_spy_reset). The flops clear at
  // once, so the state is taken from the clock edge before the reset.
  c_spy_reset_capture :
  cover property (@(posedge clk) !rst_n && $past(rst_n && armed_q));

  c_spy_reset_playback :
  cover property (@(posedge clk) !rst_n && $past(rst_n && (play_q != PLAY_OFF)));

  // Window rules (top_spy_registers)
  c_spy_window_busy :
  cover property (@(posedge clk) disable iff (!rst_n)
      window_request && !cfg_spy_req.write && error && status_busy);

  c_spy_setting_busy :
  cover property (@(posedge clk) disable iff (!rst_n)
      window_request && cfg_spy_req.write && error && status_busy &&
      (cfg_spy_req.addr == REG_SPY_CONFIG[UNIT_WINDOW_ADDR_W-1:0]));

  c_spy_two_commands :
  cover property (@(posedge clk) disable iff (!rst_n) ctrl_write && !one_command && error);

  c_spy_address_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
      step && !address_ring && (address_entry == LAST_ENTRY) && (address_word == LAST_WORD) &&
      (address_lane == LAST_LANE));

endmodule

bind dct_spy dct_spy_cover #(
    .LANES(LANES)
) u_dct_spy_cover (
    .clk                (clk),
    .rst_n              (rst_n),
    .cfg_spy_req        (cfg_spy_req),
    .error              (error),
    .step               (step),
    .command_arm        (command_arm),
    .command_trigger    (command_trigger),
    .command_stop       (command_stop),
    .command            (command),
    .one_command        (one_command),
    .status_busy        (status.busy),
    .address_entry      (address_q.entry),
    .address_word       (address_q.word),
    .address_lane       (address_q.lane),
    .address_ring       (address_q.ring),
    .post_count_q       (post_count_q),
    .trigger_enable_q   (trigger_enable_q),
    .capture_out_q      (capture_out_q),
    .play_lanes_q       (play_lanes_q),
    .lnk_mon_lane_error (lnk_mon_lane_error),
    .lane_lost          (lnk_mon_errors.lane_lost),
    .memory_ue          (memory_ue),
    .commit_failed      (commit_failed),
    .locked             (lnk_spy_locked),
    .armed_q            (u_ctrl.armed_q),
    .triggered_q        (u_ctrl.triggered_q),
    .crossing_q         (u_ctrl.crossing_q),
    .draining_q         (u_ctrl.draining_q),
    .filled_q           (u_ctrl.filled_q),
    .remaining_q        (u_ctrl.remaining_q),
    .capture_start      (u_ctrl.capture_start),
    .capture_end        (u_ctrl.capture_end),
    .trigger_take       (u_ctrl.trigger_take),
    .records_idle_after (u_ctrl.records_idle_after),
    .regs_ctrl_stop     (u_ctrl.regs_ctrl_stop),
    .regs_ctrl_play_loop(u_ctrl.regs_ctrl_play_loop),
    .play_q             (u_ctrl.play_q),
    .play_next          (u_ctrl.play_next),
    .result_next        (u_ctrl.result_next),
    .last_pass_q        (u_ctrl.last_pass_q),
    .decide             (u_ctrl.decide),
    .pass_over          (u_ctrl.pass_over),
    .match_q            (u_ctrl.match_q),
    .no_bcn_q           (u_ctrl.no_bcn_q),
    .play_done          (u_ctrl.play_done),
    .play_error         (u_ctrl.play_error),
    .record_push        (u_ctrl.record_push),
    .played_q           (u_ctrl.played_q)
);
