// Crossing and bank tag that a stage serves in the cycles the schedule gives it after
// row group 0, shared by the bank tag checker and the bank tag proofs
module dct_tag_window
  import dct_pkg::*;
#(
    parameter int OFFSET    = 0,
    parameter int USES      = 1,
    parameter int VALUE_W   = 1,
    parameter int VALUE_LAG = 0
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                cal_all_row_valid,
    input  logic [ROW_GROUP_W-1:0]              cal_all_row_index,
    input  logic                                cal_all_bank,
    input  logic [      BANKS-1:0][VALUE_W-1:0] bank_value,
    output logic                                in_window,
    output logic                                window_bank,
    output logic [      BANKS-1:0][VALUE_W-1:0] expected_value
);

  localparam int DEPTH = OFFSET + USES - 1;

  // Row group 0 and its tag over the last DEPTH cycles
  logic [DEPTH:0] start;
  logic [DEPTH:0] start_bank;
  logic [DEPTH:0] start_q;
  logic [DEPTH:0] start_bank_q;

  always_comb begin
    start         = start_q;
    start_bank    = start_bank_q;
    start[0]      = cal_all_row_valid && (cal_all_row_index == '0);
    start_bank[0] = cal_all_bank;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q      <= '0;
      start_bank_q <= '0;
    end else begin
      start_q      <= {start[DEPTH-1:0], 1'b0};
      start_bank_q <= {start_bank[DEPTH-1:0], 1'b0};
    end
  end

  // A stage that registers its parameters compares them with those of a cycle before
  if (VALUE_LAG == 0) begin : g_now
    assign expected_value = bank_value;
  end else begin : g_lag
    logic [BANKS-1:0][VALUE_W-1:0] bank_value_q;
    always_ff @(posedge clk) bank_value_q <= bank_value;
    assign expected_value = bank_value_q;
  end

  // Crossing in the stage. Row groups 0 are at least nine cycles apart and a stage
  // makes at most eight uses, so at most one crossing can be in the window.
  always_comb begin
    in_window   = 1'b0;
    window_bank = 1'b0;
    for (int use_index = 0; use_index < USES; use_index++) begin
      in_window   = in_window || start[OFFSET+use_index];
      window_bank = window_bank || (start[OFFSET+use_index] && start_bank[OFFSET+use_index]);
    end
  end

endmodule
