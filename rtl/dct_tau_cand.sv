// Stages 2 and 3 of the tau finder. A 2x2 block of the core holds at most one
// seed, so stage 2 picks that seed's inputs among the block's towers in the
// step's rows and adds them into the 7x7 window sum W and the cluster C, forming
// C with the N and with the S strip side by side and keeping the larger strip's
// (N on a tie). Stage 3 applies the isolation test of the block with the
// parameters of the crossing's bank and saturates ET. The ratio test
// I * 128 <= C * ratio is taken as W * 128 <= C * (128 + ratio), so it does not
// wait for I = W - C.

module dct_tau_cand
  import dct_pkg::*;
  import dct_window_pkg::*;
  import dct_tau_pkg::*;
#(
    parameter int CORE = 16,
    localparam int ROWS_PER_STEP = rows_per_step(CORE),
    localparam int WINDOW_COLS = CORE + 2 * TAU_ISO_REACH,
    localparam int CLUSTER_COLS = CORE + 2 * TAU_ETA_REACH
) (
    input logic clk,
    input logic rst_n,

    input dct_params_t [BANKS-1:0] cfg_all_params,

    input logic [ROWS_PER_STEP-1:0][WINDOW_COLS-1:0][TAU_COLUMN7_W-1:0] column_cand_column7_s1,
    input logic [ROWS_PER_STEP-1:0][CLUSTER_COLS-1:0][TAU_COLUMN3_W-1:0] column_cand_column3_s1,
    input logic [ROWS_PER_STEP-1:0][CORE-1:0][TAU_STRIP_W-1:0] column_cand_north_s1,
    input logic [ROWS_PER_STEP-1:0][CORE-1:0][TAU_STRIP_W-1:0] column_cand_south_s1,
    input logic [ROWS_PER_STEP-1:0][CORE-1:0] column_cand_seed_s1,
    input logic column_cand_valid_s1,
    input logic [STEP_W-1:0] column_cand_step_s1,
    input logic column_cand_tag_s1,

    output dct_tau_result_t [ROWS_PER_STEP-1:0][CORE-1:0] cand_tau_cands_s3,
    output logic cand_tau_valid_s3,
    output logic [STEP_W-1:0] cand_tau_step_s3
);

  logic [ROWS_PER_STEP-1:0][WINDOW_COLS-1:0][TAU_COLUMN7_W-1:0] column7_s1;
  logic [ROWS_PER_STEP-1:0][CLUSTER_COLS-1:0][TAU_COLUMN3_W-1:0] column3_s1;
  logic [ROWS_PER_STEP-1:0][CORE-1:0][TAU_STRIP_W-1:0] north_s1;
  logic [ROWS_PER_STEP-1:0][CORE-1:0][TAU_STRIP_W-1:0] south_s1;
  logic [ROWS_PER_STEP-1:0][CORE-1:0] seed_s1;
  logic step_valid_s1;
  logic [STEP_W-1:0] step_index_s1;
  logic step_tag_s1;

  assign column7_s1 = column_cand_column7_s1;
  assign column3_s1 = column_cand_column3_s1;
  assign north_s1 = column_cand_north_s1;
  assign south_s1 = column_cand_south_s1;
  assign seed_s1 = column_cand_seed_s1;
  assign step_valid_s1 = column_cand_valid_s1;
  assign step_index_s1 = column_cand_step_s1;
  assign step_tag_s1 = column_cand_tag_s1;

  // Stage 2: seed select, window sum, cluster and side of every block
  localparam int BLOCKS = CORE / 2;
  localparam int BLOCK_COLS = 2;

  logic [BLOCKS-1:0][TAU_ISO_SPAN-1:0][TAU_COLUMN7_W-1:0] block_column7_s1;
  logic [BLOCKS-1:0][TAU_ETA_SPAN-1:0][TAU_COLUMN3_W-1:0] block_column3_s1;
  logic [BLOCKS-1:0][TAU_STRIP_W-1:0] block_north_s1;
  logic [BLOCKS-1:0][TAU_STRIP_W-1:0] block_south_s1;
  logic [BLOCKS-1:0] block_seed_s1;
  dct_tau_sums_t [BLOCKS-1:0] block_sums_s2;
  logic [ROWS_PER_STEP-1:0][CORE-1:0] seed_s2;
  logic step_valid_s2;
  logic [STEP_W-1:0] step_index_s2;
  logic [TAU_SCALE_W-1:0] iso_scale_s2;
  logic [TAU_FLOOR_W-1:0] iso_floor_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_valid_s2 <= 1'b0;
      step_index_s2 <= '0;
    end else if (step_valid_s1 || step_valid_s2) begin
      step_valid_s2 <= step_valid_s1;
      if (step_valid_s1) begin
        step_index_s2 <= step_index_s1;
      end
    end
  end

  // Isolation parameters of the crossing's bank
  always_ff @(posedge clk) begin
    if (step_valid_s1) begin
      iso_scale_s2 <= TAU_SCALE_W'(1 << RATIO_FRAC) +
          TAU_SCALE_W'(cfg_all_params[step_tag_s1].tau_iso_ratio);
      iso_floor_s2 <= cfg_all_params[step_tag_s1].tau_iso_floor;
    end
  end

  // The select ORs together the inputs of the seeds in a block, which is exact
  // because the seed test leaves at most one, and gives all zeros without one.
  // It costs an AND-OR level ahead of the adders, not ahead of the multiply.
  always_comb begin
    block_column7_s1 = '0;
    block_column3_s1 = '0;
    block_north_s1 = '0;
    block_south_s1 = '0;
    block_seed_s1 = '0;
    for (int block = 0; block < BLOCKS; block++) begin
      for (int row = 0; row < ROWS_PER_STEP; row++) begin
        for (int offset = 0; offset < BLOCK_COLS; offset++) begin
          if (seed_s1[row][BLOCK_COLS*block+offset]) begin
            block_column7_s1[block] = block_column7_s1[block] |
                column7_s1[row][BLOCK_COLS*block+offset+:TAU_ISO_SPAN];
            block_column3_s1[block] = block_column3_s1[block] |
                column3_s1[row][BLOCK_COLS*block+offset+:TAU_ETA_SPAN];
            block_north_s1[block] = block_north_s1[block] | north_s1[row][BLOCK_COLS*block+offset];
            block_south_s1[block] = block_south_s1[block] | south_s1[row][BLOCK_COLS*block+offset];
            block_seed_s1[block] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (step_valid_s1) begin
      seed_s2 <= seed_s1;
      for (int block = 0; block < BLOCKS; block++) begin
        block_sums_s2[block] <= window_sum(
            block_column7_s1[block],
            block_column3_s1[block],
            block_north_s1[block],
            block_south_s1[block],
            block_seed_s1[block]
        );
      end
    end
  end

  function automatic dct_tau_sums_t window_sum(
      input logic [TAU_ISO_SPAN-1:0][TAU_COLUMN7_W-1:0] column7,
      input logic [TAU_ETA_SPAN-1:0][TAU_COLUMN3_W-1:0] column3,
      input logic [TAU_STRIP_W-1:0] north, input logic [TAU_STRIP_W-1:0] south, input logic seed);
    dct_tau_sums_t result;
    logic [TAU_CLUSTER_W-1:0] cluster_north;
    logic [TAU_CLUSTER_W-1:0] cluster_south;
    cluster_north = TAU_CLUSTER_W'(column3[0]) + TAU_CLUSTER_W'(column3[1]) +
        TAU_CLUSTER_W'(column3[2]) + TAU_CLUSTER_W'(north);
    cluster_south = TAU_CLUSTER_W'(column3[0]) + TAU_CLUSTER_W'(column3[1]) +
        TAU_CLUSTER_W'(column3[2]) + TAU_CLUSTER_W'(south);
    result.seed = seed;
    result.side = north >= south;
    result.cluster = result.side ? cluster_north : cluster_south;
    result.window = TAU_WINDOW_W'(column7[0]) + TAU_WINDOW_W'(column7[1]) +
        TAU_WINDOW_W'(column7[2]) + TAU_WINDOW_W'(column7[3]) + TAU_WINDOW_W'(column7[4]) +
        TAU_WINDOW_W'(column7[5]) + TAU_WINDOW_W'(column7[6]);
    return result;
  endfunction

  // Stage 3: isolation and ET of every block
  dct_tau_result_t [BLOCKS-1:0] block_cand_s3;
  logic [ROWS_PER_STEP-1:0][CORE-1:0] seed_s3;
  logic step_valid_s3;
  logic [STEP_W-1:0] step_index_s3;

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
      seed_s3 <= seed_s2;
      for (int block = 0; block < BLOCKS; block++) begin
        block_cand_s3[block] <= candidate(block_sums_s2[block], iso_scale_s2, iso_floor_s2);
      end
    end
  end

  function automatic dct_tau_result_t candidate(input dct_tau_sums_t sums,
                                                input logic [TAU_SCALE_W-1:0] iso_scale,
                                                input logic [TAU_FLOOR_W-1:0] iso_floor);
    dct_tau_result_t result;
    logic [TAU_ISO_W-1:0] isolation;
    logic [TAU_PRODUCT_W-1:0] window_scaled;
    logic [TAU_PRODUCT_W-1:0] cluster_scaled;
    isolation = sums.window - TAU_ISO_W'(sums.cluster);
    window_scaled = TAU_PRODUCT_W'(sums.window) << RATIO_FRAC;
    cluster_scaled = TAU_PRODUCT_W'(sums.cluster) * TAU_PRODUCT_W'(iso_scale);
    result.valid = sums.seed;
    result.side = sums.side;
    result.iso = (isolation <= TAU_ISO_W'(iso_floor)) || (window_scaled <= cluster_scaled);
    result.et = (sums.cluster > TAU_CLUSTER_W'(TAU_ET_MAX)) ? TAU_ET_MAX : TAU_ET_W'(sums.cluster);
    return result;
  endfunction

  // Every tower of a block carries the block's fields, and only its own seed
  // makes it valid. The fields of a tower without a seed mean nothing.
  always_comb begin
    for (int row = 0; row < ROWS_PER_STEP; row++) begin
      for (int core_eta = 0; core_eta < CORE; core_eta++) begin
        cand_tau_cands_s3[row][core_eta] = block_cand_s3[core_eta/BLOCK_COLS];
        cand_tau_cands_s3[row][core_eta].valid = seed_s3[row][core_eta];
      end
    end
  end

  assign cand_tau_valid_s3 = step_valid_s3;
  assign cand_tau_step_s3  = step_index_s3;

endmodule
