// Tower calibration, one grid row group per cycle in phases 0 to 7.
// Each phase reads SRAM row `phase` of every CAL position, which holds the constants
// of exactly the towers of that row group, so tower i takes position i/4 and entry
// i%4. The towers wait for the table data, then take one stage for pedestal and
// gain and one for threshold and the layer sum. The bank is sampled at phase 0 and
// used for the whole crossing.
module dct_cal
  import dct_pkg::*;
#(
    parameter  int CORE = 16,
    localparam int GRID = grid_edge(CORE),
    localparam int TPC  = towers_per_cycle(CORE),
    localparam int POS  = GRID * GRID / 32
) (
    input logic clk,
    input logic rst_n,

    // Link. Only the phase of the timing is used, the crossing comes with the xing.
    /* verilator lint_off UNUSEDSIGNAL */
    input dct_timing_t              lnk_all_timing,
    /* verilator lint_on UNUSEDSIGNAL */
    input dct_raw_tower_t [TPC-1:0] lnk_cal_towers,
    input logic           [TPC-1:0] lnk_cal_bad,
    input dct_xing_t                lnk_cal_xing,
    input logic                     lnk_cal_issue,
    input logic                     cfg_cal_bank,

    // CAL table
    output dct_tbl_rd_t              cal_mem_rd,
    input  dct_tbl_rdata_t [POS-1:0] mem_cal_rdata,

    // Calibrated rows
    output dct_tower_t [        TPC-1:0] cal_all_row,
    output logic                         cal_all_row_valid,
    output logic       [ROW_GROUP_W-1:0] cal_all_row_index,
    output dct_xing_t                    cal_all_xing
);

  if (CORE != 8 && CORE != 16) begin : g_core_error
    $error("dct_cal: CORE must be 8 or 16");
  end

  localparam int DELAY = MEM_RD_LATENCY;

  // Entry of one tower in a CAL row
  typedef struct packed {
    logic [THR_W-1:0]  hcal_threshold;
    logic [GAIN_W-1:0] hcal_gain;
    logic [PED_W-1:0]  hcal_pedestal;
    logic [THR_W-1:0]  ecal_threshold;
    logic [GAIN_W-1:0] ecal_gain;
    logic [PED_W-1:0]  ecal_pedestal;
  } cal_entry_t;

  typedef struct packed {
    dct_raw_tower_t raw;
    logic bad;
  } tower_in_t;

  // Bank tag and read port
  logic                        valid_s0;
  logic      [ROW_GROUP_W-1:0] index_s0;
  dct_xing_t                   xing_s0_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xing_s0_q <= '0;
    end else if (lnk_all_timing.phase == '0) begin
      xing_s0_q <= lnk_cal_xing;
      xing_s0_q.bank <= cfg_cal_bank;
      xing_s0_q.mem_ue <= 1'b0;
    end
  end

  // The read request is registered from the phase of the cycle before. This is a
  // timing cut between units: without it the link timing, this unit and the table
  // memory's port arbitration and write-back control made one path. The bank comes
  // straight from the flop in dct_cfg for the same reason. It cannot change between
  // phase 0 and phase 7, so every read of the crossing uses the crossing's tag.
  logic                   read_en_next;
  logic                   read_en_q;
  logic [ROW_GROUP_W-1:0] read_row_q;

  assign read_en_next = lnk_cal_issue
      || (lnk_cal_xing.valid && lnk_all_timing.phase < PHASE_W'(DATA_PHASES - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_en_q  <= 1'b0;
      read_row_q <= '0;
    end else if (read_en_next || read_en_q) begin
      read_en_q  <= read_en_next;
      read_row_q <= lnk_cal_issue ? '0 : ROW_GROUP_W'(lnk_all_timing.phase + 1'b1);
    end
  end

  assign valid_s0 = read_en_q;
  assign index_s0 = read_row_q;

  assign cal_mem_rd.en = read_en_q;
  assign cal_mem_rd.bank = cfg_cal_bank;
  assign cal_mem_rd.row = TABLE_ROW_ADDR_W'(read_row_q);

  // Towers wait for the table data
  logic      [DELAY-1:0]                  valid_pipe_q;
  logic      [DELAY-1:0][ROW_GROUP_W-1:0] index_pipe_q;
  tower_in_t [DELAY-1:0][        TPC-1:0] tower_pipe_q;
  tower_in_t [  TPC-1:0]                  tower_s0;

  for (genvar index = 0; index < TPC; index++) begin : g_tower_in
    assign tower_s0[index].raw = lnk_cal_towers[index];
    assign tower_s0[index].bad = lnk_cal_bad[index];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe_q <= '0;
    end else if (valid_s0 || |valid_pipe_q) begin
      valid_pipe_q <= {valid_pipe_q[DELAY-2:0], valid_s0};
    end
  end

  for (genvar stage = 0; stage < DELAY; stage++) begin : g_delay
    if (stage == 0) begin : g_first
      always_ff @(posedge clk) begin
        if (valid_s0) begin
          index_pipe_q[stage] <= index_s0;
          tower_pipe_q[stage] <= tower_s0;
        end
      end
    end else begin : g_next
      always_ff @(posedge clk) begin
        if (valid_pipe_q[stage-1]) begin
          index_pipe_q[stage] <= index_pipe_q[stage-1];
          tower_pipe_q[stage] <= tower_pipe_q[stage-1];
        end
      end
    end
  end

  // Table data of the row group
  logic                                                 valid_r0;
  logic       [ROW_GROUP_W-1:0]                         index_r0;
  tower_in_t  [        TPC-1:0]                         tower_r0;
  logic       [        POS-1:0]                         row_ue_r0;
  cal_entry_t [        POS-1:0][CAL_TOWERS_PER_ROW-1:0] entry_r0;

  assign valid_r0 = valid_pipe_q[DELAY-1];
  assign index_r0 = index_pipe_q[DELAY-1];
  assign tower_r0 = tower_pipe_q[DELAY-1];

  // A row that did not come back is treated as uncorrectable, never used
  for (genvar position = 0; position < POS; position++) begin : g_position
    assign row_ue_r0[position] = !mem_cal_rdata[position].valid || mem_cal_rdata[position].ue;
    assign entry_r0[position]  = mem_cal_rdata[position].data[CAL_TOWERS_PER_ROW*CAL_TOWER_W-1:0];
  end

  logic                               valid_r1;
  logic [ROW_GROUP_W-1:0]             index_r1;
  logic [        POS-1:0]             row_ue_r1;
  logic [        TPC-1:0][FLAG_W-1:0] flags_r1;
  logic [        TPC-1:0]             bad_r1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_r1 <= 1'b0;
    end else if (valid_r0 || valid_r1) begin
      valid_r1 <= valid_r0;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_r0) begin
      index_r1  <= index_r0;
      row_ue_r1 <= row_ue_r0;
      for (int index = 0; index < TPC; index++) begin
        flags_r1[index] <= tower_r0[index].raw.flags;
        bad_r1[index]   <= tower_r0[index].bad;
      end
    end
  end

  // Layers and tower sum
  dct_tower_t [TPC-1:0] row_r1;

  for (genvar index = 0; index < TPC; index++) begin : g_tower
    localparam int Position = index / CAL_TOWERS_PER_ROW;
    localparam int Entry = index % CAL_TOWERS_PER_ROW;

    cal_entry_t                  entry;
    logic       [LAYER_ET_W-1:0] ecal_r1;
    logic       [LAYER_ET_W-1:0] hcal_r1;
    logic                        row_ue;

    assign entry = entry_r0[Position][Entry];

    dct_cal_layer u_ecal (
        .clk                   (clk),
        .cal_layer_valid_s0    (valid_r0),
        .cal_layer_raw_s0      (tower_r0[index].raw.ecal),
        .cal_layer_pedestal_s0 (entry.ecal_pedestal),
        .cal_layer_gain_s0     (entry.ecal_gain),
        .cal_layer_threshold_s0(entry.ecal_threshold),
        .layer_cal_et_s1       (ecal_r1)
    );

    dct_cal_layer u_hcal (
        .clk                   (clk),
        .cal_layer_valid_s0    (valid_r0),
        .cal_layer_raw_s0      (tower_r0[index].raw.hcal),
        .cal_layer_pedestal_s0 (entry.hcal_pedestal),
        .cal_layer_gain_s0     (entry.hcal_gain),
        .cal_layer_threshold_s0(entry.hcal_threshold),
        .layer_cal_et_s1       (hcal_r1)
    );

    // An uncorrectable row zeroes its towers and marks them masked
    assign row_ue = row_ue_r1[Position];

    assign row_r1[index].masked = bad_r1[index] || row_ue;
    assign row_r1[index].flags = row_ue ? '0 : flags_r1[index];
    assign row_r1[index].total = row_ue ? '0 : TOWER_ET_W'(ecal_r1) + TOWER_ET_W'(hcal_r1);
    assign row_r1[index].hcal = row_ue ? '0 : hcal_r1;
    assign row_r1[index].ecal = row_ue ? '0 : ecal_r1;
  end

  // Output, with MEM_UE collected over the row groups
  dct_tower_t [        TPC-1:0] row_q;
  logic                         row_valid_q;
  logic       [ROW_GROUP_W-1:0] row_index_q;
  dct_xing_t                    xing_q;
  logic                         first_group_r1;
  logic                         row_group_ue_r1;

  assign first_group_r1  = index_r1 == '0;
  assign row_group_ue_r1 = |row_ue_r1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid_q <= 1'b0;
      row_index_q <= '0;
      xing_q <= '0;
    end else if (valid_r1 || row_valid_q) begin
      row_valid_q <= valid_r1;
      if (valid_r1) begin
        row_index_q <= index_r1;
        if (first_group_r1) begin
          xing_q <= xing_s0_q;
        end
        xing_q.mem_ue <= row_group_ue_r1 || (!first_group_r1 && xing_q.mem_ue);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_r1) begin
      row_q <= row_r1;
    end
  end

  assign cal_all_row = row_q;
  assign cal_all_row_valid = row_valid_q;
  assign cal_all_row_index = row_index_q;
  assign cal_all_xing = xing_q;

endmodule
