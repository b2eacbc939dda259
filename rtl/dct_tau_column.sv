// Stage 1 of the tau finder. For every evaluated row of a step it adds the
// 7-high tower total of every grid column of the isolation window, the 3-high
// total of the cluster columns and the 3-wide N and S strips of every core
// tower, and tests every core tower as a seed over its 3x5 footprint with the
// seed threshold of the crossing's bank. Window row 0 is three grid rows
// below the step's first core row, and window column 0 is grid column HALO-3.

module dct_tau_column
  import dct_pkg::*;
  import dct_window_pkg::*;
  import dct_tau_pkg::*;
#(
    parameter int CORE = 16,
    localparam int ROWS_PER_STEP = rows_per_step(CORE),
    localparam int WINDOW_ROWS = ROWS_PER_STEP + 2 * TAU_ISO_REACH,
    localparam int WINDOW_COLS = CORE + 2 * TAU_ISO_REACH,
    localparam int CLUSTER_COLS = CORE + 2 * TAU_ETA_REACH
) (
    input logic clk,
    input logic rst_n,

    input dct_params_t [BANKS-1:0] cfg_all_params,

    input logic tau_column_active_s0,
    input logic [STEP_W-1:0] tau_all_step_s0,
    input logic tau_column_tag_s0,
    input logic [WINDOW_ROWS-1:0][WINDOW_COLS-1:0][TOWER_ET_W-1:0] store_column_total_s0,
    input logic [ROWS_PER_STEP-1:0][CORE-1:0] store_column_spike_s0,

    output logic [ROWS_PER_STEP-1:0][WINDOW_COLS-1:0][TAU_COLUMN7_W-1:0] column_cand_column7_s1,
    output logic [ROWS_PER_STEP-1:0][CLUSTER_COLS-1:0][TAU_COLUMN3_W-1:0] column_cand_column3_s1,
    output logic [ROWS_PER_STEP-1:0][CORE-1:0][TAU_STRIP_W-1:0] column_cand_north_s1,
    output logic [ROWS_PER_STEP-1:0][CORE-1:0][TAU_STRIP_W-1:0] column_cand_south_s1,
    output logic [ROWS_PER_STEP-1:0][CORE-1:0] column_cand_seed_s1,
    output logic column_cand_valid_s1,
    output logic [STEP_W-1:0] column_cand_step_s1,
    output logic column_cand_tag_s1
);

  // Window row and column of the seed row's first core tower
  localparam int CENTRE = TAU_ISO_REACH;

  logic [WINDOW_ROWS-1:0][WINDOW_COLS-1:0][TOWER_ET_W-1:0] total_s0;

  assign total_s0 = store_column_total_s0;

  // Step sideband
  logic step_valid_s1;
  logic [STEP_W-1:0] step_index_s1;
  logic step_tag_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_valid_s1 <= 1'b0;
      step_index_s1 <= '0;
      step_tag_s1   <= 1'b0;
    end else if (tau_column_active_s0 || step_valid_s1) begin
      step_valid_s1 <= tau_column_active_s0;
      if (tau_column_active_s0) begin
        step_index_s1 <= tau_all_step_s0;
        step_tag_s1   <= tau_column_tag_s0;
      end
    end
  end

  // Seed tests over the 3x5 footprint
  logic [TOWER_ET_W-1:0] seed_threshold_s0;
  logic [ROWS_PER_STEP-1:0][CORE-1:0] seed_pass_s0;

  assign seed_threshold_s0 = cfg_all_params[tau_column_tag_s0].tau_seed_thr;

  for (genvar row = 0; row < ROWS_PER_STEP; row++) begin : g_seed_row
    for (genvar core_eta = 0; core_eta < CORE; core_eta++) begin : g_seed
      logic [TAU_PHI_SPAN-1:0][TAU_ETA_SPAN-1:0][TOWER_ET_W-1:0] footprint;

      for (genvar dp = 0; dp < TAU_PHI_SPAN; dp++) begin : g_footprint_row
        for (genvar de = 0; de < TAU_ETA_SPAN; de++) begin : g_footprint_col
          assign footprint[dp][de] =
              total_s0[CENTRE+row-TAU_PHI_REACH+dp][CENTRE+core_eta-TAU_ETA_REACH+de];
        end
      end

      dct_seed_test #(
          .ETA_REACH(TAU_ETA_REACH),
          .PHI_REACH(TAU_PHI_REACH),
          .VALUE_W  (TOWER_ET_W)
      ) u_seed_test (
          .column_seed_window(footprint),
          .column_seed_spike(store_column_spike_s0[row][core_eta]),
          .column_seed_threshold(seed_threshold_s0),
          .seed_column_pass(seed_pass_s0[row][core_eta])
      );
    end
  end

  // Column sums over 7 rows
  logic [ROWS_PER_STEP-1:0][WINDOW_COLS-1:0][TAU_COLUMN7_W-1:0] column7_s0;

  if (CORE == 16) begin : g_column7_shared
    // The two rows of a step share window rows 1 to 6, so we add those once
    logic [WINDOW_COLS-1:0][TAU_COLUMN7_W-1:0] middle_s0;

    always_comb begin
      for (int col = 0; col < WINDOW_COLS; col++) begin
        middle_s0[col] = TAU_COLUMN7_W'(total_s0[1][col]) + TAU_COLUMN7_W'(total_s0[2][col]) +
            TAU_COLUMN7_W'(total_s0[3][col]) + TAU_COLUMN7_W'(total_s0[4][col]) +
            TAU_COLUMN7_W'(total_s0[5][col]) + TAU_COLUMN7_W'(total_s0[6][col]);
        column7_s0[0][col] = TAU_COLUMN7_W'(total_s0[0][col]) + middle_s0[col];
        column7_s0[1][col] = middle_s0[col] + TAU_COLUMN7_W'(total_s0[7][col]);
      end
    end
  end else begin : g_column7
    always_comb begin
      for (int row = 0; row < ROWS_PER_STEP; row++) begin
        for (int col = 0; col < WINDOW_COLS; col++) begin
          column7_s0[row][col] = TAU_COLUMN7_W'(total_s0[row][col]) +
              TAU_COLUMN7_W'(total_s0[row+1][col]) + TAU_COLUMN7_W'(total_s0[row+2][col]) +
              TAU_COLUMN7_W'(total_s0[row+3][col]) + TAU_COLUMN7_W'(total_s0[row+4][col]) +
              TAU_COLUMN7_W'(total_s0[row+5][col]) + TAU_COLUMN7_W'(total_s0[row+6][col]);
        end
      end
    end
  end

  // Column and strip sums
  logic [ROWS_PER_STEP-1:0][WINDOW_COLS-1:0][TAU_COLUMN7_W-1:0] column7_s1;
  logic [ROWS_PER_STEP-1:0][CLUSTER_COLS-1:0][TAU_COLUMN3_W-1:0] column3_s1;
  logic [ROWS_PER_STEP-1:0][CORE-1:0][TAU_STRIP_W-1:0] north_s1;
  logic [ROWS_PER_STEP-1:0][CORE-1:0][TAU_STRIP_W-1:0] south_s1;
  logic [ROWS_PER_STEP-1:0][CORE-1:0] seed_s1;

  always_ff @(posedge clk) begin
    if (tau_column_active_s0) begin
      for (int row = 0; row < ROWS_PER_STEP; row++) begin
        for (int col = 0; col < WINDOW_COLS; col++) begin
          column7_s1[row][col] <= column7_s0[row][col];
        end
        for (int col = 0; col < CLUSTER_COLS; col++) begin
          column3_s1[row][col] <= TAU_COLUMN3_W'(total_s0[CENTRE+row-1][CENTRE-1+col]) +
              TAU_COLUMN3_W'(total_s0[CENTRE+row][CENTRE-1+col]) +
              TAU_COLUMN3_W'(total_s0[CENTRE+row+1][CENTRE-1+col]);
        end
        for (int core_eta = 0; core_eta < CORE; core_eta++) begin
          north_s1[row][core_eta] <= TAU_STRIP_W'(total_s0[CENTRE+row+2][CENTRE+core_eta-1]) +
              TAU_STRIP_W'(total_s0[CENTRE+row+2][CENTRE+core_eta]) +
              TAU_STRIP_W'(total_s0[CENTRE+row+2][CENTRE+core_eta+1]);
          south_s1[row][core_eta] <= TAU_STRIP_W'(total_s0[CENTRE+row-2][CENTRE+core_eta-1]) +
              TAU_STRIP_W'(total_s0[CENTRE+row-2][CENTRE+core_eta]) +
              TAU_STRIP_W'(total_s0[CENTRE+row-2][CENTRE+core_eta+1]);
          seed_s1[row][core_eta] <= seed_pass_s0[row][core_eta];
        end
      end
    end
  end

  assign column_cand_column7_s1 = column7_s1;
  assign column_cand_column3_s1 = column3_s1;
  assign column_cand_north_s1   = north_s1;
  assign column_cand_south_s1   = south_s1;
  assign column_cand_seed_s1    = seed_s1;
  assign column_cand_valid_s1   = step_valid_s1;
  assign column_cand_step_s1    = step_index_s1;
  assign column_cand_tag_s1     = step_tag_s1;

endmodule
