// Bank pointer, commit, rollback and drain
//
// A commit waits for the shadow to leave its drain, asks for a checksum walk of
// the shadow tables, folds the shadow parameter block into the CRC one word a
// cycle, and arms if the CRC matches and the target orbit lies ahead. The
// pointer flips at phase 0 of the BC0 crossing of the target orbit, or of the
// next BC0 crossing for a rollback. The old bank then drains for DRAIN_XINGS
// phase 0s before shadow-side access to it is allowed again. The flip is decided
// in the phase 8 that issues the crossing and registered, and so is the bank of
// the crossing in calibration, which the CAL reads use straight from its flop.

module dct_cfg_swap
  import dct_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input dct_timing_t lnk_all_timing,
    input logic lnk_cfg_issue_bc0,
    input logic [ORBIT_W-1:0] lnk_cfg_issue_orbit,
    input logic lnk_cfg_locked,

    // Commands, already checked by the register file
    input logic apb_swap_commit,
    input logic apb_swap_cancel,
    input logic apb_swap_rollback,
    input logic apb_swap_shadow_written,
    input logic [CHECKSUM_W-1:0] apb_swap_commit_crc,
    input logic [ORBIT_W-1:0] apb_swap_commit_orbit,

    // Shadow parameter block, one register word at a time
    output logic [PARAM_INDEX_W-1:0] swap_apb_param_index,
    input logic [APB_DATA_W-1:0] apb_swap_param_word,

    // Walk through the shared table request port
    output logic swap_apb_walk_request,
    input logic apb_swap_walk_granted,
    input dct_walk_rsp_t mem_cfg_walk,
    input logic mem_cfg_scrub_ue,
    input logic mem_cfg_scrub_ue_bank,
    input logic apb_swap_shadow_read_ue,

    // State
    output logic swap_all_active_bank,
    output logic swap_cal_bank,
    output logic [BANKS-1:0] swap_out_configured,
    output logic swap_apb_shadow_in_use,
    output logic swap_apb_commit_pending,
    output logic swap_apb_armed,
    output logic swap_apb_rollback_pending,
    output logic swap_apb_flip,
    output logic swap_apb_dirty,
    output logic swap_apb_swapped,
    output dct_result_e swap_apb_result,
    output logic swap_apb_result_valid,
    output logic [CHECKSUM_W-1:0] swap_apb_walk_crc
);

  typedef enum logic [2:0] {
    COMMIT_IDLE,
    COMMIT_DRAIN_WAIT,
    COMMIT_WALK,
    COMMIT_PARAMS,
    COMMIT_CHECK,
    COMMIT_ARMED
  } commit_state_e;

  localparam int DRAIN_W = $clog2(DRAIN_XINGS + 1);
  localparam logic [ORBIT_W-1:0] FUTURE_LIMIT = ORBIT_W'((1 << (ORBIT_W - 1)) - 1);

  commit_state_e commit_state_q;
  logic active_bank_q;
  logic [BANKS-1:0] configured_q;
  logic [DRAIN_W-1:0] drain_count_q;
  logic rollback_pending_q;
  logic dirty_q;
  logic swapped_q;
  dct_result_e result_q;
  logic [CHECKSUM_W-1:0] crc_q;
  logic walk_ue_q;
  logic [PARAM_INDEX_W-1:0] param_index_q;
  logic [CHECKSUM_W-1:0] walk_crc_q;
  logic walk_issued_q;
  logic walk_scrub_ue_q;

  logic shadow_bank;
  logic commit_flip_q;
  logic rollback_flip_q;
  logic check_pass;
  logic armed_next;
  logic rollback_pending_next;
  logic commit_flip_next;
  logic rollback_flip_next;
  logic commit_flip;
  logic rollback_flip;
  logic flip;
  logic shadow_ue;
  logic walking;
  logic commit_abort;
  logic rollback_abort;
  logic [CHECKSUM_W-1:0] crc_next;
  logic [CHECKSUM_W-1:0] crc_final;
  logic [ORBIT_W-1:0] orbit_ahead;
  logic target_ahead;

  assign shadow_bank = ~active_bank_q;

  // Swap point. The state after this cycle decides, because a commit that arms or a
  // rollback accepted in the issuing phase 8 still swaps at the following phase 0.
  assign check_pass = !walk_ue_q && (crc_final == apb_swap_commit_crc) && target_ahead;
  assign armed_next = !commit_abort && !commit_flip && ((commit_state_q == COMMIT_ARMED) ||
      ((commit_state_q == COMMIT_CHECK) && check_pass));
  assign rollback_pending_next = !rollback_flip && !rollback_abort &&
      (rollback_pending_q || apb_swap_rollback);

  assign commit_flip_next = lnk_cfg_issue_bc0 && armed_next &&
      (lnk_cfg_issue_orbit == apb_swap_commit_orbit);
  assign rollback_flip_next = lnk_cfg_issue_bc0 && rollback_pending_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_flip_q   <= 1'b0;
      rollback_flip_q <= 1'b0;
    end else if (lnk_cfg_issue_bc0 || commit_flip_q || rollback_flip_q) begin
      commit_flip_q   <= commit_flip_next;
      rollback_flip_q <= rollback_flip_next;
    end
  end

  assign commit_flip = commit_flip_q;
  assign rollback_flip = rollback_flip_q;
  assign flip = commit_flip || rollback_flip;

  // The crossing starting now already takes the new bank. The value is the pointer
  // XOR the flip, kept in a flop of its own as a timing cut between units: it goes
  // through dct_cal to the port arbitration and write-back control of every CAL
  // slice in dct_mem, and must not bring logic of this unit into that path.
  logic cal_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cal_bank_q <= 1'b0;
    end else if (lnk_cfg_issue_bc0 || flip) begin
      cal_bank_q <= (flip ? shadow_bank : active_bank_q) ^ (commit_flip_next || rollback_flip_next);
    end
  end

  assign swap_cal_bank = cal_bank_q;

  // Reasons to give up. An uncorrectable shadow row found during the walk is
  // held and fails the commit as UE when the walk ends, because every row of the
  // walk has to be read and counted before RESULT shows.
  assign shadow_ue = (mem_cfg_scrub_ue && (mem_cfg_scrub_ue_bank == shadow_bank)) ||
      apb_swap_shadow_read_ue;
  assign walking = commit_state_q == COMMIT_WALK;
  assign commit_abort = (commit_state_q != COMMIT_IDLE) && !commit_flip &&
      (!lnk_cfg_locked || apb_swap_cancel || (shadow_ue && !walking));
  assign rollback_abort = rollback_pending_q && !rollback_flip &&
      (!lnk_cfg_locked || apb_swap_cancel);

  // Parameter words in register order, read as APB reads them
  assign swap_apb_param_index = param_index_q;
  assign crc_next = dct_crc_pkg::crc32_word(crc_q, apb_swap_param_word);
  assign crc_final = crc_q ^ dct_crc_pkg::CRC32_XOROUT;
  assign orbit_ahead = apb_swap_commit_orbit - lnk_all_timing.orbit;
  assign target_ahead = (orbit_ahead != '0) && (orbit_ahead <= FUTURE_LIMIT);

  assign swap_apb_walk_request = (commit_state_q == COMMIT_WALK) && !walk_issued_q;

  // Commit sequence
  commit_state_e commit_state_next;
  logic commit_step;
  logic walk_start;
  logic walk_finished;
  logic params_last;

  assign walk_start = (commit_state_q == COMMIT_DRAIN_WAIT) && (drain_count_q == '0);
  assign walk_finished = walking && walk_issued_q && mem_cfg_walk.done;
  assign params_last = (commit_state_q == COMMIT_PARAMS) &&
      (param_index_q == PARAM_INDEX_W'(PARAM_WORDS - 1));
  assign commit_step = apb_swap_commit || walk_start || walk_finished || params_last ||
      (commit_state_q == COMMIT_CHECK) || commit_abort || commit_flip;

  always_comb begin
    commit_state_next = commit_state_q;
    unique case (commit_state_q)
      COMMIT_IDLE: begin
        if (apb_swap_commit) begin
          commit_state_next = COMMIT_DRAIN_WAIT;
        end
      end
      COMMIT_DRAIN_WAIT: begin
        if (walk_start) begin
          commit_state_next = COMMIT_WALK;
        end
      end
      COMMIT_WALK: begin
        if (walk_finished) begin
          commit_state_next = COMMIT_PARAMS;
        end
      end
      COMMIT_PARAMS: begin
        if (params_last) begin
          commit_state_next = COMMIT_CHECK;
        end
      end
      COMMIT_CHECK: begin
        commit_state_next = check_pass ? COMMIT_ARMED : COMMIT_IDLE;
      end
      COMMIT_ARMED: begin
        commit_state_next = COMMIT_ARMED;
      end
      default: commit_state_next = COMMIT_IDLE;
    endcase
    if (commit_abort || commit_flip) begin
      commit_state_next = COMMIT_IDLE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_state_q <= COMMIT_IDLE;
    end else if (commit_step) begin
      commit_state_q <= commit_state_next;
    end
  end

  // Walk grant and uncorrectable rows seen while the walk runs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_issued_q <= 1'b0;
    end else if (apb_swap_walk_granted || walk_start || commit_abort || commit_flip) begin
      walk_issued_q <= apb_swap_walk_granted && !commit_abort;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_scrub_ue_q <= 1'b0;
    end else if ((walking && shadow_ue) || walk_start || commit_abort || commit_flip) begin
      walk_scrub_ue_q <= walking && shadow_ue && !commit_abort;
    end
  end

  // CRC over the walked rows, then the parameter block
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q <= dct_crc_pkg::CRC32_INIT;
      walk_ue_q <= 1'b0;
      param_index_q <= '0;
    end else if (walk_start) begin
      crc_q <= dct_crc_pkg::CRC32_INIT;
      walk_ue_q <= 1'b0;
      param_index_q <= '0;
    end else if (walk_finished) begin
      crc_q <= mem_cfg_walk.crc;
      walk_ue_q <= mem_cfg_walk.ue || walk_scrub_ue_q || shadow_ue;
    end else if (commit_state_q == COMMIT_PARAMS) begin
      crc_q <= crc_next;
      param_index_q <= param_index_q + 1'b1;
    end
  end

  // Checksum of the last walk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_crc_q <= '0;
    end else if (commit_state_q == COMMIT_CHECK) begin
      walk_crc_q <= crc_final;
    end
  end

  // Rollback request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rollback_pending_q <= 1'b0;
    end else if (rollback_flip || rollback_abort) begin
      rollback_pending_q <= 1'b0;
    end else if (apb_swap_rollback) begin
      rollback_pending_q <= 1'b1;
    end
  end

  // Pointer, configured banks and drain
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_bank_q <= 1'b0;
      configured_q <= '0;
      swapped_q <= 1'b0;
    end else if (flip) begin
      active_bank_q <= shadow_bank;
      swapped_q <= 1'b1;
      if (commit_flip) begin
        configured_q[shadow_bank] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_count_q <= '0;
    end else if (flip) begin
      drain_count_q <= DRAIN_W'(DRAIN_XINGS);
    end else if ((lnk_all_timing.phase == '0) && (drain_count_q != '0)) begin
      drain_count_q <= drain_count_q - 1'b1;
    end
  end

  // Shadow written since the last swap
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dirty_q <= 1'b0;
    end else if (flip) begin
      dirty_q <= 1'b0;
    end else if (apb_swap_shadow_written) begin
      dirty_q <= 1'b1;
    end
  end

  // Result of the last commit or rollback, with a strobe for the monitor
  logic result_valid_q;
  logic result_update;

  assign result_update = commit_flip || rollback_flip || commit_abort || rollback_abort ||
      ((commit_state_q == COMMIT_CHECK) &&
       (walk_ue_q || (crc_final != apb_swap_commit_crc) || !target_ahead));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
    end else if (result_update || result_valid_q) begin
      result_valid_q <= result_update;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_q <= RESULT_NONE;
    end else if (commit_flip) begin
      result_q <= RESULT_OK;
    end else if (rollback_flip) begin
      result_q <= RESULT_ROLLBACK;
    end else if (commit_abort || rollback_abort) begin
      if (!lnk_cfg_locked) begin
        result_q <= RESULT_RESYNC;
      end else if (apb_swap_cancel) begin
        result_q <= RESULT_CANCELLED;
      end else begin
        result_q <= RESULT_UE;
      end
    end else if (commit_state_q == COMMIT_CHECK) begin
      if (walk_ue_q) begin
        result_q <= RESULT_UE;
      end else if (crc_final != apb_swap_commit_crc) begin
        result_q <= RESULT_MISMATCH;
      end else if (!target_ahead) begin
        result_q <= RESULT_PAST;
      end
    end
  end

  assign swap_all_active_bank = active_bank_q;
  assign swap_out_configured = configured_q;
  assign swap_apb_shadow_in_use = (drain_count_q != '0);
  assign swap_apb_commit_pending = (commit_state_q != COMMIT_IDLE);
  assign swap_apb_armed = (commit_state_q == COMMIT_ARMED);
  assign swap_apb_rollback_pending = rollback_pending_q;
  assign swap_apb_flip = flip;
  assign swap_apb_dirty = dirty_q;
  assign swap_apb_swapped = swapped_q;
  assign swap_apb_result = result_q;
  assign swap_apb_result_valid = result_valid_q;
  assign swap_apb_walk_crc = walk_crc_q;

  logic unused_timing;
  assign unused_timing = ^{lnk_all_timing.running, lnk_all_timing.bcn};

endmodule
