// One eta slice of the row store of a window finder, COLS columns wide from
// grid column FIRST_COL. Grid rows FIRST_ROW to LAST_ROW are written as their
// row group arrives, row r at entry (r - FIRST_ROW) modulo STORE_ROWS, and in
// every step each field is read out on the window rows of its stage, from grid
// row OFFSET + (CORE/8)*step on. A column keeps the layer energies and the
// flags only inside their column ranges, and the FG flag only with KEEP_FG.

module dct_row_store
  import dct_pkg::*;
  import dct_window_pkg::*;
#(
    parameter int CORE = 16,
    parameter int COLS = (CORE + 4) / 4,
    parameter int FIRST_COL = HALO,
    parameter int STORE_ROWS = grid_edge(CORE),
    parameter int FIRST_ROW = 0,
    parameter int LAST_ROW = grid_edge(CORE) - 1,
    parameter int TOTAL_ROWS = rows_per_step(CORE) + 4,
    parameter int TOTAL_OFFSET = HALO - 2,
    parameter int LAYER_ROWS = rows_per_step(CORE) + 2,
    parameter int LAYER_OFFSET = HALO - 1,
    parameter int LAYER_FIRST_COL = HALO - 1,
    parameter int LAYER_LAST_COL = HALO + CORE,
    parameter int FLAG_ROWS = rows_per_step(CORE),
    parameter int FLAG_OFFSET = HALO,
    parameter int FLAG_FIRST_COL = HALO,
    parameter int FLAG_LAST_COL = HALO + CORE - 1,
    parameter bit KEEP_FG = 1'b1,
    localparam int ROWS_PER_GROUP = rows_per_group(CORE),
    localparam int ROWS_PER_STEP = rows_per_step(CORE)
) (
    input logic clk,

    input dct_tower_t [ROWS_PER_GROUP-1:0][COLS-1:0] cal_all_row,
    input logic cal_all_row_valid,
    input logic [ROW_GROUP_W-1:0] cal_all_row_index,

    input logic [STEP_W-1:0] finder_store_step_s0,
    output logic [COLS-1:0][TOTAL_ROWS-1:0][TOWER_ET_W-1:0] store_column_total_s0,
    output dct_window_layers_t [COLS-1:0][LAYER_ROWS-1:0] store_column_layers_s0,
    output dct_window_flags_t [COLS-1:0][FLAG_ROWS-1:0] store_column_flags_s0
);

  // Entry e holds grid rows FIRST_ROW + e + k*STORE_ROWS. They all sit at the
  // same place in their row group when STORE_ROWS is a multiple of the group
  // size or the store holds every row once, so the write data of an entry
  // needs no select.
  localparam int KEPT_ROWS = LAST_ROW - FIRST_ROW + 1;
  localparam int LAST_STEP_ROW = ROWS_PER_STEP * (STEPS - 1);

  if ((STORE_ROWS % ROWS_PER_GROUP != 0) && (STORE_ROWS < KEPT_ROWS)) begin : g_depth_error
    $error("dct_row_store: STORE_ROWS must be a multiple of the group size or hold every kept row");
  end

  // Every window row of every step must be a kept row
  if ((TOTAL_OFFSET < FIRST_ROW) || (TOTAL_OFFSET + LAST_STEP_ROW + TOTAL_ROWS - 1 > LAST_ROW) ||
      (LAYER_OFFSET < FIRST_ROW) || (LAYER_OFFSET + LAST_STEP_ROW + LAYER_ROWS - 1 > LAST_ROW) ||
      (FLAG_OFFSET < FIRST_ROW) || (FLAG_OFFSET + LAST_STEP_ROW + FLAG_ROWS - 1 > LAST_ROW))
  begin : g_window_error
    $error("dct_row_store: a window row lies outside the kept rows");
  end

  // Write rows of this group
  logic [STORE_ROWS-1:0] store_write;

  always_comb begin
    store_write = '0;
    if (cal_all_row_valid) begin
      for (int group = 0; group < ROW_GROUPS; group++) begin
        for (int row = ROWS_PER_GROUP * group; row < ROWS_PER_GROUP * (group + 1); row++) begin
          if (cal_all_row_index == ROW_GROUP_W'(group)) begin
            if (row >= FIRST_ROW && row <= LAST_ROW) begin
              store_write[(row-FIRST_ROW)%STORE_ROWS] = 1'b1;
            end
          end
        end
      end
    end
  end

  for (genvar col = 0; col < COLS; col++) begin : g_col
    localparam int GRID_COL = FIRST_COL + col;
    localparam bit KEEP_LAYERS = (GRID_COL >= LAYER_FIRST_COL) && (GRID_COL <= LAYER_LAST_COL);
    localparam bit KEEP_FLAGS = (GRID_COL >= FLAG_FIRST_COL) && (GRID_COL <= FLAG_LAST_COL);

    // Total of every column
    logic [STORE_ROWS-1:0][TOWER_ET_W-1:0] total_q;
    logic [STEPS-1:0][TOTAL_ROWS-1:0][TOWER_ET_W-1:0] total_window;

    for (genvar entry = 0; entry < STORE_ROWS; entry++) begin : g_total_entry
      always_ff @(posedge clk) begin
        if (store_write[entry]) begin
          total_q[entry] <= cal_all_row[(FIRST_ROW+entry)%ROWS_PER_GROUP][col].total;
        end
      end
    end

    for (genvar step = 0; step < STEPS; step++) begin : g_total_step
      for (genvar row = 0; row < TOTAL_ROWS; row++) begin : g_row
        assign total_window[step][row] =
            total_q[(TOTAL_OFFSET+ROWS_PER_STEP*step+row-FIRST_ROW)%STORE_ROWS];
      end
    end

    assign store_column_total_s0[col] = total_window[finder_store_step_s0];

    // Layer energies
    if (KEEP_LAYERS) begin : g_layers
      dct_window_layers_t [STORE_ROWS-1:0] layers_q;
      dct_window_layers_t [STEPS-1:0][LAYER_ROWS-1:0] layers_window;

      for (genvar entry = 0; entry < STORE_ROWS; entry++) begin : g_entry
        always_ff @(posedge clk) begin
          if (store_write[entry]) begin
            layers_q[entry] <= '{
                hcal: cal_all_row[(FIRST_ROW+entry)%ROWS_PER_GROUP][col].hcal,
                ecal: cal_all_row[(FIRST_ROW+entry)%ROWS_PER_GROUP][col].ecal
            };
          end
        end
      end

      for (genvar step = 0; step < STEPS; step++) begin : g_step
        for (genvar row = 0; row < LAYER_ROWS; row++) begin : g_row
          assign layers_window[step][row] =
              layers_q[(LAYER_OFFSET+ROWS_PER_STEP*step+row-FIRST_ROW)%STORE_ROWS];
        end
      end

      assign store_column_layers_s0[col] = layers_window[finder_store_step_s0];
    end else begin : g_no_layers
      assign store_column_layers_s0[col] = '0;
    end

    // Flags
    if (KEEP_FLAGS) begin : g_flags
      logic [STORE_ROWS-1:0] spike_q;
      logic [STORE_ROWS-1:0] fg_q;
      dct_window_flags_t [STEPS-1:0][FLAG_ROWS-1:0] flags_window;

      for (genvar entry = 0; entry < STORE_ROWS; entry++) begin : g_entry
        always_ff @(posedge clk) begin
          if (store_write[entry]) begin
            spike_q[entry] <= cal_all_row[(FIRST_ROW+entry)%ROWS_PER_GROUP][col].flags[FLAG_SPIKE];
          end
        end

        if (KEEP_FG) begin : g_fg
          always_ff @(posedge clk) begin
            if (store_write[entry]) begin
              fg_q[entry] <= cal_all_row[(FIRST_ROW+entry)%ROWS_PER_GROUP][col].flags[FLAG_FG];
            end
          end
        end else begin : g_no_fg
          assign fg_q[entry] = 1'b0;
        end
      end

      for (genvar step = 0; step < STEPS; step++) begin : g_step
        for (genvar row = 0; row < FLAG_ROWS; row++) begin : g_row
          localparam int ENTRY = (FLAG_OFFSET + ROWS_PER_STEP * step + row - FIRST_ROW) % STORE_ROWS;
          assign flags_window[step][row] = '{spike: spike_q[ENTRY], fg: fg_q[ENTRY]};
        end
      end

      assign store_column_flags_s0[col] = flags_window[finder_store_step_s0];
    end else begin : g_no_flags
      assign store_column_flags_s0[col] = '0;
    end
  end

endmodule
