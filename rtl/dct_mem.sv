// Protected table memory: one slice per SRAM position (POS for CAL, two for
// JET) and the shared maintenance engine. The datapath reads the bank named by
// its crossing tag in phases 0 to 7 and gets corrected rows a fixed
// MEM_RD_LATENCY later. Phase 8 gives every slice one maintenance access, and
// the engine uses the other bank in phases 0 to 7 for configuration requests.
module dct_mem
  import dct_pkg::*;
  import dct_mem_pkg::*;
#(
    parameter  int CORE = 16,
    localparam int GRID = grid_edge(CORE),
    localparam int POS  = GRID * GRID / 32
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  dct_timing_t                         lnk_all_timing,
    input  dct_tbl_rd_t                         cal_mem_rd,
    output dct_tbl_rdata_t  [          POS-1:0] mem_cal_rdata,
    input  dct_tbl_rd_t     [JET_POSITIONS-1:0] jet_mem_rd,
    output dct_tbl_rdata_t  [JET_POSITIONS-1:0] mem_jet_rdata,
    input  dct_tbl_req_t                        cfg_mem_req,
    output dct_tbl_rsp_t                        mem_cfg_rsp,
    output dct_walk_rsp_t                       mem_cfg_walk,
    output logic                                mem_cfg_scrub_ue,
    output logic                                mem_cfg_scrub_ue_bank,
    output logic                                mem_all_clear_done,
    output dct_mem_counts_t                     mem_mon_event,
    output dct_mem_mon_t                        mem_mon_counts
);

  localparam int Slices = POS + JET_POSITIONS;

  if (Slices + 1 > EVENT_SOURCES_MAX) begin : g_event_width_error
    $error("dct_mem: more event sources than the event counts are sized for");
  end
  localparam int AddrW = TABLE_ROW_ADDR_W;
  localparam int CalSramRows = DATA_PHASES;
  localparam int JetSramRows = CORE * 4;

  if (CORE != 8 && CORE != 16) begin : g_core_error
    $error("dct_mem: CORE must be 8 or 16");
  end

  // Phase 8 start. The timing can hold phase 8 for extra cycles at lock, and
  // only the first of them starts an access.
  logic phase8_s0;
  logic timing_unused;
  logic phase8_seen;
  logic maint_start_s0;
  logic data_phase_s0;

  // The phase runs from the end of the clear whether or not the block is locked.
  assign timing_unused = ^{lnk_all_timing.running, lnk_all_timing.bcn, lnk_all_timing.orbit};
  assign phase8_s0 = lnk_all_timing.phase == MAINT_PHASE;
  assign maint_start_s0 = mem_all_clear_done && phase8_s0 && !phase8_seen;
  assign data_phase_s0 = lnk_all_timing.phase < PHASE_W'(DATA_PHASES);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase8_seen <= 1'b0;
    end else if (phase8_s0 != phase8_seen) begin
      phase8_seen <= phase8_s0;
    end
  end

  // Banks the datapath reads in this cycle
  logic [        BANKS-1:0]            cal_busy_s0;
  logic [JET_POSITIONS-1:0][BANKS-1:0] jet_busy_s0;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_busy
    assign cal_busy_s0[bank] = cal_mem_rd.en && cal_mem_rd.bank == bank;
    for (genvar position = 0; position < JET_POSITIONS; position++) begin : g_jet_busy
      assign jet_busy_s0[position][bank] = jet_mem_rd[position].en
          && jet_mem_rd[position].bank == bank;
    end
  end

  // Engine and slice connections
  logic           [    Slices-1:0][     BANKS-1:0] maint_slice_en_s0;
  logic                                            maint_slice_we_s0;
  logic           [     AddrW-1:0]                 maint_slice_row_s0;
  logic           [     ROW_W-1:0]                 maint_slice_wdata_s0;
  logic           [    Slices-1:0]                 maint_slice_apb_valid;
  logic                                            maint_slice_apb_bank;
  logic           [     AddrW-1:0]                 maint_slice_apb_row;
  logic           [           2:0]                 maint_slice_apb_word;
  logic           [    Slices-1:0]                 slice_maint_apb_taken_s0;
  logic           [    Slices-1:0]                 slice_maint_apb_done_s4;
  logic           [    Slices-1:0]                 slice_maint_apb_ue_s4;
  logic           [    Slices-1:0][APB_DATA_W-1:0] slice_maint_apb_rdata_s4;
  logic           [    Slices-1:0][     ROW_W-1:0] slice_maint_row_s1;
  dct_tbl_rd_t    [    Slices-1:0]                 mem_slice_rd_s0;
  dct_tbl_rdata_t [    Slices-1:0]                 slice_mem_rdata_s4;
  dct_mem_event_t [    Slices-1:0]                 slice_mem_event_s4;
  logic           [    Slices-1:0]                 slice_mem_scrub_ue_s4;
  dct_mem_event_t                                  maint_mem_event_s4;

  // OR of the slice outputs, each zero unless that slice serves the engine
  logic                                            apb_taken_s0;
  logic                                            apb_done_s4;
  logic                                            apb_ue_s4;
  logic           [APB_DATA_W-1:0]                 apb_rdata_s4;
  logic           [     ROW_W-1:0]                 maint_row_s1;

  always_comb begin
    apb_taken_s0 = |slice_maint_apb_taken_s0;
    apb_done_s4  = |slice_maint_apb_done_s4;
    apb_ue_s4    = |slice_maint_apb_ue_s4;
    apb_rdata_s4 = '0;
    maint_row_s1 = '0;
    for (int slice = 0; slice < Slices; slice++) begin
      apb_rdata_s4 = apb_rdata_s4 | slice_maint_apb_rdata_s4[slice];
      maint_row_s1 = maint_row_s1 | slice_maint_row_s1[slice];
    end
  end

  // Datapath read ports
  for (genvar slice = 0; slice < POS; slice++) begin : g_cal_rd
    assign mem_slice_rd_s0[slice] = cal_mem_rd;
    assign mem_cal_rdata[slice]   = slice_mem_rdata_s4[slice];
  end

  for (genvar position = 0; position < JET_POSITIONS; position++) begin : g_jet_rd
    assign mem_slice_rd_s0[POS+position] = jet_mem_rd[position];
    assign mem_jet_rdata[position] = slice_mem_rdata_s4[POS+position];
  end

  // Slices
  for (genvar slice = 0; slice < POS; slice++) begin : g_cal
    dct_mem_slice #(
        .ROWS     (CalSramRows),
        .SRAM_ID_A(SRAM_ID_CAL_A + slice),
        .SRAM_ID_B(SRAM_ID_CAL_B + slice),
        .TABLE_JET(1'b0)
    ) u_slice (
        .clk                     (clk),
        .rst_n                   (rst_n),
        .mem_slice_maint_start_s0(maint_start_s0),
        .mem_slice_rd_s0         (mem_slice_rd_s0[slice]),
        .maint_slice_en_s0       (maint_slice_en_s0[slice]),
        .maint_slice_we_s0       (maint_slice_we_s0),
        .maint_slice_row_s0      (maint_slice_row_s0),
        .maint_slice_wdata_s0    (maint_slice_wdata_s0),
        .maint_slice_apb_valid   (maint_slice_apb_valid[slice]),
        .maint_slice_apb_bank    (maint_slice_apb_bank),
        .maint_slice_apb_row     (maint_slice_apb_row),
        .maint_slice_apb_word    (maint_slice_apb_word),
        .slice_maint_apb_taken_s0(slice_maint_apb_taken_s0[slice]),
        .slice_maint_apb_done_s4 (slice_maint_apb_done_s4[slice]),
        .slice_maint_apb_ue_s4   (slice_maint_apb_ue_s4[slice]),
        .slice_maint_apb_rdata_s4(slice_maint_apb_rdata_s4[slice]),
        .slice_maint_row_s1      (slice_maint_row_s1[slice]),
        .slice_mem_rdata_s4      (slice_mem_rdata_s4[slice]),
        .slice_mem_event_s4      (slice_mem_event_s4[slice])
    );
  end

  for (genvar position = 0; position < JET_POSITIONS; position++) begin : g_jet
    dct_mem_slice #(
        .ROWS     (JetSramRows),
        .SRAM_ID_A(SRAM_ID_JET_A + position),
        .SRAM_ID_B(SRAM_ID_JET_B + position),
        .TABLE_JET(1'b1)
    ) u_slice (
        .clk                     (clk),
        .rst_n                   (rst_n),
        .mem_slice_maint_start_s0(maint_start_s0),
        .mem_slice_rd_s0         (mem_slice_rd_s0[POS+position]),
        .maint_slice_en_s0       (maint_slice_en_s0[POS+position]),
        .maint_slice_we_s0       (maint_slice_we_s0),
        .maint_slice_row_s0      (maint_slice_row_s0),
        .maint_slice_wdata_s0    (maint_slice_wdata_s0),
        .maint_slice_apb_valid   (maint_slice_apb_valid[POS+position]),
        .maint_slice_apb_bank    (maint_slice_apb_bank),
        .maint_slice_apb_row     (maint_slice_apb_row),
        .maint_slice_apb_word    (maint_slice_apb_word),
        .slice_maint_apb_taken_s0(slice_maint_apb_taken_s0[POS+position]),
        .slice_maint_apb_done_s4 (slice_maint_apb_done_s4[POS+position]),
        .slice_maint_apb_ue_s4   (slice_maint_apb_ue_s4[POS+position]),
        .slice_maint_apb_rdata_s4(slice_maint_apb_rdata_s4[POS+position]),
        .slice_maint_row_s1      (slice_maint_row_s1[POS+position]),
        .slice_mem_rdata_s4      (slice_mem_rdata_s4[POS+position]),
        .slice_mem_event_s4      (slice_mem_event_s4[POS+position])
    );
  end

  // Maintenance engine
  dct_mem_maint #(
      .CORE(CORE)
  ) u_maint (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .mem_maint_data_phase_s0 (data_phase_s0),
      .mem_maint_cal_busy_s0   (cal_busy_s0),
      .mem_maint_jet_busy_s0   (jet_busy_s0),
      .cfg_mem_req             (cfg_mem_req),
      .mem_cfg_rsp             (mem_cfg_rsp),
      .mem_cfg_walk            (mem_cfg_walk),
      .maint_all_clear_done    (mem_all_clear_done),
      .maint_slice_en_s0       (maint_slice_en_s0),
      .maint_slice_we_s0       (maint_slice_we_s0),
      .maint_slice_row_s0      (maint_slice_row_s0),
      .maint_slice_wdata_s0    (maint_slice_wdata_s0),
      .maint_slice_apb_valid   (maint_slice_apb_valid),
      .maint_slice_apb_bank    (maint_slice_apb_bank),
      .maint_slice_apb_row     (maint_slice_apb_row),
      .maint_slice_apb_word    (maint_slice_apb_word),
      .slice_maint_apb_taken_s0(apb_taken_s0),
      .slice_maint_apb_done_s4 (apb_done_s4),
      .slice_maint_apb_ue_s4   (apb_ue_s4),
      .slice_maint_apb_rdata_s4(apb_rdata_s4),
      .slice_maint_row_s1      (maint_row_s1),
      .maint_mem_event_s4      (maint_mem_event_s4)
  );

  // Scrub result for the commit logic. Slices scrub their banks independently,
  // so both banks can report in one cycle. We then name the bank the datapath
  // did not read last, because only a shadow row can fail a commit.
  logic             datapath_bank;
  logic [BANKS-1:0] scrub_ue_bank_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      datapath_bank <= 1'b0;
    end else if (cal_mem_rd.en) begin
      datapath_bank <= cal_mem_rd.bank;
    end
  end

  for (genvar slice = 0; slice < Slices; slice++) begin : g_scrub_ue
    assign slice_mem_scrub_ue_s4[slice] = slice_mem_event_s4[slice].scrub
        && (slice_mem_event_s4[slice].cal_ue || slice_mem_event_s4[slice].jet_ue);
  end

  always_comb begin
    scrub_ue_bank_s4 = '0;
    for (int slice = 0; slice < Slices; slice++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        scrub_ue_bank_s4[bank] |= slice_mem_scrub_ue_s4[slice]
            && slice_mem_event_s4[slice].bank == 1'(bank);
      end
    end
  end

  assign mem_cfg_scrub_ue = |scrub_ue_bank_s4;
  assign mem_cfg_scrub_ue_bank = &scrub_ue_bank_s4 ? !datapath_bank : scrub_ue_bank_s4[1];

  // Monitor counts
  // The events are registered before the count because the write-back start
  // in them comes straight from the phase 8 arbiter.
  dct_mem_event_t [Slices:0] event_s5;
  logic events_s4;
  logic events_s5;

  assign events_s4 = |{slice_mem_event_s4, maint_mem_event_s4};
  assign events_s5 = |event_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_s5 <= '0;
    end else if (events_s4 || events_s5) begin
      event_s5 <= {maint_mem_event_s4, slice_mem_event_s4};
    end
  end

  dct_mem_counts_t counts_s5;

  always_comb begin
    counts_s5 = '0;
    for (int slice = 0; slice <= Slices; slice++) begin
      logic in_bank;
      for (int bank = 0; bank < BANKS; bank++) begin
        in_bank = event_s5[slice].bank == 1'(bank);
        counts_s5.cal_corrected[bank] += EVENT_COUNT_W'(in_bank && event_s5[slice].cal_corrected);
        counts_s5.cal_ue[bank] += EVENT_COUNT_W'(in_bank && event_s5[slice].cal_ue);
        counts_s5.jet_corrected[bank] += EVENT_COUNT_W'(in_bank && event_s5[slice].jet_corrected);
        counts_s5.jet_ue[bank] += EVENT_COUNT_W'(in_bank && event_s5[slice].jet_ue);
      end
      counts_s5.wb_done += EVENT_COUNT_W'(event_s5[slice].wb_done);
      counts_s5.wb_dropped += EVENT_COUNT_W'(event_s5[slice].wb_dropped || event_s5[slice].wb_discarded);
      counts_s5.scrub_ue +=
          EVENT_COUNT_W'(event_s5[slice].scrub && (event_s5[slice].cal_ue || event_s5[slice].jet_ue));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_mon_event <= '0;
    end else if (mem_all_clear_done) begin
      mem_mon_event <= counts_s5;
    end
  end

  // Scrub passes. A pass of a bank ends when every slice has scrubbed its last
  // row of that bank since the previous pass.
  logic [BANKS-1:0][Slices-1:0] scrub_last_s5;
  logic [BANKS-1:0][Slices-1:0] scrub_seen;
  logic [BANKS-1:0]             scrub_pass_s5;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_scrub_pass
    for (genvar slice = 0; slice < Slices; slice++) begin : g_slice
      assign scrub_last_s5[bank][slice] = event_s5[slice].scrub_last
          && event_s5[slice].bank == 1'(bank);
    end

    assign scrub_pass_s5[bank] = (scrub_last_s5[bank] != '0)
        && &(scrub_seen[bank] | scrub_last_s5[bank]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        scrub_seen[bank] <= '0;
      end else if (scrub_last_s5[bank] != '0) begin
        scrub_seen[bank] <= scrub_pass_s5[bank] ? '0 : scrub_seen[bank] | scrub_last_s5[bank];
      end
    end
  end

  // Monitor counts by table, bank and read kind. Both write-back losses of a
  // slice can come in one cycle, so they are counted separately.
  dct_mem_mon_t mon_counts_s5;

  always_comb begin
    mon_counts_s5 = '0;
    for (int slice = 0; slice <= Slices; slice++) begin
      logic [MON_READ_KINDS-1:0] kind_hit;
      logic [TABLES-1:0] corrected_hit;
      logic [TABLES-1:0] ue_hit;
      kind_hit = {
        event_s5[slice].apb, event_s5[slice].scrub, !event_s5[slice].apb && !event_s5[slice].scrub
      };
      corrected_hit = {event_s5[slice].jet_corrected, event_s5[slice].cal_corrected};
      ue_hit = {event_s5[slice].jet_ue, event_s5[slice].cal_ue};
      for (int table_index = 0; table_index < TABLES; table_index++) begin
        for (int bank = 0; bank < BANKS; bank++) begin
          for (int kind = 0; kind < MON_READ_KINDS; kind++) begin
            mon_counts_s5.corrected[table_index][bank][kind] += MON_EVENT_W'(
                corrected_hit[table_index] && kind_hit[kind] && event_s5[slice].bank == 1'(bank));
            mon_counts_s5.ue[table_index][bank][kind] += MON_EVENT_W'(
                ue_hit[table_index] && kind_hit[kind] && event_s5[slice].bank == 1'(bank));
          end
        end
      end
      mon_counts_s5.wb_done += MON_EVENT_W'(event_s5[slice].wb_done);
      mon_counts_s5.wb_dropped += MON_EVENT_W'(event_s5[slice].wb_dropped)
          + MON_EVENT_W'(event_s5[slice].wb_discarded);
    end
    mon_counts_s5.scrub_pass = scrub_pass_s5;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_mon_counts <= '0;
    end else if (mem_all_clear_done) begin
      mem_mon_counts <= mon_counts_s5;
    end
  end

endmodule
