// Step sequence of a window finder. Eight steps, one a cycle, start in the
// cycle after row group first_step_group(CORE) of a crossing, and the
// crossing's bank tag is taken at that start. The sideband is held from row
// group 7, where it is final, until the next crossing's group 7.

module dct_step_sequence
  import dct_pkg::*;
  import dct_window_pkg::*;
#(
    parameter int CORE = 16
) (
    input logic clk,
    input logic rst_n,

    input logic cal_all_row_valid,
    input logic [ROW_GROUP_W-1:0] cal_all_row_index,
    input dct_xing_t cal_all_xing,

    output logic step_all_active_s0,
    output logic [STEP_W-1:0] step_all_index_s0,
    output logic step_all_tag_s0,
    output dct_xing_t step_all_xing
);

  localparam int FIRST_STEP_GROUP = first_step_group(CORE);

  logic step_start;
  logic active_q;
  logic [STEP_W-1:0] index_q;
  logic tag_q;
  dct_xing_t xing_hold_q;

  assign step_start = cal_all_row_valid && (cal_all_row_index == ROW_GROUP_W'(FIRST_STEP_GROUP));

  // Step counter
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      index_q  <= '0;
    end else if (step_start) begin
      active_q <= 1'b1;
      index_q  <= '0;
    end else if (active_q) begin
      index_q <= index_q + STEP_W'(1);
      if (index_q == LAST_STEP) begin
        active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= 1'b0;
    end else if (step_start) begin
      tag_q <= cal_all_xing.bank;
    end
  end

  // Sideband of the last row group
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xing_hold_q <= '0;
    end else if (cal_all_row_valid && (cal_all_row_index == LAST_ROW_GROUP)) begin
      xing_hold_q <= cal_all_xing;
    end
  end

  assign step_all_active_s0 = active_q;
  assign step_all_index_s0  = index_q;
  assign step_all_tag_s0    = tag_q;
  assign step_all_xing      = xing_hold_q;

endmodule
