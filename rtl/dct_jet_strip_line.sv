// Line buffer of one strip field with its window read port. Every grid row has its own entry,
// and a row group writes the entries of its GRID/8 grid rows at once. The read port presents
// WINDOW_ROWS consecutive grid rows for the current pair, starting from grid row
// 2j + FIRST_ROW for pair j, and a row outside the grid reads as zero.
module dct_jet_strip_line
  import dct_pkg::*;
#(
    parameter  int CORE           = 16,
    parameter  int ENTRY_W        = TOWER_ET_W,
    parameter  int WINDOW_ROWS    = 10,
    parameter  int FIRST_ROW      = 0,
    localparam int GRID           = grid_edge(CORE),
    localparam int ROWS_PER_GROUP = GRID / ROW_GROUPS,
    localparam int PAIRS          = CORE / 2,
    localparam int PAIR_W         = $clog2(PAIRS)
) (
    input  logic                                   clk,
    input  logic [    ROW_GROUPS-1:0]              row_line_write_r1,
    input  logic [ROWS_PER_GROUP-1:0][ENTRY_W-1:0] row_line_entry_r1,
    input  logic [        PAIR_W-1:0]              strip_line_pair_p0,
    output logic [   WINDOW_ROWS-1:0][ENTRY_W-1:0] line_strip_window_p0
);

  // Line rows
  logic [GRID-1:0][ENTRY_W-1:0] line_entry;

  for (genvar grid_row = 0; grid_row < GRID; grid_row++) begin : g_line
    localparam int GROUP = grid_row / ROWS_PER_GROUP;
    localparam int MEMBER = grid_row % ROWS_PER_GROUP;

    always_ff @(posedge clk) begin
      if (row_line_write_r1[GROUP]) begin
        line_entry[grid_row] <= row_line_entry_r1[MEMBER];
      end
    end
  end

  // Window mux
  logic [WINDOW_ROWS-1:0][PAIRS-1:0][ENTRY_W-1:0] window_entry;

  for (genvar window_row = 0; window_row < WINDOW_ROWS; window_row++) begin : g_window
    for (genvar pair = 0; pair < PAIRS; pair++) begin : g_pair
      localparam int GRID_ROW = 2 * pair + window_row + FIRST_ROW;
      if (GRID_ROW >= 0 && GRID_ROW < GRID) begin : g_inside
        assign window_entry[window_row][pair] = line_entry[GRID_ROW];
      end else begin : g_outside
        assign window_entry[window_row][pair] = '0;
      end
    end
  end

  always_comb begin
    for (int window_row = 0; window_row < WINDOW_ROWS; window_row++) begin
      line_strip_window_p0[window_row] = window_entry[window_row][strip_line_pair_p0];
    end
  end

endmodule
