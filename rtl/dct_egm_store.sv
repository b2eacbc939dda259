// One eta slice of the e/gamma row store, COLS columns wide from grid column
// FIRST_COL. Each row group of a crossing is written at its grid row modulo
// the store depth, and in every step the rows around that step's core rows are
// read out as this slice's part of the stage 1 window. A column keeps only the
// fields that stage 1 reads at its grid position, and each field is read out
// only on the window rows that use it.

module dct_egm_store
  import dct_pkg::*;
  import dct_egm_pkg::*;
#(
    parameter int CORE = 16,
    parameter int COLS = (CORE + 4) / 4,
    parameter int FIRST_COL = HALO,
    localparam int GRID = CORE + 2 * HALO,
    localparam int ROWS_PER_GROUP = GRID / 8,
    localparam int ROWS_PER_STEP = CORE / 8,
    localparam int WINDOW_ROWS = ROWS_PER_STEP + 4,
    localparam int LAYER_ROWS = ROWS_PER_STEP + 2
) (
    input logic clk,

    input dct_tower_t [ROWS_PER_GROUP-1:0][COLS-1:0] cal_all_row,
    input logic cal_all_row_valid,
    input logic [2:0] cal_all_row_index,

    input logic [2:0] egm_all_step_s0,
    output logic [COLS-1:0][WINDOW_ROWS-1:0][TOWER_ET_W-1:0] store_column_total_s0,
    output dct_egm_layers_t [COLS-1:0][LAYER_ROWS-1:0] store_column_layers_s0,
    output dct_egm_flags_t [COLS-1:0][ROWS_PER_STEP-1:0] store_column_flags_s0
);

  localparam int STORE_ROWS = (CORE == 16) ? 12 : GRID;
  localparam int STEPS = 8;

  // Write rows of this group
  logic [STORE_ROWS-1:0] store_write;

  always_comb begin
    store_write = '0;
    if (cal_all_row_valid) begin
      for (int group = 0; group < STEPS; group++) begin
        for (int row = 0; row < ROWS_PER_GROUP; row++) begin
          if (cal_all_row_index == 3'(group)) begin
            store_write[(ROWS_PER_GROUP*group+row)%STORE_ROWS] = 1'b1;
          end
        end
      end
    end
  end

  for (genvar col = 0; col < COLS; col++) begin : g_col
    localparam int GRID_COL = FIRST_COL + col;
    localparam bit KEEP_LAYERS = (GRID_COL >= HALO - 1) && (GRID_COL <= HALO + CORE);
    localparam bit KEEP_FLAGS = (GRID_COL >= HALO) && (GRID_COL < HALO + CORE);

    // Total of every column
    logic [ STORE_ROWS-1:0][TOWER_ET_W-1:0] total_q;
    logic [WINDOW_ROWS-1:0][TOWER_ET_W-1:0] total_window;

    always_ff @(posedge clk) begin
      for (int row = 0; row < STORE_ROWS; row++) begin
        if (store_write[row]) begin
          total_q[row] <= cal_all_row[row%ROWS_PER_GROUP][col].total;
        end
      end
    end

    always_comb begin
      total_window = '0;
      for (int step = 0; step < STEPS; step++) begin
        if (egm_all_step_s0 == 3'(step)) begin
          for (int row = 0; row < WINDOW_ROWS; row++) begin
            total_window[row] = total_q[(2+ROWS_PER_STEP*step+row)%STORE_ROWS];
          end
        end
      end
    end

    assign store_column_total_s0[col] = total_window;

    // Layers of the seed and 3x3 columns
    if (KEEP_LAYERS) begin : g_layers
      dct_egm_layers_t [STORE_ROWS-1:0] layers_q;
      dct_egm_layers_t [LAYER_ROWS-1:0] layers_window;

      always_ff @(posedge clk) begin
        for (int row = 0; row < STORE_ROWS; row++) begin
          if (store_write[row]) begin
            layers_q[row] <= '{
                hcal: cal_all_row[row%ROWS_PER_GROUP][col].hcal,
                ecal: cal_all_row[row%ROWS_PER_GROUP][col].ecal
            };
          end
        end
      end

      always_comb begin
        layers_window = '0;
        for (int step = 0; step < STEPS; step++) begin
          if (egm_all_step_s0 == 3'(step)) begin
            for (int row = 0; row < LAYER_ROWS; row++) begin
              layers_window[row] = layers_q[(3+ROWS_PER_STEP*step+row)%STORE_ROWS];
            end
          end
        end
      end

      assign store_column_layers_s0[col] = layers_window;
    end else begin : g_no_layers
      assign store_column_layers_s0[col] = '0;
    end

    // Flags of the core columns
    if (KEEP_FLAGS) begin : g_flags
      dct_egm_flags_t [STORE_ROWS-1:0] flags_q;
      dct_egm_flags_t [ROWS_PER_STEP-1:0] flags_window;

      always_ff @(posedge clk) begin
        for (int row = 0; row < STORE_ROWS; row++) begin
          if (store_write[row]) begin
            flags_q[row] <= '{
                spike: cal_all_row[row%ROWS_PER_GROUP][col].flags[FLAG_SPIKE],
                fg: cal_all_row[row%ROWS_PER_GROUP][col].flags[FLAG_FG]
            };
          end
        end
      end

      always_comb begin
        flags_window = '0;
        for (int step = 0; step < STEPS; step++) begin
          if (egm_all_step_s0 == 3'(step)) begin
            for (int row = 0; row < ROWS_PER_STEP; row++) begin
              flags_window[row] = flags_q[(4+ROWS_PER_STEP*step+row)%STORE_ROWS];
            end
          end
        end
      end

      assign store_column_flags_s0[col] = flags_window;
    end else begin : g_no_flags
      assign store_column_flags_s0[col] = '0;
    end
  end

endmodule
