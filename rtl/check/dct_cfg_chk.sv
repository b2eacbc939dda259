// Interface checks of dct_cfg

module dct_cfg_chk
  import dct_pkg::*;
#(
    parameter int CORE = 16
) (
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pready,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] prdata,
    input logic pslverr,
    input logic access,
    input logic [APB_DATA_W-1:0] write_bits,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [APB_STRB_W-1:0] pstrb,
    input dct_timing_t lnk_all_timing,
    input dct_tbl_req_t cfg_mem_req,
    input dct_tbl_rsp_t mem_cfg_rsp,
    input logic active_bank,
    input logic shadow_in_use,
    input logic cfg_cal_bank,
    input logic mem_all_clear_done,
    input logic lnk_cfg_locked,
    input logic lnk_cfg_exchange,
    input logic [HX_DIRS-1:0] cfg_lnk_hx_tx_en,
    input logic [HX_DIRS-1:0] cfg_lnk_hx_rx_en,
    input logic [HX_HOP_W-1:0] cfg_lnk_hx_hop,
    input logic pwrite,
    input logic table_request,
    input logic param_written,
    input logic shadow_locked,
    input logic cmd_rollback,
    input logic commit_pending,
    input logic rollback_pending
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

  // Nothing writes a bank in use. The tag bank counts besides the pointer,
  // which shows the new bank only after the phase 0 of the swap crossing.
  a_write_to_shadow_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cfg_mem_req.valid && (cfg_mem_req.op != TBL_OP_READ)) |->
      ((cfg_mem_req.bank != active_bank) && (cfg_mem_req.bank != cfg_cal_bank) && !shadow_in_use));

  // The bank of the crossing in calibration is in use, also in the phase 0 of
  // the swap crossing, before the pointer has moved
  a_tag_bank_in_use :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cfg_mem_req.valid && (cfg_mem_req.bank == cfg_cal_bank)) |-> cfg_mem_req.in_use);

  // Shadow writes are judged in their access cycle, so none is taken up to and
  // including the last drain phase 0 or while the shadow is locked
  a_shadow_write_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      (param_written || (table_request && pwrite)) |-> (!shadow_in_use && !shadow_locked));

  // ROLLBACK only while locked and with nothing pending
  a_rollback_accepted_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_rollback |-> (lnk_cfg_locked && !commit_pending && !rollback_pending));

  // The pointer moves only at phase 0 of a processed BC0 crossing, so never at
  // crossings 0 and 1 of the lock orbit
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

  // Progress. The longest hold of the table port is a checksum walk, which reads
  // in phases 0 to 7 only, and an APB transfer can wait for one walk before its
  // own request. The margins cover the decoder pipeline, the phase 8 turns of a
  // read of a bank in use and the hold of phase 8 at lock.
  localparam int GRID = CORE + 2 * HALO;
  localparam int WALK_ROWS = GRID * GRID / 4 + CORE * 8;
  localparam int PORT_BOUND = WALK_ROWS * PHASES / DATA_PHASES + 64;
  localparam int CLEAR_CYCLES = CORE * 4 + 2;
  localparam int APB_BOUND = 2 * PORT_BOUND + CLEAR_CYCLES + 16;

  int unsigned port_held_cycles;
  int unsigned apb_wait_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_held_cycles <= 0;
      apb_wait_cycles  <= 0;
    end else begin
      port_held_cycles <= (cfg_mem_req.valid && !mem_cfg_rsp.done) ? port_held_cycles + 1 : 0;
      apb_wait_cycles  <= (psel && penable && !pready) ? apb_wait_cycles + 1 : 0;
    end
  end

  a_port_progress :
  assert property (@(posedge clk) disable iff (!rst_n) port_held_cycles < PORT_BOUND);

  a_apb_progress :
  assert property (@(posedge clk) disable iff (!rst_n) apb_wait_cycles < APB_BOUND);

  // LINK_STATUS.LOCKED as seen at the APB. A read returns the state of its access
  // cycle, and a RESYNC write with access cycle a leaves it set in a + 1 and
  // clears it from a + 2.
  localparam int LINK_RESYNC_BIT = 0;

  logic resync_write;

  assign resync_write = access && pwrite && (paddr == REG_LINK_CTRL) && write_bits[LINK_RESYNC_BIT];

  a_link_status_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      (access && !pwrite && (paddr == REG_LINK_STATUS)) |=>
      (prdata[LINK_STATUS_LOCKED] == $past(
      lnk_cfg_locked
  )));

  a_link_status_exchange_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      (access && !pwrite && (paddr == REG_LINK_STATUS)) |=>
      (prdata[LINK_STATUS_EXCHANGE] == $past(
      lnk_cfg_exchange
  )));

  // HX_CTRL: TX_EN in bits 7:0, RX_EN in 15:8 and HOP in 20:16. A write updates
  // its strobed bytes from the cycle after its access cycle, nothing else changes
  // the register, and a read returns the value of its access cycle.
  localparam int HX_CTRL_W = 2 * HX_DIRS + HX_HOP_W;

  logic hx_ctrl_write;
  logic hx_ctrl_read;
  logic [HX_CTRL_W-1:0] hx_ctrl;
  logic [HX_CTRL_W-1:0] hx_ctrl_written;

  assign hx_ctrl_write = access && pwrite && (paddr == REG_HX_CTRL);
  assign hx_ctrl_read = access && !pwrite && (paddr == REG_HX_CTRL);
  assign hx_ctrl = {cfg_lnk_hx_hop, cfg_lnk_hx_rx_en, cfg_lnk_hx_tx_en};

  always_comb begin
    hx_ctrl_written = hx_ctrl;
    for (int bit_index = 0; bit_index < HX_CTRL_W; bit_index++) begin
      if (pstrb[bit_index/8]) begin
        hx_ctrl_written[bit_index] = pwdata[bit_index];
      end
    end
  end

  a_hx_ctrl_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      hx_ctrl_write |=> (pready && !pslverr && (hx_ctrl == $past(
      hx_ctrl_written
  ))));

  a_hx_ctrl_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !hx_ctrl_write |=> $stable(hx_ctrl));

  a_hx_ctrl_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      hx_ctrl_read |=> (pready && !pslverr && (prdata == APB_DATA_W'($past(
      hx_ctrl
  )))));

  a_resync_keeps_lock_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      (resync_write && lnk_cfg_locked) |=> lnk_cfg_locked);

  a_resync_unlocks :
  assert property (@(posedge clk) disable iff (!rst_n) resync_write |=> ##1 !lnk_cfg_locked);

  // A PARAM write to the shadow outside its drain is refused exactly while BUSY or
  // ROLLBACK_PENDING is set in its access cycle. PHI_OFFSET has a range check of
  // its own and is left out.
  localparam int PARAM_BYTES = PARAM_WORDS * APB_STRB_W;
  localparam int PHI_OFFSET_BYTE = PAR_PHI_OFFSET * APB_STRB_W;

  logic param_in_a;
  logic param_in_b;
  logic phi_offset_address;
  logic shadow_param_write;

  assign param_in_a = (paddr >= REG_PARAM_A) && (int'(paddr) < int'(REG_PARAM_A) + PARAM_BYTES);
  assign param_in_b = (paddr >= REG_PARAM_B) && (int'(paddr) < int'(REG_PARAM_B) + PARAM_BYTES);
  assign phi_offset_address = (int'(paddr) == int'(REG_PARAM_A) + PHI_OFFSET_BYTE) ||
      (int'(paddr) == int'(REG_PARAM_B) + PHI_OFFSET_BYTE);
  assign shadow_param_write = access && pwrite && (paddr[APB_BYTE_W-1:0] == '0) &&
      ((param_in_a && active_bank) || (param_in_b && !active_bank)) && !phi_offset_address &&
      !shadow_in_use;

  a_shadow_param_write_lock :
  assert property (@(posedge clk) disable iff (!rst_n)
      shadow_param_write |=> (pready && (pslverr == $past(
      commit_pending || rollback_pending
  ))));

endmodule

bind dct_cfg dct_cfg_chk #(
    .CORE(CORE)
) u_dct_cfg_chk (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pready(pready),
    .paddr(paddr),
    .prdata(prdata),
    .pslverr(pslverr),
    .access(access),
    .write_bits(write_bits),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .lnk_all_timing(lnk_all_timing),
    .cfg_mem_req(cfg_mem_req),
    .mem_cfg_rsp(mem_cfg_rsp),
    .active_bank(active_bank),
    .shadow_in_use(shadow_in_use),
    .cfg_cal_bank(cfg_cal_bank),
    .mem_all_clear_done(mem_all_clear_done),
    .lnk_cfg_locked(lnk_cfg_locked),
    .lnk_cfg_exchange(lnk_cfg_exchange),
    .cfg_lnk_hx_tx_en(cfg_lnk_hx_tx_en),
    .cfg_lnk_hx_rx_en(cfg_lnk_hx_rx_en),
    .cfg_lnk_hx_hop(cfg_lnk_hx_hop),
    .pwrite(pwrite),
    .table_request(table_request),
    .param_written(param_written),
    .shadow_locked(shadow_locked),
    .cmd_rollback(cmd_rollback),
    .commit_pending(commit_pending),
    .rollback_pending(rollback_pending)
);
