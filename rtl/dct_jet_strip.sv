// Row side of the jet finder. The row stages reduce each row group to tower totals, eta strip
// sums and running maxima, which go into three line buffers indexed by grid row, one per
// field. The pair walk then reads the grid rows around each core row pair from the window
// port of every buffer. The module itself only wires its four children.
module dct_jet_strip
  import dct_pkg::*;
#(
    parameter  int CORE        = 16,
    localparam int GRID        = grid_edge(CORE),
    localparam int TPC         = towers_per_cycle(CORE),
    localparam int PAIRS       = CORE / 2,
    localparam int PAIR_W      = $clog2(PAIRS),
    localparam int WINDOW_ROWS = 12,
    localparam int INNER_ROWS  = 10
) (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  dct_tower_t [        TPC-1:0]                            cal_all_row,
    input  logic                                                    cal_all_row_valid,
    input  logic       [ROW_GROUP_W-1:0]                            cal_all_row_index,
    input  logic                                                    cal_strip_bank,
    output logic                                                    strip_all_valid_p0,
    output logic                                                    strip_all_bank_p0,
    output logic       [     PAIR_W-1:0]                            strip_all_pair_p0,
    output logic       [WINDOW_ROWS-1:0][CORE-1:0][JET_STRIP_W-1:0] strip_pile_sum_p0,
    output logic       [ INNER_ROWS-1:0][GRID-1:0][ TOWER_ET_W-1:0] strip_all_tower_p0,
    output logic       [ INNER_ROWS-1:0][CORE-1:0][ TOWER_ET_W-1:0] strip_seed_max_p0
);

  localparam int ROWS_PER_GROUP = GRID / ROW_GROUPS;

  // Row stages and pair walk
  logic [ROW_GROUPS-1:0] row_line_write_r1;
  logic [ROWS_PER_GROUP-1:0][GRID-1:0][TOWER_ET_W-1:0] row_line_total_r1;
  logic [ROWS_PER_GROUP-1:0][CORE-1:0][JET_STRIP_W-1:0] row_line_sum_r1;
  logic [ROWS_PER_GROUP-1:0][CORE-1:0][TOWER_ET_W-1:0] row_line_max_r1;

  dct_jet_strip_row #(
      .CORE(CORE)
  ) u_row (
      .clk               (clk),
      .rst_n             (rst_n),
      .cal_all_row       (cal_all_row),
      .cal_all_row_valid (cal_all_row_valid),
      .cal_all_row_index (cal_all_row_index),
      .cal_strip_bank    (cal_strip_bank),
      .row_line_write_r1 (row_line_write_r1),
      .row_line_total_r1 (row_line_total_r1),
      .row_line_sum_r1   (row_line_sum_r1),
      .row_line_max_r1   (row_line_max_r1),
      .strip_all_valid_p0(strip_all_valid_p0),
      .strip_all_bank_p0 (strip_all_bank_p0),
      .strip_all_pair_p0 (strip_all_pair_p0)
  );

  // Line buffers and window mux
  // Window row w of pair j is grid row 2j+w-1. Rows outside the grid read as zero, and
  // the pile-up stage replaces them by the mirror rule. The tower and maximum windows are
  // window rows 1 to 10.
  dct_jet_strip_line #(
      .CORE       (CORE),
      .ENTRY_W    (CORE * JET_STRIP_W),
      .WINDOW_ROWS(WINDOW_ROWS),
      .FIRST_ROW  (-1)
  ) u_sum_line (
      .clk                 (clk),
      .row_line_write_r1   (row_line_write_r1),
      .row_line_entry_r1   (row_line_sum_r1),
      .strip_line_pair_p0  (strip_all_pair_p0),
      .line_strip_window_p0(strip_pile_sum_p0)
  );

  dct_jet_strip_line #(
      .CORE       (CORE),
      .ENTRY_W    (GRID * TOWER_ET_W),
      .WINDOW_ROWS(INNER_ROWS),
      .FIRST_ROW  (0)
  ) u_tower_line (
      .clk                 (clk),
      .row_line_write_r1   (row_line_write_r1),
      .row_line_entry_r1   (row_line_total_r1),
      .strip_line_pair_p0  (strip_all_pair_p0),
      .line_strip_window_p0(strip_all_tower_p0)
  );

  dct_jet_strip_line #(
      .CORE       (CORE),
      .ENTRY_W    (CORE * TOWER_ET_W),
      .WINDOW_ROWS(INNER_ROWS),
      .FIRST_ROW  (0)
  ) u_max_line (
      .clk                 (clk),
      .row_line_write_r1   (row_line_write_r1),
      .row_line_entry_r1   (row_line_max_r1),
      .strip_line_pair_p0  (strip_all_pair_p0),
      .line_strip_window_p0(strip_seed_max_p0)
  );

endmodule
