// Energy sums. The MET path adds the core towers over the tower threshold row by row
// as the row groups arrive, weights each row sum with the cosine and sine of its ring
// row and accumulates the vector over the eight groups, then runs its CORDIC. ET, MET
// and phi wait in a fixed delay until the jets of the same crossing arrive, which the
// schedule puts a fixed number of cycles later. The MHT path takes them with the jets
// and sends all sums out together from the second CORDIC.
module dct_sum
  import dct_pkg::*;
  import dct_trig_pkg::*;
#(
    parameter  int CORE      = 16,
    localparam int GRID      = grid_edge(CORE),
    localparam int TPC       = towers_per_cycle(CORE),
    localparam int JET_SLOTS = CORE * CORE / 16
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  dct_tower_t  [        TPC-1:0] cal_all_row,
    input  logic                          cal_all_row_valid,
    input  logic        [ROW_GROUP_W-1:0] cal_all_row_index,
    input  dct_xing_t                     cal_all_xing,
    input  dct_jet_t    [  JET_SLOTS-1:0] jet_all_jets,
    input  logic                          jet_all_valid,
    input  dct_xing_t                     jet_all_xing,
    input  dct_params_t [      BANKS-1:0] cfg_all_params,
    output dct_sums_t                     sum_out_sums,
    output logic                          sum_out_valid,
    output dct_xing_t                     sum_out_xing
);

  localparam int ROWS_PER_GROUP = rows_per_group(CORE);
  localparam int PART_TOWERS = 4;
  localparam int PARTS = CORE / PART_TOWERS;
  localparam int PART_W = TOWER_ET_W + $clog2(PART_TOWERS);
  localparam int ROW_SUM_W = TOWER_ET_W + $clog2(CORE);
  localparam int GRID_ROW_W = $clog2(GRID_MAX);
  localparam int PRODUCT_W = JET_ET_W + TRIG_W;
  localparam int VECTOR_W = JET_ET_W + TRIG_W + $clog2(CORE);
  localparam int JET_PARTS = (JET_SLOTS + 3) / 4;
  localparam int HALF_RING = PHI_RING_ROWS / 2;

  // Crossing schedule in cycles after P0
  localparam int MET_STAGES = 5;
  localparam int MHT_STAGES = 4;
  localparam int CORDIC_LATENCY = 11;
  localparam int MET_READY = CAL_ROW_DELAY + ROW_GROUPS - 1 + MET_STAGES + CORDIC_LATENCY;
  localparam int JET_READY = jet_done(CORE);

  // The MET result waits in registers that each hold it for one crossing, and the
  // jets take it from the last one.
  localparam int MET_JET_SKEW = JET_READY - MET_READY;
  localparam int MET_HOLDS = (MET_JET_SKEW - 1) / PHASES + 1;

  if (MET_JET_SKEW < 1) begin : g_schedule_error
    $error("dct_sum: the MET result must be ready before the jets");
  end

  if (MHT_STAGES + CORDIC_LATENCY != SUM_JET_DELAY) begin : g_latency_error
    $error("dct_sum: the MHT path must take SUM_JET_DELAY cycles");
  end

  typedef logic [PHI_OFFSET_W-1:0] ring_row_t;
  typedef logic signed [TRIG_W-1:0] trig_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [VECTOR_W-1:0] vector_t;

  // Ring row g = (PHI_OFFSET + r) mod 80, moved on by half a turn. The tables are then
  // read as -cos and -sin, which the missing energy vector needs, with no negation.
  function automatic ring_row_t opposite_ring_row(input ring_row_t offset,
                                                  input logic [CORE_PHI_W-1:0] row);
    logic [PHI_OFFSET_W:0] sum;
    ring_row_t ring_row;
    sum = {1'b0, offset} + (PHI_OFFSET_W + 1)'(row);
    ring_row = (sum >= (PHI_OFFSET_W + 1)'(PHI_RING_ROWS)) ?
        PHI_OFFSET_W'(sum - (PHI_OFFSET_W + 1)'(PHI_RING_ROWS)) : PHI_OFFSET_W'(sum);
    return (ring_row >= PHI_OFFSET_W'(HALF_RING)) ? ring_row - PHI_OFFSET_W'(HALF_RING) :
        ring_row + PHI_OFFSET_W'(HALF_RING);
  endfunction

  // MET result waiting for the jets of its crossing
  typedef struct packed {
    logic [SUM_W-1:0] et;
    logic [SUM_W-1:0] met;
    logic [PHI_BIN_W-1:0] met_phi;
  } met_result_t;

  typedef struct packed {
    dct_xing_t   xing;
    met_result_t met;
  } jet_tag_t;

  typedef struct packed {
    jet_tag_t jet;
    logic [SUM_W-1:0] ht;
  } mht_tag_t;

  // MET path

  logic [TOWER_ET_W-1:0] row_threshold;
  ring_row_t row_offset;
  assign row_threshold = cfg_all_params[cal_all_xing.bank].sum_tower_thr;
  assign row_offset = cfg_all_params[cal_all_xing.bank].phi_offset;

  // Only the bank of the row sideband is needed here
  logic unused_row_xing;
  assign unused_row_xing = ^{cal_all_xing.valid, cal_all_xing.bcn, cal_all_xing.bc0,
                             cal_all_xing.orbit, cal_all_xing.lane_bad, cal_all_xing.mem_ue,
                             cal_all_xing.playback};

  // Stage 1: threshold and partial row sums
  logic                                                  sum_met_valid_s1;
  logic      [   ROW_GROUP_W-1:0]                        sum_met_index_s1;
  logic      [ROWS_PER_GROUP-1:0]                        sum_met_core_s1;
  ring_row_t [ROWS_PER_GROUP-1:0]                        sum_met_ring_s1;
  logic      [ROWS_PER_GROUP-1:0][PARTS-1:0][PART_W-1:0] sum_met_part_s1;

  logic      [ROWS_PER_GROUP-1:0]                        row_core;
  ring_row_t [ROWS_PER_GROUP-1:0]                        row_ring;
  logic      [ROWS_PER_GROUP-1:0][PARTS-1:0][PART_W-1:0] row_part;

  always_comb begin
    for (int row = 0; row < ROWS_PER_GROUP; row++) begin
      logic [GRID_ROW_W-1:0] grid_row;
      logic [CORE_PHI_W-1:0] core_row;
      grid_row = GRID_ROW_W'(ROWS_PER_GROUP) * GRID_ROW_W'(cal_all_row_index) + GRID_ROW_W'(row);
      core_row = CORE_PHI_W'(grid_row - GRID_ROW_W'(HALO));
      row_core[row] = (grid_row >= GRID_ROW_W'(HALO)) && (grid_row < GRID_ROW_W'(HALO + CORE));
      row_ring[row] = opposite_ring_row(row_offset, core_row);
      for (int part = 0; part < PARTS; part++) begin
        row_part[row][part] = '0;
        for (int tower = 0; tower < PART_TOWERS; tower++) begin
          logic [TOWER_ET_W-1:0] tower_et;
          tower_et = cal_all_row[row*GRID+HALO+part*PART_TOWERS+tower].total;
          if (tower_et >= row_threshold) begin
            row_part[row][part] += PART_W'(tower_et);
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_met_valid_s1 <= 1'b0;
    end else if (cal_all_row_valid || sum_met_valid_s1) begin
      sum_met_valid_s1 <= cal_all_row_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (cal_all_row_valid) begin
      sum_met_index_s1 <= cal_all_row_index;
      sum_met_core_s1  <= row_core;
      sum_met_ring_s1  <= row_ring;
      sum_met_part_s1  <= row_part;
    end
  end

  // Stage 2: row sums and table lookup
  logic                                      sum_met_valid_s2;
  logic  [   ROW_GROUP_W-1:0]                sum_met_index_s2;
  logic  [ROWS_PER_GROUP-1:0][ROW_SUM_W-1:0] sum_met_row_s2;
  trig_t [ROWS_PER_GROUP-1:0]                sum_met_cos_s2;
  trig_t [ROWS_PER_GROUP-1:0]                sum_met_sin_s2;

  logic  [ROWS_PER_GROUP-1:0][ROW_SUM_W-1:0] row_sum;
  trig_t [ROWS_PER_GROUP-1:0]                row_cos;
  trig_t [ROWS_PER_GROUP-1:0]                row_sin;

  always_comb begin
    for (int row = 0; row < ROWS_PER_GROUP; row++) begin
      row_sum[row] = '0;
      for (int part = 0; part < PARTS; part++) begin
        row_sum[row] += ROW_SUM_W'(sum_met_part_s1[row][part]);
      end
      if (!sum_met_core_s1[row]) begin
        row_sum[row] = '0;
      end
      row_cos[row] = ring_cos(sum_met_ring_s1[row]);
      row_sin[row] = ring_sin(sum_met_ring_s1[row]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_met_valid_s2 <= 1'b0;
    end else if (sum_met_valid_s1 || sum_met_valid_s2) begin
      sum_met_valid_s2 <= sum_met_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (sum_met_valid_s1) begin
      sum_met_index_s2 <= sum_met_index_s1;
      sum_met_row_s2   <= row_sum;
      sum_met_cos_s2   <= row_cos;
      sum_met_sin_s2   <= row_sin;
    end
  end

  // Stage 3: row products
  logic                                         sum_met_valid_s3;
  logic     [   ROW_GROUP_W-1:0]                sum_met_index_s3;
  logic     [ROWS_PER_GROUP-1:0][ROW_SUM_W-1:0] sum_met_row_s3;
  product_t [ROWS_PER_GROUP-1:0]                sum_met_x_s3;
  product_t [ROWS_PER_GROUP-1:0]                sum_met_y_s3;

  product_t [ROWS_PER_GROUP-1:0]                row_x;
  product_t [ROWS_PER_GROUP-1:0]                row_y;

  always_comb begin
    for (int row = 0; row < ROWS_PER_GROUP; row++) begin
      row_x[row] = PRODUCT_W'(sum_met_row_s2[row]) * PRODUCT_W'(sum_met_cos_s2[row]);
      row_y[row] = PRODUCT_W'(sum_met_row_s2[row]) * PRODUCT_W'(sum_met_sin_s2[row]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_met_valid_s3 <= 1'b0;
    end else if (sum_met_valid_s2 || sum_met_valid_s3) begin
      sum_met_valid_s3 <= sum_met_valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (sum_met_valid_s2) begin
      sum_met_index_s3 <= sum_met_index_s2;
      sum_met_row_s3 <= sum_met_row_s2;
      sum_met_x_s3 <= row_x;
      sum_met_y_s3 <= row_y;
    end
  end

  // Stage 4: group sums
  logic                      sum_met_valid_s4;
  logic    [ROW_GROUP_W-1:0] sum_met_index_s4;
  logic    [      SUM_W-1:0] sum_met_et_s4;
  vector_t                   sum_met_x_s4;
  vector_t                   sum_met_y_s4;

  logic    [      SUM_W-1:0] group_et;
  vector_t                   group_x;
  vector_t                   group_y;

  always_comb begin
    group_et = '0;
    group_x  = '0;
    group_y  = '0;
    for (int row = 0; row < ROWS_PER_GROUP; row++) begin
      group_et += SUM_W'(sum_met_row_s3[row]);
      group_x += VECTOR_W'(sum_met_x_s3[row]);
      group_y += VECTOR_W'(sum_met_y_s3[row]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_met_valid_s4 <= 1'b0;
    end else if (sum_met_valid_s3 || sum_met_valid_s4) begin
      sum_met_valid_s4 <= sum_met_valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (sum_met_valid_s3) begin
      sum_met_index_s4 <= sum_met_index_s3;
      sum_met_et_s4 <= group_et;
      sum_met_x_s4 <= group_x;
      sum_met_y_s4 <= group_y;
    end
  end

  // Stage 5: crossing accumulators. The core ET is at most 256 * 2046, so the
  // 20-bit ET sum cannot overflow.
  logic                sum_cordic_valid_s5;
  logic    [SUM_W-1:0] sum_met_et_s5;
  vector_t             sum_met_x_s5;
  vector_t             sum_met_y_s5;

  logic                group_first;
  assign group_first = (sum_met_index_s4 == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_cordic_valid_s5 <= 1'b0;
    end else if (sum_met_valid_s4 || sum_cordic_valid_s5) begin
      sum_cordic_valid_s5 <= sum_met_valid_s4 && (sum_met_index_s4 == LAST_ROW_GROUP);
    end
  end

  always_ff @(posedge clk) begin
    if (sum_met_valid_s4) begin
      sum_met_et_s5 <= (group_first ? '0 : sum_met_et_s5) + sum_met_et_s4;
      sum_met_x_s5  <= (group_first ? '0 : sum_met_x_s5) + sum_met_x_s4;
      sum_met_y_s5  <= (group_first ? '0 : sum_met_y_s5) + sum_met_y_s4;
    end
  end

  // MET CORDIC
  logic                 cordic_sum_met_valid;
  logic [    SUM_W-1:0] cordic_sum_met;
  logic [PHI_BIN_W-1:0] cordic_sum_met_phi;
  logic [    SUM_W-1:0] cordic_sum_met_et;

  dct_cordic #(
      .IN_W (VECTOR_W),
      .TAG_W(SUM_W)
  ) u_cordic_met (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .sum_cordic_valid_s0     (sum_cordic_valid_s5),
      .sum_cordic_x_s0         (sum_met_x_s5),
      .sum_cordic_y_s0         (sum_met_y_s5),
      .sum_cordic_tag_s0       (sum_met_et_s5),
      .cordic_sum_valid_s11    (cordic_sum_met_valid),
      .cordic_sum_magnitude_s11(cordic_sum_met),
      .cordic_sum_bin_s11      (cordic_sum_met_phi),
      .cordic_sum_tag_s11      (cordic_sum_met_et)
  );

  // Fixed delay to the MHT path
  met_result_t                 met_result;
  met_result_t [MET_HOLDS-1:0] sum_sum_met_hold;

  always_comb begin
    met_result.et = cordic_sum_met_et;
    met_result.met = cordic_sum_met;
    met_result.met_phi = cordic_sum_met_phi;
  end

  always_ff @(posedge clk) begin
    if (cordic_sum_met_valid) begin
      sum_sum_met_hold[0] <= met_result;
    end
  end

  if (MET_HOLDS > 1) begin : g_hold
    localparam int DONE_PIPE = PHASES * (MET_HOLDS - 1);

    logic [DONE_PIPE-1:0] sum_sum_done_pipe;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sum_sum_done_pipe <= '0;
      end else if (cordic_sum_met_valid || (sum_sum_done_pipe != '0)) begin
        sum_sum_done_pipe <= {sum_sum_done_pipe[DONE_PIPE-2:0], cordic_sum_met_valid};
      end
    end

    for (genvar hold = 1; hold < MET_HOLDS; hold++) begin : g_stage
      always_ff @(posedge clk) begin
        if (sum_sum_done_pipe[PHASES*hold-1]) begin
          sum_sum_met_hold[hold] <= sum_sum_met_hold[hold-1];
        end
      end
    end
  end

  // MHT path

  logic [JET_ET_W-1:0] jet_threshold;
  ring_row_t jet_offset;
  assign jet_threshold = cfg_all_params[jet_all_xing.bank].ht_thr;
  assign jet_offset = cfg_all_params[jet_all_xing.bank].phi_offset;

  // Stage 1: HT threshold, table lookup and the MET result of the crossing
  logic                                      sum_mht_valid_s1;
  dct_xing_t                                 sum_mht_xing_s1;
  met_result_t                               sum_mht_met_s1;
  logic        [JET_SLOTS-1:0][JET_ET_W-1:0] sum_mht_et_s1;
  trig_t       [JET_SLOTS-1:0]               sum_mht_cos_s1;
  trig_t       [JET_SLOTS-1:0]               sum_mht_sin_s1;

  logic        [JET_SLOTS-1:0][JET_ET_W-1:0] jet_et;
  trig_t       [JET_SLOTS-1:0]               jet_cos;
  trig_t       [JET_SLOTS-1:0]               jet_sin;

  always_comb begin
    for (int slot = 0; slot < JET_SLOTS; slot++) begin
      ring_row_t ring_row;
      ring_row = opposite_ring_row(jet_offset, jet_all_jets[slot].phi);
      jet_cos[slot] = ring_cos(ring_row);
      jet_sin[slot] = ring_sin(ring_row);
      if (jet_all_jets[slot].valid && (jet_all_jets[slot].et >= jet_threshold)) begin
        jet_et[slot] = jet_all_jets[slot].et;
      end else begin
        jet_et[slot] = '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_mht_valid_s1 <= 1'b0;
    end else if (jet_all_valid || sum_mht_valid_s1) begin
      sum_mht_valid_s1 <= jet_all_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (jet_all_valid) begin
      sum_mht_xing_s1 <= jet_all_xing;
      sum_mht_met_s1  <= sum_sum_met_hold[MET_HOLDS-1];
      sum_mht_et_s1   <= jet_et;
      sum_mht_cos_s1  <= jet_cos;
      sum_mht_sin_s1  <= jet_sin;
    end
  end

  // Stage 2: jet products
  logic                                   sum_mht_valid_s2;
  jet_tag_t                               sum_mht_tag_s2;
  logic     [JET_SLOTS-1:0][JET_ET_W-1:0] sum_mht_et_s2;
  product_t [JET_SLOTS-1:0]               sum_mht_x_s2;
  product_t [JET_SLOTS-1:0]               sum_mht_y_s2;

  product_t [JET_SLOTS-1:0]               jet_x;
  product_t [JET_SLOTS-1:0]               jet_y;

  always_comb begin
    for (int slot = 0; slot < JET_SLOTS; slot++) begin
      jet_x[slot] = PRODUCT_W'(sum_mht_et_s1[slot]) * PRODUCT_W'(sum_mht_cos_s1[slot]);
      jet_y[slot] = PRODUCT_W'(sum_mht_et_s1[slot]) * PRODUCT_W'(sum_mht_sin_s1[slot]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_mht_valid_s2 <= 1'b0;
    end else if (sum_mht_valid_s1 || sum_mht_valid_s2) begin
      sum_mht_valid_s2 <= sum_mht_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (sum_mht_valid_s1) begin
      sum_mht_tag_s2.xing <= sum_mht_xing_s1;
      sum_mht_tag_s2.met <= sum_mht_met_s1;
      sum_mht_et_s2 <= sum_mht_et_s1;
      sum_mht_x_s2 <= jet_x;
      sum_mht_y_s2 <= jet_y;
    end
  end

  // Stage 3: partial sums of four jets
  logic                                sum_mht_valid_s3;
  jet_tag_t                            sum_mht_tag_s3;
  logic     [JET_PARTS-1:0][SUM_W-1:0] sum_mht_ht_s3;
  vector_t  [JET_PARTS-1:0]            sum_mht_x_s3;
  vector_t  [JET_PARTS-1:0]            sum_mht_y_s3;

  logic     [JET_PARTS-1:0][SUM_W-1:0] part_ht;
  vector_t  [JET_PARTS-1:0]            part_x;
  vector_t  [JET_PARTS-1:0]            part_y;

  always_comb begin
    for (int part = 0; part < JET_PARTS; part++) begin
      part_ht[part] = '0;
      part_x[part]  = '0;
      part_y[part]  = '0;
      for (int slot = 4 * part; slot < 4 * part + 4 && slot < JET_SLOTS; slot++) begin
        part_ht[part] += SUM_W'(sum_mht_et_s2[slot]);
        part_x[part] += VECTOR_W'(sum_mht_x_s2[slot]);
        part_y[part] += VECTOR_W'(sum_mht_y_s2[slot]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_mht_valid_s3 <= 1'b0;
    end else if (sum_mht_valid_s2 || sum_mht_valid_s3) begin
      sum_mht_valid_s3 <= sum_mht_valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (sum_mht_valid_s2) begin
      sum_mht_tag_s3 <= sum_mht_tag_s2;
      sum_mht_ht_s3  <= part_ht;
      sum_mht_x_s3   <= part_x;
      sum_mht_y_s3   <= part_y;
    end
  end

  // Stage 4: HT and the MHT vector. Sixteen jets of at most 65535 stay under 2^20,
  // so HT cannot overflow.
  logic                 sum_cordic_valid_s4;
  mht_tag_t             sum_cordic_tag_s4;
  vector_t              sum_cordic_x_s4;
  vector_t              sum_cordic_y_s4;

  logic     [SUM_W-1:0] total_ht;
  vector_t              total_x;
  vector_t              total_y;

  always_comb begin
    total_ht = '0;
    total_x  = '0;
    total_y  = '0;
    for (int part = 0; part < JET_PARTS; part++) begin
      total_ht += sum_mht_ht_s3[part];
      total_x += sum_mht_x_s3[part];
      total_y += sum_mht_y_s3[part];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_cordic_valid_s4 <= 1'b0;
    end else if (sum_mht_valid_s3 || sum_cordic_valid_s4) begin
      sum_cordic_valid_s4 <= sum_mht_valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (sum_mht_valid_s3) begin
      sum_cordic_tag_s4.jet <= sum_mht_tag_s3;
      sum_cordic_tag_s4.ht <= total_ht;
      sum_cordic_x_s4 <= total_x;
      sum_cordic_y_s4 <= total_y;
    end
  end

  // MHT CORDIC, whose output registers hold the result until the next crossing
  logic     [    SUM_W-1:0] cordic_sum_mht;
  logic     [PHI_BIN_W-1:0] cordic_sum_mht_phi;
  mht_tag_t                 cordic_sum_mht_tag;

  dct_cordic #(
      .IN_W (VECTOR_W),
      .TAG_W($bits(mht_tag_t))
  ) u_cordic_mht (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .sum_cordic_valid_s0     (sum_cordic_valid_s4),
      .sum_cordic_x_s0         (sum_cordic_x_s4),
      .sum_cordic_y_s0         (sum_cordic_y_s4),
      .sum_cordic_tag_s0       (sum_cordic_tag_s4),
      .cordic_sum_valid_s11    (sum_out_valid),
      .cordic_sum_magnitude_s11(cordic_sum_mht),
      .cordic_sum_bin_s11      (cordic_sum_mht_phi),
      .cordic_sum_tag_s11      (cordic_sum_mht_tag)
  );

  always_comb begin
    sum_out_sums.et = cordic_sum_mht_tag.jet.met.et;
    sum_out_sums.ht = cordic_sum_mht_tag.ht;
    sum_out_sums.met = cordic_sum_mht_tag.jet.met.met;
    sum_out_sums.met_phi = cordic_sum_mht_tag.jet.met.met_phi;
    sum_out_sums.mht = cordic_sum_mht;
    sum_out_sums.mht_phi = cordic_sum_mht_phi;
  end

  assign sum_out_xing = cordic_sum_mht_tag.jet.xing;

endmodule
