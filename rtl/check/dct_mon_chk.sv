// Monitor checks: register handshake, event inputs, counters and status

module dct_mon_chk
  import dct_pkg::*;
  import dct_lnk_pkg::*;
#(
    parameter int LANES   = 36,
    parameter int COUNT_W = MON_COUNT_W
) (
    input logic                                                clk,
    input logic                                                rst_n,
    input logic           [            LANES-1:0]              lnk_mon_lane_error,
    input dct_lnk_check_t [            LANES-1:0]              lnk_mon_lane_check,
    input logic           [            LANES-1:0]              lnk_mon_lane_lost,
    input dct_cfg_event_t                                      cfg_all_event,
    input dct_reg_req_t                                        cfg_mon_req,
    input dct_reg_rsp_t                                        mon_cfg_rsp,
    input logic                                                irq,
    input logic                                                counters_clear,
    input logic           [     MON_STATUS_W-1:0]              status_q,
    input logic           [     MON_STATUS_W-1:0]              status_w1c,
    input logic           [     MON_STATUS_W-1:0]              pending,
    input logic           [MON_WIDE_COUNTERS-1:0][COUNT_W-1:0] wide_count
);

  // Register window: one request at a time, answered two cycles later
  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_mon_req.valid |=> !cfg_mon_req.valid);

  a_done_after_two :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_mon_req.valid |-> ##2 mon_cfg_rsp.done);

  a_done_only_for_request :
  assert property (@(posedge clk) disable iff (!rst_n) mon_cfg_rsp.done |-> $past(
      cfg_mon_req.valid, 2
  ));

  a_error_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) mon_cfg_rsp.error |-> mon_cfg_rsp.done);

  // Lane events: kinds only for a bad frame, and a bad frame has a kind
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_kind_with_error :
    assert property (@(posedge clk) disable iff (!rst_n)
        (lnk_mon_lane_check[lane] != '0) == lnk_mon_lane_error[lane]);

    a_lost_with_error :
    assert property (@(posedge clk) disable iff (!rst_n)
        lnk_mon_lane_lost[lane] |-> lnk_mon_lane_error[lane]);
  end

  a_result_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_all_event.result_valid |-> cfg_all_event.result != RESULT_NONE);

  // Counters only grow between clears
  for (genvar index = 0; index < MON_WIDE_COUNTERS; index++) begin : g_counter
    a_count_grows :
    assert property (@(posedge clk) disable iff (!rst_n) !$past(
        counters_clear
    ) |-> wide_count[index] >= $past(
        wide_count[index]
    ));
  end

  // Status bits fall only by their own W1C, and irq follows the pending bits
  for (genvar bit_index = 0; bit_index < MON_STATUS_W; bit_index++) begin : g_status
    a_status_sticky :
    assert property (@(posedge clk) disable iff (!rst_n) $fell(
        status_q[bit_index]
    ) |-> $past(
        status_w1c[bit_index]
    ));
  end

  a_irq_registered :
  assert property (@(posedge clk) disable iff (!rst_n) irq == $past(pending != '0));

endmodule

bind dct_mon dct_mon_chk #(
    .LANES  (LANES),
    .COUNT_W(COUNT_W)
) u_dct_mon_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .lnk_mon_lane_error(lnk_mon_lane_error),
    .lnk_mon_lane_check(lnk_mon_lane_check),
    .lnk_mon_lane_lost (lnk_mon_lane_lost),
    .cfg_all_event     (cfg_all_event),
    .cfg_mon_req       (cfg_mon_req),
    .mon_cfg_rsp       (mon_cfg_rsp),
    .irq               (irq),
    .counters_clear    (counters_clear),
    .status_q          (status_q),
    .status_w1c        (status_w1c),
    .pending           (pending),
    .wide_count        (wide_count)
);
