// Register handshake and ring access checks of dct_spy

module dct_spy_chk
  import dct_pkg::*;
  import dct_spy_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input dct_reg_req_t   cfg_spy_req,
    input dct_reg_rsp_t   spy_cfg_rsp,
    input spy_status_t    status,
    input spy_window_op_t ring_op_q,
    input logic           ctrl_ring_capture_s1,
    input logic           ctrl_ring_play_read,
    input logic           ctrl_ring_out_sample,
    input logic           lnk_spy_locked
);

  // Every request is answered exactly three cycles later, one at a time
  a_response_latency :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_spy_req.valid |-> ##3 spy_cfg_rsp.done);

  a_response_requested :
  assert property (@(posedge clk) disable iff (!rst_n) spy_cfg_rsp.done |-> $past(
      cfg_spy_req.valid, 3
  ));

  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_spy_req.valid |=> !cfg_spy_req.valid ##1 !cfg_spy_req.valid ##1 !cfg_spy_req.valid);

  a_request_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(cfg_spy_req.valid));

  a_response_known :
  assert property (@(posedge clk) disable iff (!rst_n) spy_cfg_rsp.done |-> !$isunknown(
      {spy_cfg_rsp.error, spy_cfg_rsp.rdata}
  ));

  a_error_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      spy_cfg_rsp.done && spy_cfg_rsp.error |-> spy_cfg_rsp.rdata == '0);

  // The window only reaches the rings while nothing else does
  a_window_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_op_q.valid |-> !status.busy && !ctrl_ring_capture_s1 && !ctrl_ring_play_read
      && !ctrl_ring_out_sample);

  a_capture_or_play :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(ctrl_ring_capture_s1 && ctrl_ring_play_read));

  a_capture_not_during_playback :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(status.armed && (status.waiting || status.playing)));

  a_frozen_not_armed :
  assert property (@(posedge clk) disable iff (!rst_n) !(status.frozen && status.armed));

  a_busy_covers_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      status.armed || status.waiting || status.playing |-> status.busy);

  a_play_only_locked :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_ring_play_read |-> lnk_spy_locked);

  a_capture_only_locked :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_ring_capture_s1 |-> lnk_spy_locked);

endmodule

bind dct_spy dct_spy_chk u_dct_spy_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .cfg_spy_req         (cfg_spy_req),
    .spy_cfg_rsp         (spy_cfg_rsp),
    .status              (status),
    .ring_op_q           (ring_op_q),
    .ctrl_ring_capture_s1(ctrl_ring_capture_s1),
    .ctrl_ring_play_read (ctrl_ring_play_read),
    .ctrl_ring_out_sample(ctrl_ring_out_sample),
    .lnk_spy_locked      (lnk_spy_locked)
);
