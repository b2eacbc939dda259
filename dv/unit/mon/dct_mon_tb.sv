// Two monitors with small counters on the same events: one wide enough to
// count a full crossing of lane errors, one narrower than a single increment
module dct_mon_tb
  import dct_pkg::*;
  import dct_lnk_pkg::*;
  import dct_mem_pkg::*;
#(
    parameter  int CORE   = 16,
    localparam int GRID   = CORE + 2 * HALO,
    localparam int LANES  = GRID * GRID / 16,
    localparam int CHECKS = $bits(dct_lnk_check_t)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic [                 LANES-1:0] lane_error,
    input  logic [          LANES*CHECKS-1:0] lane_check,
    input  logic [                 LANES-1:0] lane_lost,
    input  logic [  $bits(dct_mem_mon_t)-1:0] mem_counts,
    input  logic [$bits(dct_cfg_event_t)-1:0] cfg_event,
    input  logic [$bits(dct_out_event_t)-1:0] out_event,
    input  logic [$bits(dct_spy_event_t)-1:0] spy_event,
    input  logic                              req_valid,
    input  logic                              req_write,
    input  logic [    UNIT_WINDOW_ADDR_W-1:0] req_addr,
    input  logic [            APB_DATA_W-1:0] req_wdata,
    input  logic [                       3:0] req_strb,
    output logic                              wide_done,
    output logic                              wide_error,
    output logic [            APB_DATA_W-1:0] wide_rdata,
    output logic                              wide_irq,
    output logic                              narrow_done,
    output logic                              narrow_error,
    output logic [            APB_DATA_W-1:0] narrow_rdata,
    output logic                              narrow_irq
);

  dct_reg_req_t request;
  dct_reg_rsp_t wide_rsp;
  dct_reg_rsp_t narrow_rsp;

  assign request = '{
          valid: req_valid,
          write: req_write,
          addr: req_addr,
          wdata: req_wdata,
          strb: req_strb
      };

  dct_mon #(
      .CORE        (CORE),
      .COUNT_W     (8),
      .LANE_COUNT_W(3)
  ) u_wide (
      .clk               (clk),
      .rst_n             (rst_n),
      .lnk_mon_lane_error(lane_error),
      .lnk_mon_lane_check(lane_check),
      .lnk_mon_lane_lost (lane_lost),
      .mem_mon_counts    (mem_counts),
      .cfg_all_event     (cfg_event),
      .out_mon_event     (out_event),
      .spy_mon_event     (spy_event),
      .cfg_mon_req       (request),
      .mon_cfg_rsp       (wide_rsp),
      .irq               (wide_irq)
  );

  dct_mon #(
      .CORE        (CORE),
      .COUNT_W     (4),
      .LANE_COUNT_W(2)
  ) u_narrow (
      .clk               (clk),
      .rst_n             (rst_n),
      .lnk_mon_lane_error(lane_error),
      .lnk_mon_lane_check(lane_check),
      .lnk_mon_lane_lost (lane_lost),
      .mem_mon_counts    (mem_counts),
      .cfg_all_event     (cfg_event),
      .out_mon_event     (out_event),
      .spy_mon_event     (spy_event),
      .cfg_mon_req       (request),
      .mon_cfg_rsp       (narrow_rsp),
      .irq               (narrow_irq)
  );

  assign wide_done    = wide_rsp.done;
  assign wide_error   = wide_rsp.error;
  assign wide_rdata   = wide_rsp.rdata;
  assign narrow_done  = narrow_rsp.done;
  assign narrow_error = narrow_rsp.error;
  assign narrow_rdata = narrow_rsp.rdata;

endmodule
