// e/gamma finder
//
// Calibrated rows are kept in a small row store indexed by grid row modulo its
// depth. One cycle per step, eight steps per crossing, we read the rows around
// CORE/8 core rows, form column sums and seed tests, then window sums, then
// the H/E and isolation tests. Each step finishes whole 2x2 blocks or half of
// them, so candidates are written straight into their slots, and the slot
// array is handed to the sorter once the last step is through.

module dct_egm
  import dct_pkg::*;
#(
    parameter int CORE = 16,
    localparam int GRID = CORE + 2 * HALO,
    localparam int TPC = GRID * GRID / 8,
    localparam int EG_SLOTS = CORE * CORE / 4
) (
    input logic clk,
    input logic rst_n,

    input dct_tower_t [TPC-1:0] cal_all_row,
    input logic cal_all_row_valid,
    input logic [2:0] cal_all_row_index,
    input dct_xing_t cal_all_xing,
    input dct_params_t [1:0] cfg_all_params,

    output dct_eg_cand_t [EG_SLOTS-1:0] egm_srt_cands,
    output logic egm_srt_valid,
    output dct_xing_t egm_srt_xing
);

  localparam int ROWS_PER_GROUP = GRID / 8;
  localparam int ROWS_PER_STEP = CORE / 8;
  localparam int WINDOW_ROWS = ROWS_PER_STEP + 4;
  localparam int STORE_ROWS = (CORE == 16) ? 12 : GRID;
  // Steps start the cycle after this group arrives. Earlier, a step reads rows
  // not yet stored; later, the last steps read slots that the next crossing's
  // first groups have already overwritten.
  localparam int FIRST_STEP_GROUP = (CORE == 16) ? 2 : 4;
  localparam int STEPS = 8;
  localparam int BLOCK_COLS = CORE / 2;
  localparam int V3_W = LAYER_ET_W + 2;
  localparam int T3_W = TOWER_ET_W + 2;
  localparam int T5_W = TOWER_ET_W + 3;
  localparam int T25_W = TOWER_ET_W + 5;
  localparam int RATIO_PRODUCT_W = EG_ET_W + RATIO_W;

  typedef struct packed {
    logic spike;
    logic fg;
    logic [TOWER_ET_W-1:0] total;
    logic [LAYER_ET_W-1:0] hcal;
    logic [LAYER_ET_W-1:0] ecal;
  } store_tower_t;

  // Column sums of one evaluated row
  typedef struct packed {
    logic [V3_W-1:0] ecal3;
    logic [V3_W-1:0] hcal3;
    logic [T3_W-1:0] total3;
    logic [T5_W-1:0] total5;
  } column_sum_t;

  // Window sums of one seed
  typedef struct packed {
    logic seed;
    logic fg;
    logic [EG_ET_W-1:0] ecal3x3;
    logic [EG_ET_W-1:0] hcal3x3;
    logic [EG_RING_W-1:0] ring;
  } window_sum_t;

  // Row store
  store_tower_t [STORE_ROWS-1:0][GRID-1:0] store_q;

  always_ff @(posedge clk) begin
    if (cal_all_row_valid) begin
      for (int group = 0; group < STEPS; group++) begin
        for (int row = 0; row < ROWS_PER_GROUP; row++) begin
          if (cal_all_row_index == 3'(group)) begin
            for (int eta = 0; eta < GRID; eta++) begin
              store_q[(ROWS_PER_GROUP*group+row)%STORE_ROWS][eta] <= '{
                  spike: cal_all_row[row*GRID+eta].flags[FLAG_SPIKE],
                  fg: cal_all_row[row*GRID+eta].flags[FLAG_FG],
                  total: cal_all_row[row*GRID+eta].total,
                  hcal: cal_all_row[row*GRID+eta].hcal,
                  ecal: cal_all_row[row*GRID+eta].ecal
              };
            end
          end
        end
      end
    end
  end

  // Step sequence
  logic step_active_s0;
  logic [2:0] step_index_s0;
  logic step_start;
  logic step_tag_s0;
  dct_xing_t xing_hold_q;

  assign step_start = cal_all_row_valid && (cal_all_row_index == 3'(FIRST_STEP_GROUP));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_active_s0 <= 1'b0;
      step_index_s0  <= '0;
    end else if (step_start) begin
      step_active_s0 <= 1'b1;
      step_index_s0  <= '0;
    end else if (step_active_s0) begin
      step_index_s0 <= step_index_s0 + 3'd1;
      if (step_index_s0 == 3'(STEPS - 1)) begin
        step_active_s0 <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_tag_s0 <= 1'b0;
    end else if (step_start) begin
      step_tag_s0 <= cal_all_xing.bank;
    end
  end

  // Sideband is final with row group 7
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xing_hold_q <= '0;
    end else if (cal_all_row_valid && (cal_all_row_index == 3'(STEPS - 1))) begin
      xing_hold_q <= cal_all_xing;
    end
  end

  // Window rows of this step
  store_tower_t [WINDOW_ROWS-1:0][GRID-1:0] window_s0;

  always_comb begin
    window_s0 = '0;
    for (int step = 0; step < STEPS; step++) begin
      if (step_index_s0 == 3'(step)) begin
        for (int row = 0; row < WINDOW_ROWS; row++) begin
          window_s0[row] = store_q[(2+ROWS_PER_STEP*step+row)%STORE_ROWS];
        end
      end
    end
  end

  // Stage 1: column sums and seed tests
  logic [LAYER_ET_W-1:0] seed_threshold_s0;
  column_sum_t [ROWS_PER_STEP-1:0][GRID-1:0] column_s1;
  logic [ROWS_PER_STEP-1:0][CORE-1:0] seed_s1;
  logic [ROWS_PER_STEP-1:0][CORE-1:0] fg_s1;
  logic step_valid_s1;
  logic [2:0] step_index_s1;
  logic step_tag_s1;

  assign seed_threshold_s0 = cfg_all_params[step_tag_s0].eg_seed_thr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_valid_s1 <= 1'b0;
      step_index_s1 <= '0;
      step_tag_s1   <= 1'b0;
    end else begin
      step_valid_s1 <= step_active_s0;
      if (step_active_s0) begin
        step_index_s1 <= step_index_s0;
        step_tag_s1   <= step_tag_s0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (step_active_s0) begin
      for (int row = 0; row < ROWS_PER_STEP; row++) begin
        for (int eta = 0; eta < GRID; eta++) begin
          column_s1[row][eta].ecal3 <= V3_W'(window_s0[row+1][eta].ecal) +
              V3_W'(window_s0[row+2][eta].ecal) + V3_W'(window_s0[row+3][eta].ecal);
          column_s1[row][eta].hcal3 <= V3_W'(window_s0[row+1][eta].hcal) +
              V3_W'(window_s0[row+2][eta].hcal) + V3_W'(window_s0[row+3][eta].hcal);
          column_s1[row][eta].total3 <= T3_W'(window_s0[row+1][eta].total) +
              T3_W'(window_s0[row+2][eta].total) + T3_W'(window_s0[row+3][eta].total);
          column_s1[row][eta].total5 <= T5_W'(window_s0[row][eta].total) +
              T5_W'(window_s0[row+1][eta].total) + T5_W'(window_s0[row+2][eta].total) +
              T5_W'(window_s0[row+3][eta].total) + T5_W'(window_s0[row+4][eta].total);
        end
        for (int core_eta = 0; core_eta < CORE; core_eta++) begin
          seed_s1[row][core_eta] <= seed_test(
              window_s0[row+1][core_eta+HALO-1+:3],
              window_s0[row+2][core_eta+HALO-1+:3],
              window_s0[row+3][core_eta+HALO-1+:3],
              seed_threshold_s0
          );
          fg_s1[row][core_eta] <= window_s0[row+2][core_eta+HALO].fg;
        end
      end
    end
  end

  // The seed beats the rows above and its right neighbour strictly, the rest or equal
  function automatic logic seed_test(
      input store_tower_t [2:0] below, input store_tower_t [2:0] centre,
      input store_tower_t [2:0] above, input logic [LAYER_ET_W-1:0] threshold);
    logic [LAYER_ET_W-1:0] seed_et;
    logic pass;
    seed_et = centre[1].ecal;
    pass = (seed_et != '0) && (seed_et >= threshold) && !centre[1].spike;
    pass = pass && (seed_et > above[0].ecal) && (seed_et > above[1].ecal) &&
        (seed_et > above[2].ecal) && (seed_et > centre[2].ecal);
    pass = pass && (seed_et >= below[0].ecal) && (seed_et >= below[1].ecal) &&
        (seed_et >= below[2].ecal) && (seed_et >= centre[0].ecal);
    return pass;
  endfunction

  // Stage 2: window sums
  window_sum_t [ROWS_PER_STEP-1:0][CORE-1:0] window_s2;
  logic step_valid_s2;
  logic [2:0] step_index_s2;
  logic step_tag_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_valid_s2 <= 1'b0;
      step_index_s2 <= '0;
      step_tag_s2   <= 1'b0;
    end else begin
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
          window_s2[row][core_eta] <= window_sum(column_s1[row][core_eta+HALO-2+:5],
                                                 seed_s1[row][core_eta], fg_s1[row][core_eta]);
        end
      end
    end
  end

  function automatic window_sum_t window_sum(input column_sum_t [4:0] columns, input logic seed,
                                             input logic fg);
    window_sum_t result;
    logic [T25_W-1:0] total5x5;
    logic [T25_W-1:0] total3x3;
    result.seed = seed;
    result.fg = fg;
    result.ecal3x3 = EG_ET_W'(columns[1].ecal3) + EG_ET_W'(columns[2].ecal3) +
        EG_ET_W'(columns[3].ecal3);
    result.hcal3x3 = EG_ET_W'(columns[1].hcal3) + EG_ET_W'(columns[2].hcal3) +
        EG_ET_W'(columns[3].hcal3);
    total3x3 = T25_W'(columns[1].total3) + T25_W'(columns[2].total3) + T25_W'(columns[3].total3);
    total5x5 = T25_W'(columns[0].total5) + T25_W'(columns[1].total5) +
        T25_W'(columns[2].total5) + T25_W'(columns[3].total5) + T25_W'(columns[4].total5);
    result.ring = EG_RING_W'(total5x5 - total3x3);
    return result;
  endfunction

  // Stage 3: H/E cut and isolation
  dct_eg_cand_t [ROWS_PER_STEP-1:0][CORE-1:0] cand_s3;
  logic step_valid_s3;
  logic [2:0] step_index_s3;
  logic [RATIO_W-1:0] he_ratio_s2;
  logic [RATIO_W-1:0] iso_ratio_s2;

  assign he_ratio_s2  = cfg_all_params[step_tag_s2].eg_he_ratio;
  assign iso_ratio_s2 = cfg_all_params[step_tag_s2].eg_iso_ratio;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_valid_s3 <= 1'b0;
      step_index_s3 <= '0;
    end else begin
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
          cand_s3[row][core_eta] <=
              candidate(window_s2[row][core_eta], he_ratio_s2, iso_ratio_s2, 4'(core_eta));
        end
      end
    end
  end

  function automatic dct_eg_cand_t candidate(
      input window_sum_t sums, input logic [RATIO_W-1:0] he_ratio,
      input logic [RATIO_W-1:0] iso_ratio, input logic [3:0] core_eta);
    dct_eg_cand_t result;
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
    result.phi = '0;
    result.eta = core_eta;
    result.et = sums.ecal3x3;
    return result;
  endfunction

  // Slot collection
  dct_eg_cand_t [EG_SLOTS-1:0] slots_q;
  logic last_step_s3;
  logic first_step_s3;

  assign first_step_s3 = step_valid_s3 && (step_index_s3 == '0);
  assign last_step_s3  = step_valid_s3 && (step_index_s3 == 3'(STEPS - 1));

  always_ff @(posedge clk) begin
    if (step_valid_s3) begin
      for (int slot = 0; slot < EG_SLOTS; slot++) begin
        if (first_step_s3) begin
          slots_q[slot] <= '0;
        end
      end
      for (int step = 0; step < STEPS; step++) begin
        if (step_index_s3 == 3'(step)) begin
          for (int row = 0; row < ROWS_PER_STEP; row++) begin
            for (int core_eta = 0; core_eta < CORE; core_eta++) begin
              if (cand_s3[row][core_eta].valid) begin
                slots_q[((ROWS_PER_STEP*step+row)/2)*BLOCK_COLS+core_eta/2] <= '{
                    valid: 1'b1,
                    fg: cand_s3[row][core_eta].fg,
                    iso: cand_s3[row][core_eta].iso,
                    phi: 4'(ROWS_PER_STEP * step + row),
                    eta: cand_s3[row][core_eta].eta,
                    et: cand_s3[row][core_eta].et
                };
              end
            end
          end
        end
      end
    end
  end

  // Hand-off to the sorter
  logic output_valid_q;
  dct_eg_cand_t [EG_SLOTS-1:0] output_cands_q;
  dct_xing_t output_xing_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_valid_q <= 1'b0;
    end else begin
      output_valid_q <= last_step_s3 && xing_hold_q.valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_xing_q <= '0;
    end else if (last_step_s3) begin
      output_xing_q <= xing_hold_q;
    end
  end

  always_ff @(posedge clk) begin
    if (output_valid_q) begin
      output_cands_q <= slots_q;
    end
  end

  assign egm_srt_valid = output_valid_q;
  assign egm_srt_cands = output_valid_q ? slots_q : output_cands_q;
  assign egm_srt_xing  = output_xing_q;

endmodule
