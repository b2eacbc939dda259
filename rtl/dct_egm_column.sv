// Stage 1 of the e/gamma finder. For every evaluated row of a step it adds
// the window rows into the 3-high layer and total sums and the 5-high total
// sum of each grid column that stage 2 reads, and tests every core tower of
// the row as a seed against its 3x3 neighbours and the seed threshold of the
// crossing's bank. Inputs and outputs start at the first grid column that
// uses them: the 5-high sums at HALO-2, the layers and 3-high sums at HALO-1
// and the flags at HALO.

module dct_egm_column
  import dct_pkg::*;
  import dct_window_pkg::*;
  import dct_egm_pkg::*;
#(
    parameter int CORE = 16,
    localparam int ROWS_PER_STEP = rows_per_step(CORE),
    localparam int WINDOW_ROWS = ROWS_PER_STEP + 4,
    localparam int LAYER_ROWS = ROWS_PER_STEP + 2,
    localparam int TOTAL_COLS = CORE + 4,
    localparam int LAYER_COLS = CORE + 2
) (
    input logic clk,
    input logic rst_n,

    input dct_params_t [BANKS-1:0] cfg_all_params,

    input logic egm_column_active_s0,
    input logic [STEP_W-1:0] egm_all_step_s0,
    input logic egm_column_tag_s0,
    input logic [WINDOW_ROWS-1:0][TOTAL_COLS-1:0][TOWER_ET_W-1:0] store_column_total_s0,
    input dct_window_layers_t [LAYER_ROWS-1:0][LAYER_COLS-1:0] store_column_layers_s0,
    input dct_window_flags_t [ROWS_PER_STEP-1:0][CORE-1:0] store_column_flags_s0,

    output logic [ROWS_PER_STEP-1:0][TOTAL_COLS-1:0][T5_W-1:0] column_cand_total5_s1,
    output dct_egm_column_t [ROWS_PER_STEP-1:0][LAYER_COLS-1:0] column_cand_sums_s1,
    output logic [ROWS_PER_STEP-1:0][CORE-1:0] column_cand_seed_s1,
    output logic [ROWS_PER_STEP-1:0][CORE-1:0] column_cand_fg_s1,
    output logic column_cand_valid_s1,
    output logic [STEP_W-1:0] column_cand_step_s1,
    output logic column_cand_tag_s1
);

  logic [WINDOW_ROWS-1:0][TOTAL_COLS-1:0][TOWER_ET_W-1:0] total_s0;
  dct_window_layers_t [LAYER_ROWS-1:0][LAYER_COLS-1:0] layers_s0;
  dct_window_flags_t [ROWS_PER_STEP-1:0][CORE-1:0] flags_s0;

  assign total_s0  = store_column_total_s0;
  assign layers_s0 = store_column_layers_s0;
  assign flags_s0  = store_column_flags_s0;

  // Stage 1: column sums and seed tests
  logic [LAYER_ET_W-1:0] seed_threshold_s0;
  logic [ROWS_PER_STEP-1:0][TOTAL_COLS-1:0][T5_W-1:0] total5_s1;
  dct_egm_column_t [ROWS_PER_STEP-1:0][LAYER_COLS-1:0] column_s1;
  logic [ROWS_PER_STEP-1:0][CORE-1:0] seed_s1;
  logic [ROWS_PER_STEP-1:0][CORE-1:0] fg_s1;
  logic step_valid_s1;
  logic [STEP_W-1:0] step_index_s1;
  logic step_tag_s1;

  assign seed_threshold_s0 = cfg_all_params[egm_column_tag_s0].eg_seed_thr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_valid_s1 <= 1'b0;
      step_index_s1 <= '0;
      step_tag_s1   <= 1'b0;
    end else if (egm_column_active_s0 || step_valid_s1) begin
      step_valid_s1 <= egm_column_active_s0;
      if (egm_column_active_s0) begin
        step_index_s1 <= egm_all_step_s0;
        step_tag_s1   <= egm_column_tag_s0;
      end
    end
  end

  // Seed tests over the 3x3 ECAL window
  localparam int SEED_REACH = 1;
  localparam int SEED_SPAN = 2 * SEED_REACH + 1;

  logic [ROWS_PER_STEP-1:0][CORE-1:0] seed_pass_s0;

  for (genvar row = 0; row < ROWS_PER_STEP; row++) begin : g_seed_row
    for (genvar core_eta = 0; core_eta < CORE; core_eta++) begin : g_seed
      logic [SEED_SPAN-1:0][SEED_SPAN-1:0][LAYER_ET_W-1:0] window;

      for (genvar dp = 0; dp < SEED_SPAN; dp++) begin : g_window_row
        for (genvar de = 0; de < SEED_SPAN; de++) begin : g_window_col
          assign window[dp][de] = layers_s0[row+dp][core_eta+de].ecal;
        end
      end

      dct_seed_test #(
          .ETA_REACH(SEED_REACH),
          .PHI_REACH(SEED_REACH),
          .VALUE_W  (LAYER_ET_W)
      ) u_seed_test (
          .column_seed_window(window),
          .column_seed_spike(flags_s0[row][core_eta].spike),
          .column_seed_threshold(seed_threshold_s0),
          .seed_column_pass(seed_pass_s0[row][core_eta])
      );
    end
  end

  always_ff @(posedge clk) begin
    if (egm_column_active_s0) begin
      for (int row = 0; row < ROWS_PER_STEP; row++) begin
        for (int col = 0; col < TOTAL_COLS; col++) begin
          total5_s1[row][col] <= T5_W'(total_s0[row][col]) + T5_W'(total_s0[row+1][col]) +
              T5_W'(total_s0[row+2][col]) + T5_W'(total_s0[row+3][col]) +
              T5_W'(total_s0[row+4][col]);
        end
        for (int col = 0; col < LAYER_COLS; col++) begin
          column_s1[row][col].ecal3 <= V3_W'(layers_s0[row][col].ecal) +
              V3_W'(layers_s0[row+1][col].ecal) + V3_W'(layers_s0[row+2][col].ecal);
          column_s1[row][col].hcal3 <= V3_W'(layers_s0[row][col].hcal) +
              V3_W'(layers_s0[row+1][col].hcal) + V3_W'(layers_s0[row+2][col].hcal);
          column_s1[row][col].total3 <= T3_W'(total_s0[row+1][col+1]) +
              T3_W'(total_s0[row+2][col+1]) + T3_W'(total_s0[row+3][col+1]);
        end
        for (int core_eta = 0; core_eta < CORE; core_eta++) begin
          seed_s1[row][core_eta] <= seed_pass_s0[row][core_eta];
          fg_s1[row][core_eta]   <= flags_s0[row][core_eta].fg;
        end
      end
    end
  end

  assign column_cand_total5_s1 = total5_s1;
  assign column_cand_sums_s1   = column_s1;
  assign column_cand_seed_s1   = seed_s1;
  assign column_cand_fg_s1     = fg_s1;
  assign column_cand_valid_s1  = step_valid_s1;
  assign column_cand_step_s1   = step_index_s1;
  assign column_cand_tag_s1    = step_tag_s1;

endmodule
