// Local maximum test of a window finder's seed over a window reaching
// ETA_REACH towers in eta and PHI_REACH rows in phi to each side. The seed
// must be strictly greater than every tower in the rows above it and to its
// right in its own row, greater or equal to the others, nonzero, at or over
// the threshold and without a spike flag.

module dct_seed_test
  import dct_pkg::*;
#(
    parameter int ETA_REACH = 1,
    parameter int PHI_REACH = 1,
    parameter int VALUE_W = LAYER_ET_W,
    localparam int WINDOW_ROWS = 2 * PHI_REACH + 1,
    localparam int WINDOW_COLS = 2 * ETA_REACH + 1
) (
    input logic [WINDOW_ROWS-1:0][WINDOW_COLS-1:0][VALUE_W-1:0] column_seed_window,
    input logic column_seed_spike,
    input logic [VALUE_W-1:0] column_seed_threshold,
    output logic seed_column_pass
);

  logic [VALUE_W-1:0] seed_value;
  logic [WINDOW_ROWS-1:0][WINDOW_COLS-1:0] beaten;

  assign seed_value = column_seed_window[PHI_REACH][ETA_REACH];

  // Strictly above and to the right, or equal elsewhere
  always_comb begin
    for (int row = 0; row < WINDOW_ROWS; row++) begin
      for (int col = 0; col < WINDOW_COLS; col++) begin
        if (row > PHI_REACH || (row == PHI_REACH && col > ETA_REACH)) begin
          beaten[row][col] = seed_value > column_seed_window[row][col];
        end else begin
          beaten[row][col] = seed_value >= column_seed_window[row][col];
        end
      end
    end
  end

  assign seed_column_pass = (seed_value != '0) && (seed_value >= column_seed_threshold) &&
      !column_seed_spike && (&beaten);

endmodule
