// e/gamma finder
//
// Calibrated rows are kept in a small row store indexed by grid row modulo
// its depth, split into four eta slices (dct_row_store). One cycle per step,
// eight steps per crossing, the store hands the rows around CORE/8 core rows
// to stage 1 (dct_egm_column) for column sums and seed tests, then stages 2
// and 3 (dct_egm_cand) form window sums and apply the H/E and isolation tests.
// Each step finishes whole 2x2 blocks or half of them, so dct_slot_collect
// writes the candidates straight into their slots and hands the slot array to
// the sorter once the last step is through.

module dct_egm
  import dct_pkg::*;
  import dct_window_pkg::*;
  import dct_egm_pkg::*;
#(
    parameter int CORE = 16,
    localparam int GRID = grid_edge(CORE),
    localparam int TPC = towers_per_cycle(CORE),
    localparam int EG_SLOTS = CORE * CORE / 4
) (
    input logic clk,
    input logic rst_n,

    input dct_tower_t [TPC-1:0] cal_all_row,
    input logic cal_all_row_valid,
    input logic [ROW_GROUP_W-1:0] cal_all_row_index,
    input dct_xing_t cal_all_xing,
    input dct_params_t [BANKS-1:0] cfg_all_params,

    output dct_eg_cand_t [EG_SLOTS-1:0] egm_srt_cands,
    output logic egm_srt_valid,
    output dct_xing_t egm_srt_xing
);

  localparam int ROWS_PER_STEP = rows_per_step(CORE);
  localparam int WINDOW_ROWS = ROWS_PER_STEP + 4;

  // At CORE 16 the store keeps 12 rows. A row is overwritten, by group 4
  // onward or by the next crossing, only after the last step that reads it.
  localparam int STORE_ROWS = (CORE == 16) ? 12 : GRID;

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

  // Row store, in eta slices over the grid columns that stage 1 reads
  localparam int STORE_SLICES = 4;
  localparam int TOTAL_COLS = CORE + 4;
  localparam int LAYER_COLS = CORE + 2;
  localparam int SLICE_COLS = TOTAL_COLS / STORE_SLICES;
  localparam int ROWS_PER_GROUP = rows_per_group(CORE);
  localparam int LAYER_ROWS = ROWS_PER_STEP + 2;

  dct_tower_t [STORE_SLICES-1:0][ROWS_PER_GROUP-1:0][SLICE_COLS-1:0] slice_row;
  logic [STORE_SLICES-1:0][SLICE_COLS-1:0][WINDOW_ROWS-1:0][TOWER_ET_W-1:0] slice_total_s0;
  dct_window_layers_t [STORE_SLICES-1:0][SLICE_COLS-1:0][LAYER_ROWS-1:0] slice_layers_s0;
  dct_window_flags_t [STORE_SLICES-1:0][SLICE_COLS-1:0][ROWS_PER_STEP-1:0] slice_flags_s0;
  logic [WINDOW_ROWS-1:0][TOTAL_COLS-1:0][TOWER_ET_W-1:0] store_column_total_s0;
  dct_window_layers_t [LAYER_ROWS-1:0][LAYER_COLS-1:0] store_column_layers_s0;
  dct_window_flags_t [ROWS_PER_STEP-1:0][CORE-1:0] store_column_flags_s0;

  always_comb begin
    for (int slice = 0; slice < STORE_SLICES; slice++) begin
      for (int row = 0; row < ROWS_PER_GROUP; row++) begin
        for (int col = 0; col < SLICE_COLS; col++) begin
          slice_row[slice][row][col] = cal_all_row[row*GRID+HALO-2+slice*SLICE_COLS+col];
        end
      end
    end
  end

  for (genvar slice = 0; slice < STORE_SLICES; slice++) begin : g_store
    dct_row_store #(
        .CORE(CORE),
        .COLS(SLICE_COLS),
        .FIRST_COL(HALO - 2 + slice * SLICE_COLS),
        .STORE_ROWS(STORE_ROWS),
        .FIRST_ROW(0),
        .LAST_ROW(GRID - 1),
        .TOTAL_ROWS(WINDOW_ROWS),
        .TOTAL_OFFSET(HALO - 2),
        .LAYER_ROWS(LAYER_ROWS),
        .LAYER_OFFSET(HALO - 1),
        .LAYER_FIRST_COL(HALO - 1),
        .LAYER_LAST_COL(HALO + CORE),
        .FLAG_ROWS(ROWS_PER_STEP),
        .FLAG_OFFSET(HALO),
        .FLAG_FIRST_COL(HALO),
        .FLAG_LAST_COL(HALO + CORE - 1),
        .KEEP_FG(1'b1)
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

  // Window in stage 1 order, each field from its first grid column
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
    for (int col = 0; col < LAYER_COLS; col++) begin
      for (int row = 0; row < LAYER_ROWS; row++) begin
        store_column_layers_s0[row][col] = slice_layers_s0[(col+1)/SLICE_COLS][(col+1)%SLICE_COLS][row];
      end
    end
  end

  always_comb begin
    for (int col = 0; col < CORE; col++) begin
      for (int row = 0; row < ROWS_PER_STEP; row++) begin
        store_column_flags_s0[row][col] = slice_flags_s0[(col+2)/SLICE_COLS][(col+2)%SLICE_COLS][row];
      end
    end
  end

  // Column sums and seed tests
  logic [ROWS_PER_STEP-1:0][TOTAL_COLS-1:0][T5_W-1:0] column_cand_total5_s1;
  dct_egm_column_t [ROWS_PER_STEP-1:0][LAYER_COLS-1:0] column_cand_sums_s1;
  logic [ROWS_PER_STEP-1:0][CORE-1:0] column_cand_seed_s1;
  logic [ROWS_PER_STEP-1:0][CORE-1:0] column_cand_fg_s1;
  logic column_cand_valid_s1;
  logic [STEP_W-1:0] column_cand_step_s1;
  logic column_cand_tag_s1;

  dct_egm_column #(
      .CORE(CORE)
  ) u_column (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_all_params(cfg_all_params),
      .egm_column_active_s0(step_active_s0),
      .egm_all_step_s0(step_index_s0),
      .egm_column_tag_s0(step_tag_s0),
      .store_column_total_s0(store_column_total_s0),
      .store_column_layers_s0(store_column_layers_s0),
      .store_column_flags_s0(store_column_flags_s0),
      .column_cand_total5_s1(column_cand_total5_s1),
      .column_cand_sums_s1(column_cand_sums_s1),
      .column_cand_seed_s1(column_cand_seed_s1),
      .column_cand_fg_s1(column_cand_fg_s1),
      .column_cand_valid_s1(column_cand_valid_s1),
      .column_cand_step_s1(column_cand_step_s1),
      .column_cand_tag_s1(column_cand_tag_s1)
  );

  // Window sums, H/E and isolation
  dct_egm_result_t [ROWS_PER_STEP-1:0][CORE-1:0] cand_s3;
  logic step_valid_s3;
  logic [STEP_W-1:0] step_index_s3;

  dct_egm_cand #(
      .CORE(CORE)
  ) u_cand (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_all_params(cfg_all_params),
      .column_cand_total5_s1(column_cand_total5_s1),
      .column_cand_sums_s1(column_cand_sums_s1),
      .column_cand_seed_s1(column_cand_seed_s1),
      .column_cand_fg_s1(column_cand_fg_s1),
      .column_cand_valid_s1(column_cand_valid_s1),
      .column_cand_step_s1(column_cand_step_s1),
      .column_cand_tag_s1(column_cand_tag_s1),
      .cand_egm_cands_s3(cand_s3),
      .cand_egm_valid_s3(step_valid_s3),
      .cand_egm_step_s3(step_index_s3)
  );

  // Slot records, placed and handed to the sorter by the slot collection
  dct_eg_cand_t [ROWS_PER_STEP-1:0][CORE-1:0] record_s3;

  always_comb begin
    for (int row = 0; row < ROWS_PER_STEP; row++) begin
      for (int core_eta = 0; core_eta < CORE; core_eta++) begin
        record_s3[row][core_eta] = '{
            valid: cand_s3[row][core_eta].valid,
            fg: cand_s3[row][core_eta].fg,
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
      .CAND_T(dct_eg_cand_t)
  ) u_slots (
      .clk(clk),
      .rst_n(rst_n),
      .finder_slot_cands_s3(record_s3),
      .finder_slot_valid_s3(step_valid_s3),
      .finder_slot_step_s3(step_index_s3),
      .finder_slot_xing(xing_hold_q),
      .slot_srt_cands(egm_srt_cands),
      .slot_srt_valid(egm_srt_valid),
      .slot_srt_xing(egm_srt_xing)
  );

endmodule
