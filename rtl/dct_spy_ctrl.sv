// Spy control: capture, trigger, playback and the output record queue.
// Everything follows the crossing in the link alignment register. Capture takes
// whole crossings from word 0, and the trigger and the post-trigger count pick the
// last one. Playback decides at word 6 of the crossing before, which is the last
// point at which the read of word 0 still reaches the lane in time. Every captured
// or played crossing leaves a record that comes back 79 cycles later, when its
// output frame starts, and names the output entry.
module dct_spy_ctrl
  import dct_pkg::*;
  import dct_spy_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Crossing in the alignment register
    input logic              lnk_spy_locked,
    input logic [WORD_W-1:0] lnk_spy_word_s1,
    input logic [ BCN_W-1:0] lnk_spy_bcn_s1,
    input logic [ BCN_W-1:0] cfg_spy_orbit_len,

    // Commands, already checked, and settings
    input logic                   regs_ctrl_arm,
    input logic                   regs_ctrl_trigger,
    input logic                   regs_ctrl_play,
    input logic                   regs_ctrl_stop,
    input logic                   event_ctrl_trigger,
    input logic [SPY_ENTRY_W-1:0] regs_ctrl_post_count,
    input logic [SPY_ENTRY_W-1:0] regs_ctrl_play_first,
    input logic [SPY_ENTRY_W-1:0] regs_ctrl_play_length,
    input logic                   regs_ctrl_play_loop,
    input logic                   regs_ctrl_capture_out,
    input logic [      BCN_W-1:0] regs_ctrl_first_tag,

    // State for the registers
    output spy_status_t                     ctrl_regs_status,
    output spy_position_t                   ctrl_regs_position,
    output logic                            ctrl_regs_tag_write,
    output logic          [SPY_ENTRY_W-1:0] ctrl_regs_tag_entry,
    output logic          [      BCN_W-1:0] ctrl_regs_tag_bcn,

    // Ring
    output logic      ctrl_ring_capture_s1,
    output spy_slot_t ctrl_ring_capture_slot_s1,
    output logic      ctrl_ring_play_read,
    output spy_slot_t ctrl_ring_play_slot,
    output logic      ctrl_ring_out_sample,
    output spy_slot_t ctrl_ring_out_slot,

    output logic           spy_lnk_playback_s1,
    output dct_spy_event_t spy_mon_event
);

  localparam logic [WORD_W-1:0] MATCH_WORD = WORD_W'(ORBIT_LEN_WORD);
  localparam logic [WORD_W-1:0] DECIDE_WORD = WORD_W'(6);
  localparam int READ_AHEAD = WORDS_PER_XING - int'(DECIDE_WORD);
  localparam int RECORD_DELAY = SPY_OUTPUT_DELAY - 1;
  localparam int RECORD_DEPTH = 16;
  localparam int RECORD_PTR_W = $clog2(RECORD_DEPTH);
  localparam logic [SPY_COUNT_W-1:0] RING_FULL = SPY_COUNT_W'(SPY_ENTRIES);

  logic word_first;
  logic word_last;

  assign word_first = lnk_spy_locked && (lnk_spy_word_s1 == '0);
  assign word_last  = lnk_spy_word_s1 == LAST_WORD;

  // Capture state
  logic                   armed_q;
  logic                   triggered_q;
  logic                   trigger_pending_q;
  logic                   stop_q;
  logic                   frozen_q;
  logic                   draining_q;
  logic                   crossing_q;
  logic [SPY_ENTRY_W-1:0] next_q;
  logic [SPY_ENTRY_W-1:0] start_q;
  logic [SPY_ENTRY_W-1:0] current_q;
  logic [SPY_ENTRY_W-1:0] trigger_entry_q;
  logic [SPY_ENTRY_W-1:0] remaining_q;
  logic [SPY_COUNT_W-1:0] filled_q;

  logic                   capture_last;
  logic                   capture_start;
  logic                   capture_now;
  logic                   crossing_next;
  logic                   capture_end;
  logic                   trigger_take;
  logic [SPY_ENTRY_W-1:0] capture_entry;
  logic                   records_idle_after;

  assign capture_last  = stop_q || (triggered_q && (remaining_q == '0));
  assign capture_start = armed_q && word_first && !capture_last;
  assign capture_now   = capture_start || (crossing_q && lnk_spy_locked);
  assign crossing_next = capture_now && !word_last;
  assign capture_entry = capture_start ? next_q : current_q;
  assign capture_end   = armed_q && !crossing_next && (capture_last || regs_ctrl_stop);
  assign trigger_take  = trigger_pending_q && capture_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
      triggered_q <= 1'b0;
      trigger_pending_q <= 1'b0;
      stop_q <= 1'b0;
      frozen_q <= 1'b0;
      draining_q <= 1'b0;
      crossing_q <= 1'b0;
      start_q <= '0;
      filled_q <= '0;
      remaining_q <= '0;
      trigger_entry_q <= '0;
    end else if (regs_ctrl_arm) begin
      armed_q <= 1'b1;
      triggered_q <= 1'b0;
      trigger_pending_q <= 1'b0;
      stop_q <= 1'b0;
      frozen_q <= 1'b0;
      draining_q <= 1'b0;
      start_q <= next_q;
      filled_q <= '0;
      remaining_q <= '0;
    end else if (armed_q || draining_q || crossing_q) begin
      crossing_q <= crossing_next;

      if (capture_start && filled_q != RING_FULL) begin
        filled_q <= filled_q + 1'b1;
      end

      // Trigger
      if (trigger_take) begin
        triggered_q <= 1'b1;
        trigger_pending_q <= 1'b0;
        trigger_entry_q <= capture_entry;
        remaining_q <= regs_ctrl_post_count;
      end else begin
        if (armed_q && !triggered_q && (event_ctrl_trigger || regs_ctrl_trigger)) begin
          trigger_pending_q <= 1'b1;
        end
        if (capture_start && triggered_q) begin
          remaining_q <= remaining_q - 1'b1;
        end
      end

      if (regs_ctrl_stop && armed_q) begin
        stop_q <= 1'b1;
      end

      // End of capture, then the output words still on their way
      if (capture_end) begin
        armed_q <= 1'b0;
        stop_q <= 1'b0;
        trigger_pending_q <= 1'b0;
        frozen_q <= records_idle_after;
        draining_q <= !records_idle_after;
      end else if (draining_q && records_idle_after) begin
        draining_q <= 1'b0;
        frozen_q   <= 1'b1;
      end
    end
  end

  // Ring position, which only reset and capture move
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_q <= '0;
      current_q <= '0;
    end else if (capture_start) begin
      next_q <= next_q + 1'b1;
      current_q <= next_q;
    end
  end

  assign ctrl_regs_tag_write = capture_start;
  assign ctrl_regs_tag_entry = next_q;
  assign ctrl_regs_tag_bcn = lnk_spy_bcn_s1;

  assign ctrl_ring_capture_s1 = capture_now;
  assign ctrl_ring_capture_slot_s1.entry = capture_entry;
  assign ctrl_ring_capture_slot_s1.word = lnk_spy_word_s1;

  // Playback. The BCN of the next crossing is compared with the tag one word ahead
  // of the decision. ORBIT_LEN is sampled at the word where dct_lnk_timing takes its
  // copy, so the prediction and the crossing use the same orbit length.
  spy_play_state_e                    play_q;
  dct_play_result_e                   result_q;
  logic                               last_pass_q;
  logic                               match_q;
  logic                               no_bcn_q;
  logic                               reading_q;
  logic                               played_q;
  logic             [SPY_ENTRY_W-1:0] play_entry_q;
  logic             [SPY_ENTRY_W-1:0] play_left_q;
  logic             [        BCN_W:0] bcn_plus_one;
  logic             [      BCN_W-1:0] bcn_next;

  assign bcn_plus_one = {1'b0, lnk_spy_bcn_s1} + 1'b1;
  assign bcn_next = bcn_plus_one >= {1'b0, cfg_spy_orbit_len} ? '0 : bcn_plus_one[BCN_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_q  <= 1'b0;
      no_bcn_q <= 1'b0;
    end else if (lnk_spy_locked && (lnk_spy_word_s1 == MATCH_WORD)) begin
      match_q  <= bcn_next == regs_ctrl_first_tag;
      no_bcn_q <= regs_ctrl_first_tag >= cfg_spy_orbit_len;
    end
  end

  logic decide;
  logic pass_over;
  logic seek;
  spy_play_state_e play_next;
  dct_play_result_e result_next;
  logic last_pass_next;
  logic read_next;
  logic [SPY_ENTRY_W-1:0] entry_next;
  logic [SPY_ENTRY_W-1:0] left_next;
  logic play_done;
  logic play_error;

  assign decide = lnk_spy_locked && (lnk_spy_word_s1 == DECIDE_WORD);
  assign pass_over = (play_q == PLAY_PASS) && (play_left_q == '0);
  assign seek = (play_q == PLAY_WAIT) || (pass_over && regs_ctrl_play_loop && !last_pass_q);

  always_comb begin
    play_next = play_q;
    result_next = result_q;
    last_pass_next = last_pass_q;
    read_next = reading_q;
    entry_next = play_entry_q;
    left_next = play_left_q;
    play_done = 1'b0;
    play_error = 1'b0;

    if (regs_ctrl_play) begin
      play_next = PLAY_WAIT;
      last_pass_next = 1'b0;
    end else if ((play_q != PLAY_OFF) && !lnk_spy_locked) begin
      play_next   = PLAY_OFF;
      result_next = PLAY_RESULT_RESYNC;
      read_next   = 1'b0;
      play_error  = 1'b1;
    end else if (decide && (play_q != PLAY_OFF)) begin
      read_next = 1'b0;
      if ((play_q == PLAY_PASS) && !pass_over) begin
        read_next  = 1'b1;
        entry_next = play_entry_q + 1'b1;
        left_next  = play_left_q - 1'b1;
      end else if (seek) begin
        if (no_bcn_q) begin
          play_next   = PLAY_OFF;
          result_next = PLAY_RESULT_NO_BCN;
          play_error  = 1'b1;
        end else if (match_q) begin
          play_next  = PLAY_PASS;
          read_next  = 1'b1;
          entry_next = regs_ctrl_play_first;
          left_next  = regs_ctrl_play_length;
        end else begin
          play_next = PLAY_WAIT;
        end
      end else begin
        play_next   = PLAY_OFF;
        result_next = last_pass_q ? PLAY_RESULT_STOPPED : PLAY_RESULT_DONE;
        play_done   = 1'b1;
      end
    end

    // A STOP ends a wait at once and lets a running pass finish
    if (regs_ctrl_stop && (play_q != PLAY_OFF)) begin
      if (play_next == PLAY_WAIT) begin
        play_next   = PLAY_OFF;
        result_next = PLAY_RESULT_STOPPED;
        play_done   = 1'b1;
      end else if (play_next == PLAY_PASS) begin
        last_pass_next = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      play_q <= PLAY_OFF;
      result_q <= PLAY_RESULT_NONE;
      last_pass_q <= 1'b0;
      reading_q <= 1'b0;
      play_entry_q <= '0;
      play_left_q <= '0;
    end else if (regs_ctrl_play || play_q != PLAY_OFF || reading_q) begin
      play_q <= play_next;
      result_q <= result_next;
      last_pass_q <= last_pass_next;
      reading_q <= read_next && lnk_spy_locked;
      play_entry_q <= entry_next;
      play_left_q <= left_next;
    end
  end

  // Crossing in the alignment register that was played, for its header
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      played_q <= 1'b0;
    end else if (word_first || !lnk_spy_locked) begin
      played_q <= word_first && reading_q;
    end
  end

  assign spy_lnk_playback_s1 = played_q;

  // Reads run from word 6 of the crossing before to word 5 of the played one, for
  // words 0 to 8
  logic [WORD_W-1:0] read_word;

  always_comb begin
    if (lnk_spy_word_s1 >= DECIDE_WORD) begin
      read_word = lnk_spy_word_s1 - DECIDE_WORD;
    end else begin
      read_word = lnk_spy_word_s1 + WORD_W'(READ_AHEAD);
    end
  end

  assign ctrl_ring_play_read = lnk_spy_locked && (decide ? read_next : reading_q);
  assign ctrl_ring_play_slot.entry = decide ? entry_next : play_entry_q;
  assign ctrl_ring_play_slot.word = read_word;

  // Output records
  typedef struct packed {
    logic write;
    logic [SPY_ENTRY_W-1:0] entry;
  } record_t;

  logic                       record_push;
  record_t                    record_in;
  logic    [RECORD_DELAY-1:0] record_mark_q;
  record_t [RECORD_DEPTH-1:0] record_q;
  logic    [RECORD_PTR_W-1:0] record_write_q;
  logic    [RECORD_PTR_W-1:0] record_read_q;
  logic    [  RECORD_PTR_W:0] record_count_q;
  logic                       record_pop;
  logic    [  RECORD_PTR_W:0] record_count_next;
  logic                       out_active_q;
  logic                       out_write_q;
  logic    [ SPY_ENTRY_W-1:0] out_entry_q;
  logic    [      WORD_W-1:0] out_word_q;
  logic                       out_active_next;
  logic                       out_pending_q;

  assign record_push = capture_start || (word_first && reading_q);
  assign record_in.write = capture_start || regs_ctrl_capture_out;
  assign record_in.entry = capture_start ? next_q : play_entry_q;
  assign record_pop = record_mark_q[RECORD_DELAY-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_mark_q <= '0;
    end else if (record_push || (record_mark_q != '0)) begin
      record_mark_q <= {record_mark_q[RECORD_DELAY-2:0], record_push};
    end
  end

  always_ff @(posedge clk) begin
    if (record_push) begin
      record_q[record_write_q] <= record_in;
    end
  end

  assign record_count_next = record_count_q + (RECORD_PTR_W + 1)'(record_push)
      - (RECORD_PTR_W + 1)'(record_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_write_q <= '0;
      record_read_q  <= '0;
      record_count_q <= '0;
    end else if (record_push || record_pop) begin
      record_write_q <= record_write_q + RECORD_PTR_W'(record_push);
      record_read_q  <= record_read_q + RECORD_PTR_W'(record_pop);
      record_count_q <= record_count_next;
    end
  end

  // Output word sequencer, word 0 with the pop and words 1 to 8 after it
  assign out_active_next = record_pop || (out_active_q && (out_word_q != LAST_WORD));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_active_q <= 1'b0;
      out_write_q  <= 1'b0;
      out_entry_q  <= '0;
      out_word_q   <= '0;
    end else if (record_pop || out_active_q) begin
      out_active_q <= out_active_next;
      if (record_pop) begin
        out_write_q <= record_q[record_read_q].write;
        out_entry_q <= record_q[record_read_q].entry;
        out_word_q  <= WORD_W'(1);
      end else begin
        out_word_q <= out_word_q + 1'b1;
      end
    end
  end

  assign ctrl_ring_out_sample = record_pop ? record_q[record_read_q].write
      : (out_active_q && out_write_q);
  assign ctrl_ring_out_slot.entry = record_pop ? record_q[record_read_q].entry : out_entry_q;
  assign ctrl_ring_out_slot.word = record_pop ? '0 : out_word_q;

  // The ring write comes one cycle after the sample, so a sample this cycle keeps
  // the queue busy for one more
  assign records_idle_after = (record_count_next == '0) && !out_active_next &&
      !(record_pop || out_active_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_pending_q <= 1'b0;
    end else if (!records_idle_after || out_pending_q) begin
      out_pending_q <= !records_idle_after;
    end
  end

  // Status
  assign ctrl_regs_status.armed = armed_q;
  assign ctrl_regs_status.triggered = triggered_q;
  assign ctrl_regs_status.frozen = frozen_q;
  assign ctrl_regs_status.waiting = play_q == PLAY_WAIT;
  assign ctrl_regs_status.playing = play_q == PLAY_PASS;
  assign ctrl_regs_status.busy = armed_q || draining_q || (play_q != PLAY_OFF) || out_pending_q;
  assign ctrl_regs_status.result = result_q;

  assign ctrl_regs_position.next = next_q;
  assign ctrl_regs_position.oldest = (filled_q == RING_FULL) ? next_q : start_q;
  assign ctrl_regs_position.trigger = trigger_entry_q;
  assign ctrl_regs_position.filled = filled_q;

  // Events
  logic frozen_set;
  logic event_strobe;

  assign frozen_set   = (capture_end && records_idle_after) || (draining_q && records_idle_after);
  assign event_strobe = trigger_take || frozen_set || play_done || play_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spy_mon_event <= '0;
    end else if (event_strobe || (spy_mon_event != '0)) begin
      spy_mon_event.triggered <= trigger_take;
      spy_mon_event.frozen <= frozen_set;
      spy_mon_event.playback_done <= play_done;
      spy_mon_event.playback_error <= play_error;
    end
  end

endmodule
