// Tau finder
//
// Calibrated tower totals of grid rows 1 to GRID-2 are kept in a row store
// indexed by grid row modulo its depth, split into two eta slices
// (dct_row_store). In the same eight steps as the e/gamma finder, the store
// hands the rows of the 7x7 window around CORE/8 core rows to stage 1
// (dct_tau_column) for column and strip sums and seed tests, and stages 2 and
// 3 (dct_tau_cand) form C and W and apply the isolation test. As in the
// e/gamma finder, dct_slot_collect writes the candidates straight into their
// slots and hands the slot array to the sorter once the last step is through.

module dct_tau
  import dct_pkg::*;
  import dct_window_pkg::*;
  import dct_tau_pkg::*;
#(
    parameter int CORE = 16,
    localparam int GRID = grid_edge(CORE),
    localparam int TPC = towers_per_cycle(CORE),
    localparam int TAU_SLOTS = CORE * CORE / 4
) (
    input logic clk,
    input logic rst_n,

    input dct_tower_t [TPC-1:0] cal_all_row,
    input logic cal_all_row_valid,
    input logic [ROW_GROUP_W-1:0] cal_all_row_index,
    input dct_xing_t cal_all_xing,
    input dct_params_t [BANKS-1:0] cfg_all_params,

    output dct_tau_cand_t [TAU_SLOTS-1:0] tau_srt_cands,
    output logic tau_srt_valid,
    output dct_xing_t tau_srt_xing
);

  localparam int ROWS_PER_STEP = rows_per_step(CORE);
  localparam int ROWS_PER_GROUP = rows_per_group(CORE);
  localparam int WINDOW_ROWS = ROWS_PER_STEP + 2 * TAU_ISO_REACH;
  localparam int WINDOW_COLS = CORE + 2 * TAU_ISO_REACH;
  localparam int CLUSTER_COLS = CORE + 2 * TAU_ETA_REACH;

  // The store keeps grid rows 1 to GRID-2, which the 7x7 windows reach. At
  // CORE 16 it holds them modulo 12, and a row is overwritten, by the row 12
  // above it or by the next crossing, only after the last step that reads it.
  // With 11 entries row 20 would overwrite row 9 before step 4 reads it, and
  // keeping rows 0 and 23 as well would let row 23 overwrite row 11 before
  // step 5. At CORE 8 the next crossing's first groups arrive before the last
  // steps, so every row has its own entry.
  localparam int FIRST_STORED_ROW = HALO - TAU_ISO_REACH;
  localparam int LAST_STORED_ROW = HALO + CORE - 1 + TAU_ISO_REACH;
  localparam int STORE_ROWS = (CORE == 16) ? 12 : LAST_STORED_ROW - FIRST_STORED_ROW + 1;

  // Step sequence
  logic step_active_s0;
  logic [STEP_W-1:0] step_index_s0;
  logic step_tag_s0;
  dct_xing_t xing_hold_q;

  dct_step_sequence #(
      .CORE(CORE)
  ) u_steps (
      .clk(clk),
      .rst_n(rst_n),
      .cal_all_row_valid(cal_all_row_valid),
      .cal_all_row_index(cal_all_row_index),
      .cal_all_xing(cal_all_xing),
      .step_all_active_s0(step_active_s0),
      .step_all_index_s0(step_index_s0),
      .step_all_tag_s0(step_tag_s0),
      .step_all_xing(xing_hold_q)
  );

  // Row store, in eta slices over the grid columns of the isolation window
  localparam int STORE_SLICES = 2;
  localparam int SLICE_COLS = WINDOW_COLS / STORE_SLICES;
  localparam int FIRST_WINDOW_COL = HALO - TAU_ISO_REACH;
  localparam int LAYER_ROWS = 1;

  dct_tower_t [STORE_SLICES-1:0][ROWS_PER_GROUP-1:0][SLICE_COLS-1:0] slice_row;
  logic [STORE_SLICES-1:0][SLICE_COLS-1:0][WINDOW_ROWS-1:0][TOWER_ET_W-1:0] slice_total_s0;
  dct_window_layers_t [STORE_SLICES-1:0][SLICE_COLS-1:0][LAYER_ROWS-1:0] slice_layers_s0;
  dct_window_flags_t [STORE_SLICES-1:0][SLICE_COLS-1:0][ROWS_PER_STEP-1:0] slice_flags_s0;
  logic [WINDOW_ROWS-1:0][WINDOW_COLS-1:0][TOWER_ET_W-1:0] store_column_total_s0;
  logic [ROWS_PER_STEP-1:0][CORE-1:0] store_column_spike_s0;

  always_comb begin
    for (int slice = 0; slice < STORE_SLICES; slice++) begin
      for (int row = 0; row < ROWS_PER_GROUP; row++) begin
        for (int col = 0; col < SLICE_COLS; col++) begin
          slice_row[slice][row][col] = cal_all_row[row*GRID+FIRST_WINDOW_COL+slice*SLICE_COLS+col];
        end
      end
    end
  end

  // The store keeps no layer energies and no FG flag
  for (genvar slice = 0; slice < STORE_SLICES; slice++) begin : g_store
    dct_row_store #(
        .CORE(CORE),
        .COLS(SLICE_COLS),
        .FIRST_COL(FIRST_WINDOW_COL + slice * SLICE_COLS),
        .STORE_ROWS(STORE_ROWS),
        .FIRST_ROW(FIRST_STORED_ROW),
        .LAST_ROW(LAST_STORED_ROW),
        .TOTAL_ROWS(WINDOW_ROWS),
        .TOTAL_OFFSET(FIRST_STORED_ROW),
        .LAYER_ROWS(LAYER_ROWS),
        .LAYER_OFFSET(HALO),
        .LAYER_FIRST_COL(GRID),
        .LAYER_LAST_COL(0),
        .FLAG_ROWS(ROWS_PER_STEP),
        .FLAG_OFFSET(HALO),
        .FLAG_FIRST_COL(HALO),
        .FLAG_LAST_COL(HALO + CORE - 1),
        .KEEP_FG(1'b0)
    ) u_store (
        .clk(clk),
        .cal_all_row(slice_row[slice]),
        .cal_all_row_valid(cal_all_row_valid),
        .cal_all_row_index(cal_all_row_index),
        .finder_store_step_s0(step_index_s0),
        .store_column_total_s0(slice_total_s0[slice]),
        .store_column_layers_s0(slice_layers_s0[slice]),
        .store_column_flags_s0(slice_flags_s0[slice])
    );
  end

  // Window in stage 1 order
  always_comb begin
    for (int slice = 0; slice < STORE_SLICES; slice++) begin
      for (int col = 0; col < SLICE_COLS; col++) begin
        for (int row = 0; row < WINDOW_ROWS; row++) begin
          store_column_total_s0[row][slice*SLICE_COLS+col] = slice_total_s0[slice][col][row];
        end
      end
    end
  end

  always_comb begin
    for (int col = 0; col < CORE; col++) begin
      for (int row = 0; row < ROWS_PER_STEP; row++) begin
        store_column_spike_s0[row][col] =
            slice_flags_s0[(col+TAU_ISO_REACH)/SLICE_COLS][(col+TAU_ISO_REACH)%SLICE_COLS][row].spike;
      end
    end
  end

  logic unused_store;
  assign unused_store = ^{slice_layers_s0, slice_flags_s0};

  // Column and strip sums and seed tests
  logic [ROWS_PER_STEP-1:0][WINDOW_COLS-1:0][TAU_COLUMN7_W-1:0] column_cand_column7_s1;
  logic [ROWS_PER_STEP-1:0][CLUSTER_COLS-1:0][TAU_COLUMN3_W-1:0] column_cand_column3_s1;
  logic [ROWS_PER_STEP-1:0][CORE-1:0][TAU_STRIP_W-1:0] column_cand_north_s1;
  logic [ROWS_PER_STEP-1:0][CORE-1:0][TAU_STRIP_W-1:0] column_cand_south_s1;
  logic [ROWS_PER_STEP-1:0][CORE-1:0] column_cand_seed_s1;
  logic column_cand_valid_s1;
  logic [STEP_W-1:0] column_cand_step_s1;
  logic column_cand_tag_s1;

  dct_tau_column #(
      .CORE(CORE)
  ) u_column (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_all_params(cfg_all_params),
      .tau_column_active_s0(step_active_s0),
      .tau_all_step_s0(step_index_s0),
      .tau_column_tag_s0(step_tag_s0),
      .store_column_total_s0(store_column_total_s0),
      .store_column_spike_s0(store_column_spike_s0),
      .column_cand_column7_s1(column_cand_column7_s1),
      .column_cand_column3_s1(column_cand_column3_s1),
      .column_cand_north_s1(column_cand_north_s1),
      .column_cand_south_s1(column_cand_south_s1),
      .column_cand_seed_s1(column_cand_seed_s1),
      .column_cand_valid_s1(column_cand_valid_s1),
      .column_cand_step_s1(column_cand_step_s1),
      .column_cand_tag_s1(column_cand_tag_s1)
  );

  // Cluster, window sum, isolation and ET
  dct_tau_result_t [ROWS_PER_STEP-1:0][CORE-1:0] cand_s3;
  logic step_valid_s3;
  logic [STEP_W-1:0] step_index_s3;

  dct_tau_cand #(
      .CORE(CORE)
  ) u_cand (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_all_params(cfg_all_params),
      .column_cand_column7_s1(column_cand_column7_s1),
      .column_cand_column3_s1(column_cand_column3_s1),
      .column_cand_north_s1(column_cand_north_s1),
      .column_cand_south_s1(column_cand_south_s1),
      .column_cand_seed_s1(column_cand_seed_s1),
      .column_cand_valid_s1(column_cand_valid_s1),
      .column_cand_step_s1(column_cand_step_s1),
      .column_cand_tag_s1(column_cand_tag_s1),
      .cand_tau_cands_s3(cand_s3),
      .cand_tau_valid_s3(step_valid_s3),
      .cand_tau_step_s3(step_index_s3)
  );

  // Slot records, placed and handed to the sorter by the slot collection
  dct_tau_cand_t [ROWS_PER_STEP-1:0][CORE-1:0] record_s3;

  always_comb begin
    for (int row = 0; row < ROWS_PER_STEP; row++) begin
      for (int core_eta = 0; core_eta < CORE; core_eta++) begin
        record_s3[row][core_eta] = '{
            valid: cand_s3[row][core_eta].valid,
            side: cand_s3[row][core_eta].side,
            iso: cand_s3[row][core_eta].iso,
            phi: '0,
            eta: '0,
            et: cand_s3[row][core_eta].et
        };
      end
    end
  end

  dct_slot_collect #(
      .CORE  (CORE),
      .CAND_T(dct_tau_cand_t)
  ) u_slots (
      .clk(clk),
      .rst_n(rst_n),
      .finder_slot_cands_s3(record_s3),
      .finder_slot_valid_s3(step_valid_s3),
      .finder_slot_step_s3(step_index_s3),
      .finder_slot_xing(xing_hold_q),
      .slot_srt_cands(tau_srt_cands),
      .slot_srt_valid(tau_srt_valid),
      .slot_srt_xing(tau_srt_xing)
  );

endmodule
