// Bank tag of one stage that selects by it: the stage runs only in the cycles that the
// schedule gives after row group 0 of a crossing (in all of them unless it serves only
// some crossings), and its value is the one of that crossing's bank
module dct_tag_chk
  import dct_pkg::*;
#(
    parameter int OFFSET     = 0,
    parameter int USES       = 1,
    parameter int VALUE_W    = 1,
    parameter int VALUE_LAG  = 0,
    parameter bit EVERY_XING = 1'b1
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                cal_all_row_valid,
    input logic [ROW_GROUP_W-1:0]              cal_all_row_index,
    input logic                                cal_all_bank,
    input logic                                stage_valid,
    input logic [    VALUE_W-1:0]              stage_value,
    input logic [      BANKS-1:0][VALUE_W-1:0] bank_value
);

  logic                          in_window;
  logic                          window_bank;
  logic [BANKS-1:0][VALUE_W-1:0] expected_value;

  dct_tag_window #(
      .OFFSET(OFFSET),
      .USES(USES),
      .VALUE_W(VALUE_W),
      .VALUE_LAG(VALUE_LAG)
  ) u_window (
      .clk(clk),
      .rst_n(rst_n),
      .cal_all_row_valid(cal_all_row_valid),
      .cal_all_row_index(cal_all_row_index),
      .cal_all_bank(cal_all_bank),
      .bank_value(bank_value),
      .in_window(in_window),
      .window_bank(window_bank),
      .expected_value(expected_value)
  );

  a_stage_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid |-> in_window);

  if (EVERY_XING) begin : g_every_xing
    a_stage_every_xing :
    assert property (@(posedge clk) disable iff (!rst_n) in_window |-> stage_valid);
  end

  a_stage_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid |-> stage_value == expected_value[window_bank]);

endmodule
