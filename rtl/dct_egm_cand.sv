// Stages 2 and 3 of the e/gamma finder. Stage 2 adds the column sums of
// stage 1 into the 3x3 layer sums and the ring of the 5x5 total around every
// core tower, and stage 3 applies the H/E cut and the isolation test with the
// parameters of the crossing's bank.

module dct_egm_cand
  import dct_pkg::*;
  import dct_window_pkg::*;
  import dct_egm_pkg::*;
#(
    parameter int CORE = 16,
    localparam int ROWS_PER_STEP = rows_per_step(CORE),
    localparam int TOTAL_COLS = CORE + 4,
    localparam int LAYER_COLS = CORE + 2
) (
    input logic clk,
    input logic rst_n,

    input dct_params_t [BANKS-1:0] cfg_all_params,

    input logic [ROWS_PER_STEP-1:0][TOTAL_COLS-1:0][T5_W-1:0] column_cand_total5_s1,
    input dct_egm_column_t [ROWS_PER_STEP-1:0][LAYER_COLS-1:0] column_cand_sums_s1,
    input logic [ROWS_PER_STEP-1:0][CORE-1:0] column_cand_seed_s1,
    input logic [ROWS_PER_STEP-1:0][CORE-1:0] column_cand_fg_s1,
    input logic column_cand_valid_s1,
    input logic [STEP_W-1:0] column_cand_step_s1,
    input logic column_cand_tag_s1,

    output dct_egm_result_t [ROWS_PER_STEP-1:0][CORE-1:0] cand_egm_cands_s3,
    output logic cand_egm_valid_s3,
    output logic [STEP_W-1:0] cand_egm_step_s3
);

  localparam int T25_W = TOWER_ET_W + 5;
  localparam int TOTAL_SPAN = TOTAL_COLS - CORE + 1;
  localparam int LAYER_SPAN = LAYER_COLS - CORE + 1;
  localparam int RATIO_PRODUCT_W = EG_ET_W + RATIO_W;

  // Window sums of one seed
  typedef struct packed {
    logic seed;
    logic fg;
    logic [EG_ET_W-1:0] ecal3x3;
    logic [EG_ET_W-1:0] hcal3x3;
    logic [EG_RING_W-1:0] ring;
  } window_sum_t;

  logic [ROWS_PER_STEP-1:0][TOTAL_COLS-1:0][T5_W-1:0] total5_s1;
  dct_egm_column_t [ROWS_PER_STEP-1:0][LAYER_COLS-1:0] column_s1;
  logic [ROWS_PER_STEP-1:0][CORE-1:0] seed_s1;
  logic [ROWS_PER_STEP-1:0][CORE-1:0] fg_s1;
  logic step_valid_s1;
  logic [STEP_W-1:0] step_index_s1;
  logic step_tag_s1;

  assign total5_s1 = column_cand_total5_s1;
  assign column_s1 = column_cand_sums_s1;
  assign seed_s1 = column_cand_seed_s1;
  assign fg_s1 = column_cand_fg_s1;
  assign step_valid_s1 = column_cand_valid_s1;
  assign step_index_s1 = column_cand_step_s1;
  assign step_tag_s1 = column_cand_tag_s1;

  // Stage 2: window sums
  window_sum_t [ROWS_PER_STEP-1:0][CORE-1:0] window_s2;
  logic step_valid_s2;
  logic [STEP_W-1:0] step_index_s2;
  logic step_tag_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_valid_s2 <= 1'b0;
      step_index_s2 <= '0;
      step_tag_s2   <= 1'b0;
    end else if (step_valid_s1 || step_valid_s2) begin
      step_valid_s2 <= step_valid_s1;
      if (step_valid_s1) begin
        step_index_s2 <= step_index_s1;
        step_tag_s2   <= step_tag_s1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (step_valid_s1) begin
      for (int row = 0; row < ROWS_PER_STEP; row++) begin
        for (int core_eta = 0; core_eta < CORE; core_eta++) begin
          window_s2[row][core_eta] <= window_sum(
              total5_s1[row][core_eta+:TOTAL_SPAN],
              column_s1[row][core_eta+:LAYER_SPAN],
              seed_s1[row][core_eta],
              fg_s1[row][core_eta]
          );
        end
      end
    end
  end

  function automatic window_sum_t window_sum(input logic [TOTAL_SPAN-1:0][T5_W-1:0] total5,
                                             input dct_egm_column_t [LAYER_SPAN-1:0] columns,
                                             input logic seed, input logic fg);
    window_sum_t result;
    logic [T25_W-1:0] total5x5;
    logic [T25_W-1:0] total3x3;
    result.seed = seed;
    result.fg = fg;
    result.ecal3x3 = EG_ET_W'(columns[0].ecal3) + EG_ET_W'(columns[1].ecal3) +
        EG_ET_W'(columns[2].ecal3);
    result.hcal3x3 = EG_ET_W'(columns[0].hcal3) + EG_ET_W'(columns[1].hcal3) +
        EG_ET_W'(columns[2].hcal3);
    total3x3 = T25_W'(columns[0].total3) + T25_W'(columns[1].total3) + T25_W'(columns[2].total3);
    total5x5 = T25_W'(total5[0]) + T25_W'(total5[1]) + T25_W'(total5[2]) + T25_W'(total5[3]) +
        T25_W'(total5[4]);
    result.ring = EG_RING_W'(total5x5 - total3x3);
    return result;
  endfunction

  // Stage 3: H/E cut and isolation
  dct_egm_result_t [ROWS_PER_STEP-1:0][CORE-1:0] cand_s3;
  logic step_valid_s3;
  logic [STEP_W-1:0] step_index_s3;
  logic [RATIO_W-1:0] he_ratio_s2;
  logic [RATIO_W-1:0] iso_ratio_s2;

  assign he_ratio_s2  = cfg_all_params[step_tag_s2].eg_he_ratio;
  assign iso_ratio_s2 = cfg_all_params[step_tag_s2].eg_iso_ratio;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_valid_s3 <= 1'b0;
      step_index_s3 <= '0;
    end else if (step_valid_s2 || step_valid_s3) begin
      step_valid_s3 <= step_valid_s2;
      if (step_valid_s2) begin
        step_index_s3 <= step_index_s2;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (step_valid_s2) begin
      for (int row = 0; row < ROWS_PER_STEP; row++) begin
        for (int core_eta = 0; core_eta < CORE; core_eta++) begin
          cand_s3[row][core_eta] <= candidate(window_s2[row][core_eta], he_ratio_s2, iso_ratio_s2);
        end
      end
    end
  end

  function automatic dct_egm_result_t candidate(input window_sum_t sums,
                                                input logic [RATIO_W-1:0] he_ratio,
                                                input logic [RATIO_W-1:0] iso_ratio);
    dct_egm_result_t result;
    logic [RATIO_PRODUCT_W-1:0] hcal_scaled;
    logic [RATIO_PRODUCT_W-1:0] ring_scaled;
    logic [RATIO_PRODUCT_W-1:0] he_limit;
    logic [RATIO_PRODUCT_W-1:0] iso_limit;
    hcal_scaled = RATIO_PRODUCT_W'(sums.hcal3x3) << RATIO_FRAC;
    ring_scaled = RATIO_PRODUCT_W'(sums.ring) << RATIO_FRAC;
    he_limit = RATIO_PRODUCT_W'(sums.ecal3x3) * RATIO_PRODUCT_W'(he_ratio);
    iso_limit = RATIO_PRODUCT_W'(sums.ecal3x3) * RATIO_PRODUCT_W'(iso_ratio);
    result.valid = sums.seed && (hcal_scaled <= he_limit);
    result.fg = sums.fg;
    result.iso = (ring_scaled <= iso_limit);
    result.et = sums.ecal3x3;
    return result;
  endfunction

  assign cand_egm_cands_s3 = cand_s3;
  assign cand_egm_valid_s3 = step_valid_s3;
  assign cand_egm_step_s3  = step_index_s3;

endmodule
