// 9x9 local maximum test for the two core rows of a pair. The window maximum is separable:
// each grid row already carries the maximum of its 9-tower eta strip, so the four rows
// above and the four rows below reduce to one value each, and the seed row itself is split
// into the four towers on each side. Rows above and towers to the right must be strictly
// lower, the others lower or equal, which keeps seeds at least five towers apart.
module dct_jet_seed
  import dct_pkg::*;
#(
    parameter  int CORE       = 16,
    localparam int GRID       = grid_edge(CORE),
    localparam int INNER_ROWS = 10,
    localparam int PAIR_ROWS  = 2
) (
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    input  logic                                                   strip_all_valid_p0,
    input  logic                                                   strip_all_bank_p0,
    input  logic        [INNER_ROWS-1:0][GRID-1:0][TOWER_ET_W-1:0] strip_all_tower_p0,
    input  logic        [INNER_ROWS-1:0][CORE-1:0][TOWER_ET_W-1:0] strip_seed_max_p0,
    input  dct_params_t [     BANKS-1:0]                           cfg_all_params,
    output logic        [ PAIR_ROWS-1:0][CORE-1:0]                 seed_pile_seed_p2
);

  typedef logic [TOWER_ET_W-1:0] tower_et_t;

  typedef struct packed {
    tower_et_t center;
    tower_et_t left;
    tower_et_t right;
    tower_et_t below;
    tower_et_t above;
    logic      above_threshold;
  } seed_terms_t;

  // Stage 1: row and window maxima
  seed_terms_t [PAIR_ROWS-1:0][CORE-1:0] terms_p0;
  seed_terms_t [PAIR_ROWS-1:0][CORE-1:0] seed_seed_terms_p1;
  logic seed_seed_valid_p1;
  tower_et_t threshold_p0;

  assign threshold_p0 = cfg_all_params[strip_all_bank_p0].jet_seed_thr;

  // Row r of the pair sits in inner window row 4+r. Rows 5+r to 8+r are above it.
  always_comb begin
    for (int row = 0; row < PAIR_ROWS; row++) begin
      for (int eta = 0; eta < CORE; eta++) begin
        terms_p0[row][eta].center = strip_all_tower_p0[4+row][eta+4];
        terms_p0[row][eta].left = max_of_four(
          strip_all_tower_p0[4+row][eta],
          strip_all_tower_p0[4+row][eta+1],
          strip_all_tower_p0[4+row][eta+2],
          strip_all_tower_p0[4+row][eta+3]
        );
        terms_p0[row][eta].right = max_of_four(
          strip_all_tower_p0[4+row][eta+5],
          strip_all_tower_p0[4+row][eta+6],
          strip_all_tower_p0[4+row][eta+7],
          strip_all_tower_p0[4+row][eta+8]
        );
        terms_p0[row][eta].below = max_of_four(
          strip_seed_max_p0[row][eta],
          strip_seed_max_p0[row+1][eta],
          strip_seed_max_p0[row+2][eta],
          strip_seed_max_p0[row+3][eta]
        );
        terms_p0[row][eta].above = max_of_four(
          strip_seed_max_p0[row+5][eta],
          strip_seed_max_p0[row+6][eta],
          strip_seed_max_p0[row+7][eta],
          strip_seed_max_p0[row+8][eta]
        );
        terms_p0[row][eta].above_threshold = terms_p0[row][eta].center != '0 &&
            terms_p0[row][eta].center >= threshold_p0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_seed_valid_p1 <= 1'b0;
    end else if (strip_all_valid_p0 || seed_seed_valid_p1) begin
      seed_seed_valid_p1 <= strip_all_valid_p0;
    end
  end

  always_ff @(posedge clk) begin
    if (strip_all_valid_p0) begin
      seed_seed_terms_p1 <= terms_p0;
    end
  end

  // Stage 2: tie rule
  logic [PAIR_ROWS-1:0][CORE-1:0] seed_p1;

  always_comb begin
    for (int row = 0; row < PAIR_ROWS; row++) begin
      for (int eta = 0; eta < CORE; eta++) begin
        seed_p1[row][eta] = seed_seed_terms_p1[row][eta].above_threshold &&
            seed_seed_terms_p1[row][eta].center > seed_seed_terms_p1[row][eta].above &&
            seed_seed_terms_p1[row][eta].center > seed_seed_terms_p1[row][eta].right &&
            seed_seed_terms_p1[row][eta].center >= seed_seed_terms_p1[row][eta].below &&
            seed_seed_terms_p1[row][eta].center >= seed_seed_terms_p1[row][eta].left;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (seed_seed_valid_p1) begin
      seed_pile_seed_p2 <= seed_p1;
    end
  end

  function automatic tower_et_t max_of_four(input tower_et_t a, input tower_et_t b,
                                            input tower_et_t c, input tower_et_t d);
    tower_et_t low_pair;
    tower_et_t high_pair;
    low_pair  = a > b ? a : b;
    high_pair = c > d ? c : d;
    return low_pair > high_pair ? low_pair : high_pair;
  endfunction

endmodule
