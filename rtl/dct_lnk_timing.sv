// Crossing timing: phase, BCN and orbit.
// The word counter follows the crossing in the alignment register, and its BCN and
// orbit start at the lock. The phase counter runs on its own from the end of the bank
// clear. After a lock it waits in phase 8 until word 8 is in the alignment register,
// so from then on phase and word index agree and phase 0 starts two cycles after
// word 8 was at the alignment point. Crossings are processed from FIRST_BCN of the
// lock orbit until a resync.
module dct_lnk_timing
  import dct_pkg::*;
  import dct_lnk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                    mem_all_clear_done,
    input logic                    align_all_locked,
    input logic                    align_timing_lock,
    input logic [WORD_INDEX_W-1:0] align_timing_lock_word,
    input logic                    cfg_lnk_resync,
    input logic [       BCN_W-1:0] cfg_lnk_orbit_len,
    input logic [     ORBIT_W-1:0] cfg_lnk_orbit_preset,

    // Crossing in the alignment register
    output logic [WORD_INDEX_W-1:0] timing_lane_word_s1,
    output logic [       BCN_W-1:0] timing_lane_bcn_s1,
    output logic [     ORBIT_W-1:0] timing_lnk_orbit_s1,
    output logic                    timing_lane_relock,
    output logic                    timing_lane_check,

    // Crossing schedule
    output logic        [PHASE_W-1:0] timing_lnk_phase,
    output logic                      timing_lnk_slot_start,
    output logic                      timing_lnk_issue,
    output dct_timing_t               lnk_all_timing
);

  localparam logic [WORD_INDEX_W-1:0] LAST_WORD = WORD_INDEX_W'(WORDS_PER_XING - 1);

  // Word counter
  logic [WORD_INDEX_W-1:0] word_q;
  logic                    crossing_end;

  assign crossing_end = align_all_locked && (word_q == LAST_WORD);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q <= '0;
    end else if (align_timing_lock || align_all_locked || word_q != '0) begin
      if (align_timing_lock) begin
        word_q <= align_timing_lock_word;
      end else if (!align_all_locked || crossing_end) begin
        word_q <= '0;
      end else begin
        word_q <= word_q + 1'b1;
      end
    end
  end

  // BCN and orbit of the aligned crossing
  logic [  BCN_W-1:0] bcn_q;
  logic [ORBIT_W-1:0] orbit_q;
  logic               processed_q;
  logic [    BCN_W:0] bcn_plus_one;
  logic [  BCN_W-1:0] bcn_next;

  // Orbit length of the next crossing. It is sampled at a fixed word of the crossing
  // before, where the spy samples it for its playback decision, so a write can never
  // reach one of them and miss the other.
  logic [  BCN_W-1:0] orbit_len_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      orbit_len_q <= ORBIT_LEN_RESET;
    end else if (align_all_locked && (word_q == WORD_INDEX_W'(ORBIT_LEN_WORD))) begin
      orbit_len_q <= cfg_lnk_orbit_len;
    end
  end

  // A shortened ORBIT_LEN must not leave the counter above the wrap
  assign bcn_plus_one = {1'b0, bcn_q} + 1'b1;
  assign bcn_next = bcn_plus_one >= {1'b0, orbit_len_q} ? '0 : bcn_plus_one[BCN_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bcn_q <= '0;
      orbit_q <= '0;
      processed_q <= 1'b0;
    end else if (align_timing_lock || cfg_lnk_resync || crossing_end) begin
      if (align_timing_lock) begin
        bcn_q <= '0;
        orbit_q <= cfg_lnk_orbit_preset;
        processed_q <= 1'b0;
      end else if (cfg_lnk_resync) begin
        processed_q <= 1'b0;
      end else begin
        bcn_q <= bcn_next;
        if (bcn_next == '0) begin
          orbit_q <= orbit_q + 1'b1;
        end
        if (int'(bcn_next) == FIRST_BCN) begin
          processed_q <= 1'b1;
        end
      end
    end
  end

  assign timing_lane_word_s1 = word_q;
  assign timing_lane_bcn_s1  = bcn_q;
  assign timing_lnk_orbit_s1 = orbit_q;
  assign timing_lane_relock  = crossing_end && (bcn_next == '0);
  assign timing_lane_check   = crossing_end && processed_q && !cfg_lnk_resync;

  // Phase counter
  logic [PHASE_W-1:0] phase_q;
  logic [PHASE_W-1:0] phase_next;
  logic               phase_hold;

  assign phase_hold = align_all_locked && (word_q != LAST_WORD);

  always_comb begin
    if (phase_q != MAINT_PHASE) begin
      phase_next = phase_q + 1'b1;
    end else if (phase_hold) begin
      phase_next = MAINT_PHASE;
    end else begin
      phase_next = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= MAINT_PHASE;
    end else if (mem_all_clear_done) begin
      phase_q <= phase_next;
    end
  end

  assign timing_lnk_phase = phase_q;
  assign timing_lnk_slot_start = mem_all_clear_done && (phase_q == MAINT_PHASE) && !phase_hold;
  assign timing_lnk_issue = timing_lnk_slot_start && processed_q && align_all_locked
      && !cfg_lnk_resync;

  // Timing of the crossing in calibration
  logic               running_q;
  logic [  BCN_W-1:0] slot_bcn_q;
  logic [ORBIT_W-1:0] slot_orbit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      slot_bcn_q <= '0;
      slot_orbit_q <= '0;
    end else if (timing_lnk_slot_start) begin
      running_q <= timing_lnk_issue;
      if (timing_lnk_issue) begin
        slot_bcn_q   <= bcn_q;
        slot_orbit_q <= orbit_q;
      end
    end
  end

  assign lnk_all_timing.running = running_q;
  assign lnk_all_timing.phase = phase_q;
  assign lnk_all_timing.bcn = slot_bcn_q;
  assign lnk_all_timing.orbit = slot_orbit_q;

endmodule
