// Interface checks of dct_cfg

module dct_cfg_chk
  import dct_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pready,
    input dct_timing_t lnk_all_timing,
    input dct_tbl_req_t cfg_mem_req,
    input dct_tbl_rsp_t mem_cfg_rsp,
    input logic active_bank,
    input logic shadow_in_use,
    input logic cfg_cal_bank,
    input logic mem_all_clear_done
);

  // APB response only in an access phase, one cycle long
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> (psel && penable));

  a_ready_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) pready |=> !pready);

  a_no_ready_before_clear :
  assert property (@(posedge clk) disable iff (!rst_n) !mem_all_clear_done |-> !pready);

  // Table request held until done
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cfg_mem_req.valid && !mem_cfg_rsp.done) |=>
      (cfg_mem_req.valid && $stable(
      cfg_mem_req.op
  ) && $stable(
      cfg_mem_req.bank
  ) && $stable(
      cfg_mem_req.row
  ) && $stable(
      cfg_mem_req.word
  ) && $stable(
      cfg_mem_req.wdata
  )));

  a_done_only_for_req :
  assert property (@(posedge clk) disable iff (!rst_n) mem_cfg_rsp.done |-> cfg_mem_req.valid);

  // Nothing writes a bank in use
  a_write_to_shadow_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cfg_mem_req.valid && (cfg_mem_req.op != TBL_OP_READ)) |->
      ((cfg_mem_req.bank != active_bank) && !shadow_in_use));

  // The pointer moves only at phase 0 of a BC0 crossing
  a_pointer_at_bc0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cfg_cal_bank != active_bank) |->
      (lnk_all_timing.running && (lnk_all_timing.phase == '0) && (lnk_all_timing.bcn == '0)));

  a_pointer_stable :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      active_bank
  ) |-> $past(
      cfg_cal_bank != active_bank
  ));

endmodule

bind dct_cfg dct_cfg_chk u_dct_cfg_chk (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pready(pready),
    .lnk_all_timing(lnk_all_timing),
    .cfg_mem_req(cfg_mem_req),
    .mem_cfg_rsp(mem_cfg_rsp),
    .active_bank(active_bank),
    .shadow_in_use(shadow_in_use),
    .cfg_cal_bank(cfg_cal_bank),
    .mem_all_clear_done(mem_all_clear_done)
);
