// Capture, playback and output record checks of dct_spy_ctrl

module dct_spy_ctrl_chk
  import dct_pkg::*;
  import dct_spy_pkg::*;
#(
    parameter int RECORD_PTR_W = 4
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        lnk_spy_locked,
    input logic      [     WORD_W-1:0] lnk_spy_word_s1,
    input logic                        capture_start,
    input logic                        ctrl_ring_capture_s1,
    input spy_slot_t                   ctrl_ring_capture_slot_s1,
    input logic                        ctrl_ring_play_read,
    input logic                        record_push,
    input logic                        record_pop,
    input logic      [ RECORD_PTR_W:0] record_count_q,
    input logic      [SPY_COUNT_W-1:0] filled_q,
    input logic                        triggered_q,
    input logic      [SPY_ENTRY_W-1:0] remaining_q,
    input logic                        armed_q,
    input logic                        frozen_q,
    input logic                        draining_q
);

  // Capture writes the word that is in the alignment register, from word 0 on
  a_capture_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_ring_capture_s1 |-> ctrl_ring_capture_slot_s1.word == lnk_spy_word_s1);

  a_capture_starts_at_word_0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_start |-> lnk_spy_locked && lnk_spy_word_s1 == '0);

  a_capture_whole_crossing :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_ring_capture_s1 && lnk_spy_word_s1 != LAST_WORD ##1 lnk_spy_locked
      |-> ctrl_ring_capture_s1);

  // Every record comes back exactly when its output frame starts, and the queue
  // holds at most the crossings of one output latency
  localparam int RecordsMax = (SPY_OUTPUT_DELAY + WORDS_PER_XING - 1) / WORDS_PER_XING;

  a_record_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_push |-> ##(SPY_OUTPUT_DELAY - 1) record_pop);

  a_record_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_count_q <= (RECORD_PTR_W + 1)'(RecordsMax));

  a_record_pop_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n) record_pop |-> record_count_q != '0);

  a_filled_range :
  assert property (@(posedge clk) disable iff (!rst_n) filled_q <= SPY_COUNT_W'(SPY_ENTRIES));

  a_no_capture_after_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_start |-> !(triggered_q && remaining_q == '0));

  a_capture_states_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({armed_q, frozen_q, draining_q}));

  a_play_reads_locked :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_ring_play_read |-> lnk_spy_locked);

endmodule

bind dct_spy_ctrl dct_spy_ctrl_chk #(
    .RECORD_PTR_W(RECORD_PTR_W)
) u_dct_spy_ctrl_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .lnk_spy_locked           (lnk_spy_locked),
    .lnk_spy_word_s1          (lnk_spy_word_s1),
    .capture_start            (capture_start),
    .ctrl_ring_capture_s1     (ctrl_ring_capture_s1),
    .ctrl_ring_capture_slot_s1(ctrl_ring_capture_slot_s1),
    .ctrl_ring_play_read      (ctrl_ring_play_read),
    .record_push              (record_push),
    .record_pop               (record_pop),
    .record_count_q           (record_count_q),
    .filled_q                 (filled_q),
    .triggered_q              (triggered_q),
    .remaining_q              (remaining_q),
    .armed_q                  (armed_q),
    .frozen_q                 (frozen_q),
    .draining_q               (draining_q)
);
