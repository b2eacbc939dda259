// Jet sums and pile-up for the two core rows of a pair. The 9x9 sum adds nine eta strips,
// the north and south pile-up strips are eta strips five rows away, and the east and west
// strips are 9-row column sums five towers away. A strip off the grid takes the opposite
// one. Each 4x4 block column holds at most one seed in a pair, so we select it first and
// run the pile-up arithmetic once per block column.
module dct_jet_pileup
  import dct_pkg::*;
#(
    parameter  int CORE        = 16,
    localparam int GRID        = grid_edge(CORE),
    localparam int PAIRS       = CORE / 2,
    localparam int PAIR_W      = $clog2(PAIRS),
    localparam int BLOCK_COLS  = CORE / 4,
    localparam int WINDOW_ROWS = 12,
    localparam int INNER_ROWS  = 10,
    localparam int PAIR_ROWS   = 2
) (
    input  logic                                                           clk,
    input  logic                                                           rst_n,
    input  logic                                                           strip_all_valid_p0,
    input  logic                                                           strip_all_bank_p0,
    input  logic        [     PAIR_W-1:0]                                  strip_all_pair_p0,
    input  logic        [WINDOW_ROWS-1:0][      CORE-1:0][JET_STRIP_W-1:0] strip_pile_sum_p0,
    input  logic        [ INNER_ROWS-1:0][      GRID-1:0][ TOWER_ET_W-1:0] strip_all_tower_p0,
    input  logic        [  PAIR_ROWS-1:0][      CORE-1:0]                  seed_pile_seed_p2,
    input  dct_params_t [      BANKS-1:0]                                  cfg_all_params,
    output logic                                                           pile_calib_valid_p6,
    output logic        [     PAIR_W-1:0]                                  pile_calib_pair_p6,
    output logic        [ BLOCK_COLS-1:0]                                  pile_calib_seed_p6,
    output logic        [ BLOCK_COLS-1:0][ JET_RAW_W-1:0]                  pile_calib_et_p6,
    output logic        [ BLOCK_COLS-1:0][JET_CODE_W-1:0]                  pile_calib_code_p6,
    output logic        [ BLOCK_COLS-1:0][CORE_ETA_W-1:0]                  pile_calib_eta_p6,
    output logic        [ BLOCK_COLS-1:0][CORE_PHI_W-1:0]                  pile_calib_phi_p6
);

  localparam int QUAD_SUM_W = JET_STRIP_W + 2;
  localparam int COLUMN_QUAD_W = TOWER_ET_W + 2;
  localparam int PAIR_SUM_W = JET_STRIP_W + 1;
  localparam int PU_W = JET_STRIP_W + 1;
  localparam int PILEUP_W = PU_W + PU_FACTOR_W - PU_FACTOR_FRAC;
  localparam int PRODUCT_W = PU_W + PU_FACTOR_W;
  localparam int FACTOR_STAGE = 4;
  localparam int LAST_STAGE = 6;

  typedef logic [JET_STRIP_W-1:0] strip_t;
  typedef logic [JET_RAW_W-1:0] raw_t;

  // Control pipeline
  logic [LAST_STAGE:1] stage_valid;
  logic [FACTOR_STAGE:1] stage_bank;
  logic [LAST_STAGE:1][PAIR_W-1:0] stage_pair;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else if (strip_all_valid_p0 || stage_valid != '0) begin
      stage_valid <= {stage_valid[LAST_STAGE-1:1], strip_all_valid_p0};
    end
  end

  always_ff @(posedge clk) begin
    if (strip_all_valid_p0 || stage_valid != '0) begin
      stage_bank <= {stage_bank[FACTOR_STAGE-1:1], strip_all_bank_p0};
      stage_pair <= {stage_pair[LAST_STAGE-1:1], strip_all_pair_p0};
    end
  end

  // Stage 1: partial sums over window rows
  // Row r of the pair adds window rows 1+r to 9+r, split as 4 + 4 + 1 so the second stage
  // has two adders left.
  logic [PAIR_ROWS-1:0][CORE-1:0][QUAD_SUM_W-1:0] raw_low_p0;
  logic [PAIR_ROWS-1:0][CORE-1:0][QUAD_SUM_W-1:0] raw_high_p0;
  logic [PAIR_ROWS-1:0][GRID-1:0][COLUMN_QUAD_W-1:0] column_low_p0;
  logic [PAIR_ROWS-1:0][GRID-1:0][COLUMN_QUAD_W-1:0] column_high_p0;

  logic [PAIR_ROWS-1:0][CORE-1:0][QUAD_SUM_W-1:0] pile_pile_raw_low_p1;
  logic [PAIR_ROWS-1:0][CORE-1:0][QUAD_SUM_W-1:0] pile_pile_raw_high_p1;
  logic [PAIR_ROWS-1:0][CORE-1:0][JET_STRIP_W-1:0] pile_pile_raw_top_p1;
  logic [PAIR_ROWS-1:0][GRID-1:0][COLUMN_QUAD_W-1:0] pile_pile_column_low_p1;
  logic [PAIR_ROWS-1:0][GRID-1:0][COLUMN_QUAD_W-1:0] pile_pile_column_high_p1;
  logic [PAIR_ROWS-1:0][GRID-1:0][TOWER_ET_W-1:0] pile_pile_column_top_p1;
  logic [PAIR_ROWS-1:0][CORE-1:0][JET_STRIP_W-1:0] pile_pile_north_p1;
  logic [PAIR_ROWS-1:0][CORE-1:0][JET_STRIP_W-1:0] pile_pile_south_p1;

  always_comb begin
    for (int row = 0; row < PAIR_ROWS; row++) begin
      for (int eta = 0; eta < CORE; eta++) begin
        raw_low_p0[row][eta] = QUAD_SUM_W'(strip_pile_sum_p0[1+row][eta]) +
            QUAD_SUM_W'(strip_pile_sum_p0[2+row][eta]) +
            QUAD_SUM_W'(strip_pile_sum_p0[3+row][eta]) +
            QUAD_SUM_W'(strip_pile_sum_p0[4+row][eta]);
        raw_high_p0[row][eta] = QUAD_SUM_W'(strip_pile_sum_p0[5+row][eta]) +
            QUAD_SUM_W'(strip_pile_sum_p0[6+row][eta]) +
            QUAD_SUM_W'(strip_pile_sum_p0[7+row][eta]) +
            QUAD_SUM_W'(strip_pile_sum_p0[8+row][eta]);
      end
      for (int column = 0; column < GRID; column++) begin
        column_low_p0[row][column] = COLUMN_QUAD_W'(strip_all_tower_p0[row][column]) +
            COLUMN_QUAD_W'(strip_all_tower_p0[1+row][column]) +
            COLUMN_QUAD_W'(strip_all_tower_p0[2+row][column]) +
            COLUMN_QUAD_W'(strip_all_tower_p0[3+row][column]);
        column_high_p0[row][column] = COLUMN_QUAD_W'(strip_all_tower_p0[4+row][column]) +
            COLUMN_QUAD_W'(strip_all_tower_p0[5+row][column]) +
            COLUMN_QUAD_W'(strip_all_tower_p0[6+row][column]) +
            COLUMN_QUAD_W'(strip_all_tower_p0[7+row][column]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (strip_all_valid_p0) begin
      pile_pile_raw_low_p1     <= raw_low_p0;
      pile_pile_raw_high_p1    <= raw_high_p0;
      pile_pile_column_low_p1  <= column_low_p0;
      pile_pile_column_high_p1 <= column_high_p0;
      for (int row = 0; row < PAIR_ROWS; row++) begin
        pile_pile_raw_top_p1[row]    <= strip_pile_sum_p0[9+row];
        pile_pile_column_top_p1[row] <= strip_all_tower_p0[8+row];
        pile_pile_south_p1[row]      <= strip_pile_sum_p0[row];
        pile_pile_north_p1[row]      <= strip_pile_sum_p0[10+row];
      end
    end
  end

  // Stage 2: 9x9 sums, column sums and the four strips
  logic [PAIR_ROWS-1:0][CORE-1:0][JET_RAW_W-1:0] pile_all_raw_p2;
  logic [PAIR_ROWS-1:0][CORE-1:0][JET_STRIP_W-1:0] pile_all_north_p2;
  logic [PAIR_ROWS-1:0][CORE-1:0][JET_STRIP_W-1:0] pile_all_south_p2;
  logic [PAIR_ROWS-1:0][CORE-1:0][JET_STRIP_W-1:0] pile_all_east_p2;
  logic [PAIR_ROWS-1:0][CORE-1:0][JET_STRIP_W-1:0] pile_all_west_p2;
  logic [PAIR_ROWS-1:0][GRID-1:0][JET_STRIP_W-1:0] column_p1;
  raw_t [PAIR_ROWS-1:0][CORE-1:0] raw_p1;
  logic [PAIR_ROWS-1:0][GRID-1:0][JET_STRIP_W-1:0] pile_pile_column_p2;
  logic first_pair_p1;
  logic last_pair_p1;

  assign first_pair_p1 = stage_pair[1] == '0;
  assign last_pair_p1  = stage_pair[1] == PAIR_W'(PAIRS - 1);

  always_comb begin
    for (int row = 0; row < PAIR_ROWS; row++) begin
      for (int eta = 0; eta < CORE; eta++) begin
        raw_p1[row][eta] = JET_RAW_W'(pile_pile_raw_low_p1[row][eta]) +
            JET_RAW_W'(pile_pile_raw_high_p1[row][eta]) +
            JET_RAW_W'(pile_pile_raw_top_p1[row][eta]);
      end
      for (int column = 0; column < GRID; column++) begin
        column_p1[row][column] = JET_STRIP_W'(pile_pile_column_low_p1[row][column]) +
            JET_STRIP_W'(pile_pile_column_high_p1[row][column]) +
            JET_STRIP_W'(pile_pile_column_top_p1[row][column]);
      end
    end
  end

  // The lower row of the first pair has no south strip and the upper row of the last pair
  // no north strip.
  always_ff @(posedge clk) begin
    if (stage_valid[1]) begin
      pile_all_raw_p2 <= raw_p1;
      pile_pile_column_p2 <= column_p1;
      pile_all_north_p2[0] <= pile_pile_north_p1[0];
      pile_all_south_p2[0] <= first_pair_p1 ? pile_pile_north_p1[0] : pile_pile_south_p1[0];
      pile_all_north_p2[1] <= last_pair_p1 ? pile_pile_south_p1[1] : pile_pile_north_p1[1];
      pile_all_south_p2[1] <= pile_pile_south_p1[1];
    end
  end

  // Core eta e sits in grid column e+4, so its east strip is column e+9 and its west strip
  // column e-1. Only the outer core columns fall off the grid.
  for (genvar row = 0; row < PAIR_ROWS; row++) begin : g_east_west_row
    for (genvar eta = 0; eta < CORE; eta++) begin : g_east_west
      if (eta == CORE - 1) begin : g_east_mirror
        assign pile_all_east_p2[row][eta] = pile_pile_column_p2[row][eta-1];
      end else begin : g_east_inside
        assign pile_all_east_p2[row][eta] = pile_pile_column_p2[row][eta+9];
      end
      if (eta == 0) begin : g_west_mirror
        assign pile_all_west_p2[row][eta] = pile_pile_column_p2[row][eta+9];
      end else begin : g_west_inside
        assign pile_all_west_p2[row][eta] = pile_pile_column_p2[row][eta-1];
      end
    end
  end

  // Stage 3: seed select per block column
  typedef struct packed {
    logic seed;
    logic row;
    logic [JET_BLOCK_OFFSET_W-1:0] offset;
    raw_t raw;
    logic [PAIR_SUM_W-1:0] north_south;
    logic [PAIR_SUM_W-1:0] east_west;
    strip_t north_south_max;
    strip_t east_west_max;
  } block_sums_t;

  block_sums_t [BLOCK_COLS-1:0] block_p2;
  block_sums_t [BLOCK_COLS-1:0] pile_pile_block_p3;

  always_comb begin
    for (int block = 0; block < BLOCK_COLS; block++) begin
      raw_t   raw;
      strip_t north;
      strip_t south;
      strip_t east;
      strip_t west;
      raw = '0;
      north = '0;
      south = '0;
      east = '0;
      west = '0;
      block_p2[block] = '0;
      for (int row = 0; row < PAIR_ROWS; row++) begin
        for (int offset = 0; offset < 4; offset++) begin
          if (seed_pile_seed_p2[row][4*block+offset]) begin
            block_p2[block].seed = 1'b1;
            block_p2[block].row = row[0];
            block_p2[block].offset = JET_BLOCK_OFFSET_W'(offset);
          end
          raw |= {JET_RAW_W{seed_pile_seed_p2[row][4*block+offset]}} &
              pile_all_raw_p2[row][4*block+offset];
          north |= {JET_STRIP_W{seed_pile_seed_p2[row][4*block+offset]}} &
              pile_all_north_p2[row][4*block+offset];
          south |= {JET_STRIP_W{seed_pile_seed_p2[row][4*block+offset]}} &
              pile_all_south_p2[row][4*block+offset];
          east |= {JET_STRIP_W{seed_pile_seed_p2[row][4*block+offset]}} &
              pile_all_east_p2[row][4*block+offset];
          west |= {JET_STRIP_W{seed_pile_seed_p2[row][4*block+offset]}} &
              pile_all_west_p2[row][4*block+offset];
        end
      end
      block_p2[block].raw = raw;
      block_p2[block].north_south = PAIR_SUM_W'(north) + PAIR_SUM_W'(south);
      block_p2[block].east_west = PAIR_SUM_W'(east) + PAIR_SUM_W'(west);
      block_p2[block].north_south_max = north > south ? north : south;
      block_p2[block].east_west_max = east > west ? east : west;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[2]) begin
      pile_pile_block_p3 <= block_p2;
    end
  end

  // Stage 4: three lowest strips
  typedef struct packed {
    logic seed;
    logic row;
    logic [JET_BLOCK_OFFSET_W-1:0] offset;
    raw_t raw;
    logic [PU_W-1:0] pileup_sum;
  } block_pu_t;

  block_pu_t [BLOCK_COLS-1:0] block_p3;
  block_pu_t [BLOCK_COLS-1:0] pile_pile_block_p4;

  always_comb begin
    for (int block = 0; block < BLOCK_COLS; block++) begin
      logic [PAIR_SUM_W:0] total;
      strip_t largest;
      total = (PAIR_SUM_W + 1)'(pile_pile_block_p3[block].north_south) +
          (PAIR_SUM_W + 1)'(pile_pile_block_p3[block].east_west);
      largest = pile_pile_block_p3[block].north_south_max > pile_pile_block_p3[block].east_west_max ?
          pile_pile_block_p3[block].north_south_max : pile_pile_block_p3[block].east_west_max;
      block_p3[block].seed = pile_pile_block_p3[block].seed;
      block_p3[block].row = pile_pile_block_p3[block].row;
      block_p3[block].offset = pile_pile_block_p3[block].offset;
      block_p3[block].raw = pile_pile_block_p3[block].raw;
      block_p3[block].pileup_sum = PU_W'(total - (PAIR_SUM_W + 1)'(largest));
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[3]) begin
      pile_pile_block_p4 <= block_p3;
    end
  end

  // Stage 5: scale by the banked factor
  typedef struct packed {
    logic seed;
    logic row;
    logic [JET_BLOCK_OFFSET_W-1:0] offset;
    raw_t raw;
    logic [PILEUP_W-1:0] pileup;
  } block_scaled_t;

  block_scaled_t [BLOCK_COLS-1:0] block_p4;
  block_scaled_t [BLOCK_COLS-1:0] pile_pile_block_p5;
  logic [PU_FACTOR_W-1:0] factor_p4;

  assign factor_p4 = cfg_all_params[stage_bank[FACTOR_STAGE]].pu_factor;

  always_comb begin
    for (int block = 0; block < BLOCK_COLS; block++) begin
      logic [PRODUCT_W-1:0] product;
      product = PRODUCT_W'(pile_pile_block_p4[block].pileup_sum) * PRODUCT_W'(factor_p4) +
          PRODUCT_W'(1 << (PU_FACTOR_FRAC - 1));
      block_p4[block].seed = pile_pile_block_p4[block].seed;
      block_p4[block].row = pile_pile_block_p4[block].row;
      block_p4[block].offset = pile_pile_block_p4[block].offset;
      block_p4[block].raw = pile_pile_block_p4[block].raw;
      block_p4[block].pileup = PILEUP_W'(product >> PU_FACTOR_FRAC);
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[4]) begin
      pile_pile_block_p5 <= block_p4;
    end
  end

  // Stage 6: subtract, clamp at zero, ET code
  always_ff @(posedge clk) begin
    if (stage_valid[5]) begin
      for (int block = 0; block < BLOCK_COLS; block++) begin
        logic [PILEUP_W-1:0] raw_wide;
        raw_t et;
        raw_wide = PILEUP_W'(pile_pile_block_p5[block].raw);
        et = raw_wide > pile_pile_block_p5[block].pileup ?
            JET_RAW_W'(raw_wide - pile_pile_block_p5[block].pileup) : '0;
        pile_calib_seed_p6[block] <= pile_pile_block_p5[block].seed;
        pile_calib_et_p6[block] <= et;
        pile_calib_code_p6[block] <= (et >> JET_CODE_SHIFT) > JET_RAW_W'(2 ** JET_CODE_W - 1) ?
            '1 : et[JET_CODE_SHIFT+:JET_CODE_W];
        pile_calib_eta_p6[block] <= CORE_ETA_W'(JET_BLOCK * block) +
            CORE_ETA_W'(pile_pile_block_p5[block].offset);
        pile_calib_phi_p6[block] <=
            CORE_PHI_W'(2 * int'(stage_pair[5]) + int'(pile_pile_block_p5[block].row));
      end
    end
  end

  assign pile_calib_valid_p6 = stage_valid[LAST_STAGE];
  assign pile_calib_pair_p6  = stage_pair[LAST_STAGE];

endmodule
