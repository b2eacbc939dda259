// Row stages and pair walk of the jet strip unit. Each row group is reduced in two register
// stages to tower totals, 9-tower eta strip sums and 9-tower running maxima, which leave with
// a write strobe for the line buffers. Once the last row group that the slowest pair needs has
// been written, the pair counter walks the core two rows a cycle.
module dct_jet_strip_row
  import dct_pkg::*;
#(
    parameter  int CORE           = 16,
    localparam int GRID           = grid_edge(CORE),
    localparam int TPC            = towers_per_cycle(CORE),
    localparam int ROWS_PER_GROUP = GRID / ROW_GROUPS,
    localparam int PAIRS          = CORE / 2,
    localparam int PAIR_W         = $clog2(PAIRS)
) (
    input  logic                                                       clk,
    input  logic                                                       rst_n,
    input  dct_tower_t [           TPC-1:0]                            cal_all_row,
    input  logic                                                       cal_all_row_valid,
    input  logic       [   ROW_GROUP_W-1:0]                            cal_all_row_index,
    input  logic                                                       cal_strip_bank,
    output logic       [    ROW_GROUPS-1:0]                            row_line_write_r1,
    output logic       [ROWS_PER_GROUP-1:0][GRID-1:0][ TOWER_ET_W-1:0] row_line_total_r1,
    output logic       [ROWS_PER_GROUP-1:0][CORE-1:0][JET_STRIP_W-1:0] row_line_sum_r1,
    output logic       [ROWS_PER_GROUP-1:0][CORE-1:0][ TOWER_ET_W-1:0] row_line_max_r1,
    output logic                                                       strip_all_valid_p0,
    output logic                                                       strip_all_bank_p0,
    output logic       [        PAIR_W-1:0]                            strip_all_pair_p0
);

  localparam int QUAD_TOWERS = 4;
  localparam int QUADS = GRID - QUAD_TOWERS + 1;
  localparam int TOWER_PAIR_W = TOWER_ET_W + 1;
  localparam int QUAD_W = TOWER_ET_W + 2;
  localparam int QUAD_PAIR_W = QUAD_W + 1;

  typedef logic [TOWER_ET_W-1:0] tower_et_t;
  typedef logic [QUAD_W-1:0] quad_sum_t;

  // A pair needs the grid rows up to nine above its upper core row, so we start the walk
  // once the last row group that the slowest pair waits for has reached the line buffers.
  function automatic int launch_group();
    int latest;
    int needed_row;
    latest = 0;
    for (int pair = 0; pair < PAIRS; pair++) begin
      needed_row = 2 * pair + 10;
      if (needed_row > GRID - 1) needed_row = GRID - 1;
      if (needed_row / ROWS_PER_GROUP - pair > latest) latest = needed_row / ROWS_PER_GROUP - pair;
    end
    return latest;
  endfunction

  localparam int LAUNCH_GROUP = launch_group();

  // Row stage 1: totals, quad sums and quad maxima
  tower_et_t [ROWS_PER_GROUP-1:0][ GRID-1:0] row_total_r0;
  quad_sum_t [ROWS_PER_GROUP-1:0][QUADS-1:0] row_quad_sum_r0;
  tower_et_t [ROWS_PER_GROUP-1:0][QUADS-1:0] row_quad_max_r0;

  logic                                      row_row_valid_r1;
  logic      [   ROW_GROUP_W-1:0]            row_row_index_r1;
  tower_et_t [ROWS_PER_GROUP-1:0][ GRID-1:0] row_row_total_r1;
  quad_sum_t [ROWS_PER_GROUP-1:0][QUADS-1:0] row_row_quad_sum_r1;
  tower_et_t [ROWS_PER_GROUP-1:0][QUADS-1:0] row_row_quad_max_r1;

  always_comb begin
    for (int row = 0; row < ROWS_PER_GROUP; row++) begin
      for (int eta = 0; eta < GRID; eta++) begin
        row_total_r0[row][eta] = cal_all_row[row*GRID+eta].total;
      end
      for (int eta = 0; eta < QUADS; eta++) begin
        row_quad_sum_r0[row][eta] = quad_sum(row_total_r0[row][eta+:QUAD_TOWERS]);
        row_quad_max_r0[row][eta] = max_of_four(
          row_total_r0[row][eta],
          row_total_r0[row][eta+1],
          row_total_r0[row][eta+2],
          row_total_r0[row][eta+3]
        );
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_row_valid_r1 <= 1'b0;
      row_row_index_r1 <= '0;
    end else if (cal_all_row_valid || row_row_valid_r1) begin
      row_row_valid_r1 <= cal_all_row_valid;
      row_row_index_r1 <= cal_all_row_index;
    end
  end

  always_ff @(posedge clk) begin
    if (cal_all_row_valid) begin
      row_row_total_r1    <= row_total_r0;
      row_row_quad_sum_r1 <= row_quad_sum_r0;
      row_row_quad_max_r1 <= row_quad_max_r0;
    end
  end

  // Row stage 2: eta strips and running maxima
  assign row_line_total_r1 = row_row_total_r1;

  always_comb begin
    for (int row = 0; row < ROWS_PER_GROUP; row++) begin
      for (int eta = 0; eta < CORE; eta++) begin
        row_line_sum_r1[row][eta] = strip_sum(
          row_row_quad_sum_r1[row][eta],
          row_row_quad_sum_r1[row][eta+QUAD_TOWERS],
          row_row_total_r1[row][eta+2*QUAD_TOWERS]
        );
        row_line_max_r1[row][eta] = max_of_three(
          row_row_quad_max_r1[row][eta],
          row_row_quad_max_r1[row][eta+QUAD_TOWERS],
          row_row_total_r1[row][eta+2*QUAD_TOWERS]
        );
      end
    end
    for (int group = 0; group < ROW_GROUPS; group++) begin
      row_line_write_r1[group] = row_row_valid_r1 && row_row_index_r1 == ROW_GROUP_W'(group);
    end
  end

  // Pair walk
  logic row_started;
  logic row_launch;
  logic row_bank;

  assign row_launch = row_row_valid_r1 && row_row_index_r1 == ROW_GROUP_W'(LAUNCH_GROUP)
      && row_started;

  // A crossing counts only from its row group 0, so a stream cut by reset is never walked.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_started <= 1'b0;
    end else if (row_row_valid_r1) begin
      if (row_row_index_r1 == '0) row_started <= 1'b1;
      else if (row_row_index_r1 == LAST_ROW_GROUP) row_started <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (cal_all_row_valid && cal_all_row_index == '0) begin
      row_bank <= cal_strip_bank;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strip_all_valid_p0 <= 1'b0;
      strip_all_pair_p0  <= '0;
      strip_all_bank_p0  <= 1'b0;
    end else if (row_launch) begin
      strip_all_valid_p0 <= 1'b1;
      strip_all_pair_p0  <= '0;
      strip_all_bank_p0  <= row_bank;
    end else if (strip_all_valid_p0) begin
      strip_all_valid_p0 <= strip_all_pair_p0 != PAIR_W'(PAIRS - 1);
      strip_all_pair_p0  <= strip_all_pair_p0 + 1'b1;
    end
  end

  // Strip sums
  // Every partial sum is kept at its natural width. With wider partials, yosys
  // wreduce trims them in an order set by cell names, and alumacc then splits
  // a tree into separate adders wherever a trimmed partial still reaches the
  // next add zero-extended.
  function automatic quad_sum_t quad_sum(input tower_et_t [QUAD_TOWERS-1:0] totals);
    logic [TOWER_PAIR_W-1:0] low_pair;
    logic [TOWER_PAIR_W-1:0] high_pair;
    low_pair  = TOWER_PAIR_W'(totals[0]) + TOWER_PAIR_W'(totals[1]);
    high_pair = TOWER_PAIR_W'(totals[2]) + TOWER_PAIR_W'(totals[3]);
    return QUAD_W'(low_pair) + QUAD_W'(high_pair);
  endfunction

  function automatic logic [JET_STRIP_W-1:0] strip_sum(
      input quad_sum_t low_quad, input quad_sum_t high_quad, input tower_et_t last);
    logic [QUAD_PAIR_W-1:0] quad_pair;
    quad_pair = QUAD_PAIR_W'(low_quad) + QUAD_PAIR_W'(high_quad);
    return JET_STRIP_W'(quad_pair) + JET_STRIP_W'(last);
  endfunction

  function automatic tower_et_t max_of_three(input tower_et_t a, input tower_et_t b,
                                             input tower_et_t c);
    tower_et_t high;
    high = a > b ? a : b;
    return high > c ? high : c;
  endfunction

  function automatic tower_et_t max_of_four(input tower_et_t a, input tower_et_t b,
                                            input tower_et_t c, input tower_et_t d);
    tower_et_t low_pair;
    tower_et_t high_pair;
    low_pair  = a > b ? a : b;
    high_pair = c > d ? c : d;
    return low_pair > high_pair ? low_pair : high_pair;
  endfunction

endmodule
