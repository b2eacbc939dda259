// Bank pointer, drain and commit checks of dct_cfg_swap

module dct_cfg_swap_chk
  import dct_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input dct_timing_t                    lnk_all_timing,
    input logic                           lnk_cfg_issue_bc0,
    input logic                           apb_swap_rollback,
    input logic          [CHECKSUM_W-1:0] apb_swap_commit_crc,
    input logic          [   ORBIT_W-1:0] apb_swap_commit_orbit,
    input logic                           swap_apb_walk_request,
    input logic                           apb_swap_walk_granted,
    input dct_walk_rsp_t                  mem_cfg_walk,
    input logic                           swap_all_active_bank,
    input logic                           swap_cal_bank,
    input logic                           swap_apb_shadow_in_use,
    input logic                           swap_apb_armed,
    input logic                           swap_apb_commit_pending,
    input logic                           swap_apb_rollback_pending,
    input dct_result_e                    swap_apb_result,
    input logic                           swap_apb_result_valid,
    input logic          [CHECKSUM_W-1:0] swap_apb_walk_crc
);

  localparam int COUNT_W = $clog2(DRAIN_XINGS + 1);
  localparam logic [ORBIT_W-1:0] FUTURE_LIMIT = ORBIT_W'((1 << (ORBIT_W - 1)) - 1);

  logic phase0_bc0;
  logic flip;
  logic [ORBIT_W-1:0] orbit_ahead;

  assign phase0_bc0 = lnk_all_timing.running && (lnk_all_timing.phase == '0) &&
      (lnk_all_timing.bcn == '0);
  assign flip = phase0_bc0 && ((swap_apb_armed && (lnk_all_timing.orbit == apb_swap_commit_orbit))
      || swap_apb_rollback_pending);
  assign orbit_ahead = apb_swap_commit_orbit - lnk_all_timing.orbit;

  // Phase 0s since the last swap
  logic flipped_q;
  logic [COUNT_W-1:0] phase0_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flipped_q      <= 1'b0;
      phase0_count_q <= '0;
    end else if (flip) begin
      flipped_q      <= 1'b1;
      phase0_count_q <= '0;
    end else if ((lnk_all_timing.phase == '0) && (phase0_count_q != COUNT_W'(DRAIN_XINGS))) begin
      phase0_count_q <= phase0_count_q + 1'b1;
    end
  end

  // Result of the last granted walk
  logic walk_busy_q;
  logic walk_ue_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_busy_q <= 1'b0;
      walk_ue_q   <= 1'b0;
    end else if (walk_busy_q && mem_cfg_walk.done) begin
      walk_busy_q <= 1'b0;
      walk_ue_q   <= mem_cfg_walk.ue;
    end else if (swap_apb_walk_request && apb_swap_walk_granted) begin
      walk_busy_q <= 1'b1;
    end
  end

  // Pointer moves exactly at an armed BC0
  a_pointer_only_at_armed_bc0 :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      swap_all_active_bank
  ) |-> $past(
      flip
  ));

  a_armed_bc0_moves_pointer :
  assert property (@(posedge clk) disable iff (!rst_n) flip |=> $changed(swap_all_active_bank));

  // The flip comes from a register set in the phase 8 that issued the crossing
  a_flip_decided_at_issue :
  assert property (@(posedge clk) disable iff (!rst_n) flip |-> $past(lnk_cfg_issue_bc0));

  // Calibration takes the new bank from the swap crossing on
  a_cal_bank_follows_pointer :
  assert property (@(posedge clk) disable iff (!rst_n)
      swap_cal_bank == (swap_all_active_bank ^ flip));

  // A ROLLBACK taken in the phase 8 that issues a BC0 crossing swaps at its phase 0,
  // and one taken later waits for the next BC0 crossing
  a_rollback_in_issuing_phase8 :
  assert property (@(posedge clk) disable iff (!rst_n)
      (apb_swap_rollback && lnk_cfg_issue_bc0) |=> (swap_cal_bank != swap_all_active_bank));

  a_rollback_after_issue_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      (apb_swap_rollback && !lnk_cfg_issue_bc0) |=>
      (swap_apb_rollback_pending && (swap_cal_bank == swap_all_active_bank)));

  // A bank never becomes active again while it still drains
  a_no_swap_during_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      (swap_cal_bank != swap_all_active_bank) |-> !swap_apb_shadow_in_use);

  // Old bank in use for DRAIN_XINGS phase 0s after the swap. Every phase 0 counts,
  // whether or not the block is locked.
  a_drain_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      swap_apb_shadow_in_use == (flipped_q && (phase0_count_q != COUNT_W'(DRAIN_XINGS))));

  // Arming needs a clean walk, a matching CRC and a target ahead
  a_arm_clean_walk :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(swap_apb_armed) |-> !walk_ue_q);

  a_arm_crc_match :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      swap_apb_armed
  ) |-> (swap_apb_walk_crc == $past(
      apb_swap_commit_crc
  )));

  a_arm_target_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      swap_apb_armed
  ) |-> ($past(
      orbit_ahead
  ) != '0) && ($past(
      orbit_ahead
  ) <= FUTURE_LIMIT));

  // The shadow lock ends in the first cycle of the new RESULT, and a failure
  // finds it still locked in the cycle in which it is decided
  logic shadow_locked;
  logic result_failed;

  assign shadow_locked = swap_apb_commit_pending || swap_apb_rollback_pending;
  assign result_failed = swap_apb_result_valid && (swap_apb_result != RESULT_OK) &&
      (swap_apb_result != RESULT_ROLLBACK);

  a_unlock_with_result :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      shadow_locked
  ) |-> swap_apb_result_valid);

  a_failure_unlocks :
  assert property (@(posedge clk) disable iff (!rst_n) result_failed |-> !shadow_locked && $past(
      shadow_locked
  ));

endmodule

bind dct_cfg_swap dct_cfg_swap_chk u_dct_cfg_swap_chk (
    .clk(clk),
    .rst_n(rst_n),
    .lnk_all_timing(lnk_all_timing),
    .lnk_cfg_issue_bc0(lnk_cfg_issue_bc0),
    .apb_swap_rollback(apb_swap_rollback),
    .apb_swap_commit_crc(apb_swap_commit_crc),
    .apb_swap_commit_orbit(apb_swap_commit_orbit),
    .swap_apb_walk_request(swap_apb_walk_request),
    .apb_swap_walk_granted(apb_swap_walk_granted),
    .mem_cfg_walk(mem_cfg_walk),
    .swap_all_active_bank(swap_all_active_bank),
    .swap_cal_bank(swap_cal_bank),
    .swap_apb_shadow_in_use(swap_apb_shadow_in_use),
    .swap_apb_armed(swap_apb_armed),
    .swap_apb_commit_pending(swap_apb_commit_pending),
    .swap_apb_rollback_pending(swap_apb_rollback_pending),
    .swap_apb_result(swap_apb_result),
    .swap_apb_result_valid(swap_apb_result_valid),
    .swap_apb_walk_crc(swap_apb_walk_crc)
);
