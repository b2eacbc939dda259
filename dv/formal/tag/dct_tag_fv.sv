// Formal check of one stage that selects by the bank tag: the stage runs exactly in the
// cycles that the schedule gives after row group 0 of a crossing, and its value is the
// one of that crossing's bank
module dct_tag_fv
  import dct_pkg::*;
#(
    parameter int OFFSET    = 0,
    parameter int USES      = 1,
    parameter int VALUE_W   = 1,
    parameter int VALUE_LAG = 0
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

  always_comb begin
    if (rst_n) begin
      assert (stage_valid == in_window);
    end
    if (rst_n && stage_valid) begin
      assert (stage_value == expected_value[window_bank]);
    end
  end

endmodule
