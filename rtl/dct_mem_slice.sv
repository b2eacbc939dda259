// One SRAM position of a table: bank A and bank B, the slice decoder and the
// write-back register. Datapath reads, shadow-side accesses from the
// maintenance engine and the phase 8 access (write-back, scrub or APB read of a
// bank in use) share the two SRAM ports. Every slice read takes the same path
// (SRAM, bank select register, decoder), and a correction is queued for
// write-back unless its SRAM was written after the read was issued.
module dct_mem_slice
  import dct_pkg::*;
  import dct_mem_pkg::*;
#(
    parameter int ROWS = 8,
    parameter int SRAM_ID_A = 0,
    parameter int SRAM_ID_B = 32,
    parameter bit TABLE_JET = 1'b0
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  mem_slice_maint_start_s0,
    input  dct_tbl_rd_t                           mem_slice_rd_s0,
    input  logic           [           BANKS-1:0] maint_slice_en_s0,
    input  logic                                  maint_slice_we_s0,
    input  logic           [TABLE_ROW_ADDR_W-1:0] maint_slice_row_s0,
    input  logic           [           ROW_W-1:0] maint_slice_wdata_s0,
    input  logic                                  maint_slice_apb_valid,
    input  logic                                  maint_slice_apb_bank,
    input  logic           [TABLE_ROW_ADDR_W-1:0] maint_slice_apb_row,
    input  logic           [                 2:0] maint_slice_apb_word,
    output logic                                  slice_maint_apb_taken_s0,
    output logic                                  slice_maint_apb_done_s4,
    output logic                                  slice_maint_apb_ue_s4,
    output logic           [      APB_DATA_W-1:0] slice_maint_apb_rdata_s4,
    output logic           [           ROW_W-1:0] slice_maint_row_s1,
    output dct_tbl_rdata_t                        slice_mem_rdata_s4,
    output dct_mem_event_t                        slice_mem_event_s4
);

  localparam int AddrW = TABLE_ROW_ADDR_W;
  localparam int TagW = $bits(dct_mem_read_e) + 1 + AddrW;
  localparam int PaddedW = WINDOW_WORDS * APB_DATA_W;

  if (ROWS > TABLE_SRAM_DEPTH || ROWS < 2) begin : g_rows_error
    $error("dct_mem_slice: ROWS must be 2 to TABLE_SRAM_DEPTH");
  end

  typedef struct packed {
    dct_mem_read_e    kind;
    logic             bank;
    logic [AddrW-1:0] row;
  } read_tag_t;

  typedef struct packed {
    logic             bank;
    logic [AddrW-1:0] row;
  } location_t;

  // SRAM ports
  logic      [     BANKS-1:0]            ram_en;
  logic      [     BANKS-1:0]            ram_we;
  logic      [     BANKS-1:0][AddrW-1:0] ram_addr;
  logic      [     BANKS-1:0][ROW_W-1:0] ram_wdata;
  logic      [     BANKS-1:0][ROW_W-1:0] ram_rdata;

  // Phase 8 state
  logic                                  wb_valid;
  location_t                             wb_location;
  logic      [     ROW_W-1:0]            wb_row;
  logic                                  last_valid;
  location_t                             last_location;
  logic                                  wb_last_slot;
  logic                                  apb_turn;
  logic                                  scrub_bank;
  logic      [     AddrW-1:0]            scrub_row;

  // Phase 8 choice
  logic                                  wb_go_s0;
  logic                                  apb_go_s0;
  logic                                  scrub_go_s0;
  logic      [     AddrW-1:0]            maint_row_s0;
  logic                                  maint_bank_s0;

  // Port use per bank
  logic      [     BANKS-1:0]            datapath_hit_s0;
  logic      [     BANKS-1:0]            shadow_hit_s0;
  logic      [     BANKS-1:0]            phase8_hit_s0;
  logic      [     BANKS-1:0]            write_s0;
  logic      [     BANKS-1:0]            shadow_write_s0;

  // Read pipeline
  logic                                  read_valid_s0;
  read_tag_t                             read_tag_s0;
  logic                                  read_valid_s1;
  logic                                  read_valid_s2;
  logic                                  read_valid_s3;
  read_tag_t                             read_tag_s1;
  read_tag_t                             read_tag_s2;
  logic                                  read_bank_s3;
  logic                                  stale_s2;
  logic                                  stale_s3;
  logic                                  stale_s4;
  logic      [     ROW_W-1:0]            row_s2;
  logic                                  shadow_read_s0;
  logic                                  shadow_read_s1;
  logic                                  shadow_bank_s1;

  // Decoder result
  logic                                  dec_valid_s4;
  logic      [ROW_DATA_W-1:0]            dec_data_s4;
  logic      [     ROW_W-1:0]            dec_row_s4;
  logic                                  dec_corrected_s4;
  logic                                  dec_ue_s4;
  logic      [      TagW-1:0]            dec_tag_bits_s4;
  read_tag_t                             dec_tag_s4;

  // Write-back offer
  logic                                  offer_s4;
  logic                                  stale_now_s4;
  logic                                  wb_killed_s4;
  logic                                  wb_free_s4;
  logic                                  replace_s4;
  logic                                  load_s4;
  location_t                             offer_location_s4;

  // Phase 8 access
  assign wb_go_s0 = mem_slice_maint_start_s0 && wb_valid && !wb_last_slot;
  assign apb_go_s0 = mem_slice_maint_start_s0 && !wb_go_s0 && maint_slice_apb_valid && apb_turn;
  assign scrub_go_s0 = mem_slice_maint_start_s0 && !wb_go_s0 && !apb_go_s0;
  assign slice_maint_apb_taken_s0 = apb_go_s0;

  assign maint_row_s0 = wb_go_s0 ? wb_location.row : apb_go_s0 ? maint_slice_apb_row : scrub_row;
  assign maint_bank_s0 = wb_go_s0 ? wb_location.bank
      : apb_go_s0 ? maint_slice_apb_bank : scrub_bank;

  // Port arbitration
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_port
    assign datapath_hit_s0[bank] = mem_slice_rd_s0.en && mem_slice_rd_s0.bank == bank;
    assign shadow_hit_s0[bank] = maint_slice_en_s0[bank] && !datapath_hit_s0[bank];
    assign phase8_hit_s0[bank] = mem_slice_maint_start_s0 && maint_bank_s0 == bank;
    assign shadow_write_s0[bank] = shadow_hit_s0[bank] && maint_slice_we_s0;
    assign write_s0[bank] = shadow_write_s0[bank] || (wb_go_s0 && wb_location.bank == bank);

    assign ram_en[bank] = datapath_hit_s0[bank] || shadow_hit_s0[bank] || phase8_hit_s0[bank];
    assign ram_we[bank] = write_s0[bank];

    assign ram_addr[bank] = datapath_hit_s0[bank] ? mem_slice_rd_s0.row
        : shadow_hit_s0[bank] ? maint_slice_row_s0 : maint_row_s0;

    assign ram_wdata[bank] = shadow_hit_s0[bank] ? maint_slice_wdata_s0 : wb_row;
  end

  // SRAMs
  dct_sram_sp #(
      .DEPTH  (TABLE_SRAM_DEPTH),
      .WIDTH  (ROW_W),
      .SRAM_ID(SRAM_ID_A)
  ) u_sram_a (
      .clk      (clk),
      .ram_en   (ram_en[0]),
      .ram_we   (ram_we[0]),
      .ram_addr (ram_addr[0]),
      .ram_wdata(ram_wdata[0]),
      .ram_rdata(ram_rdata[0])
  );

  dct_sram_sp #(
      .DEPTH  (TABLE_SRAM_DEPTH),
      .WIDTH  (ROW_W),
      .SRAM_ID(SRAM_ID_B)
  ) u_sram_b (
      .clk      (clk),
      .ram_en   (ram_en[1]),
      .ram_we   (ram_we[1]),
      .ram_addr (ram_addr[1]),
      .ram_wdata(ram_wdata[1]),
      .ram_rdata(ram_rdata[1])
  );

  // Slice read issue
  assign read_valid_s0 = mem_slice_rd_s0.en || apb_go_s0 || scrub_go_s0;

  always_comb begin
    if (mem_slice_rd_s0.en) begin
      read_tag_s0.kind = READ_DATAPATH;
      read_tag_s0.bank = mem_slice_rd_s0.bank;
      read_tag_s0.row  = mem_slice_rd_s0.row;
    end else begin
      read_tag_s0.kind = apb_go_s0 ? READ_APB : READ_SCRUB;
      read_tag_s0.bank = maint_bank_s0;
      read_tag_s0.row  = maint_row_s0;
    end
  end

  // A shadow-side read is any engine access that is not a write.
  assign shadow_read_s0 = |shadow_hit_s0 && !maint_slice_we_s0;

  // Read tracking, valid bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s1  <= 1'b0;
      read_valid_s2  <= 1'b0;
      read_valid_s3  <= 1'b0;
      shadow_read_s1 <= 1'b0;
    end else begin
      if (read_valid_s0 || read_valid_s1) begin
        read_valid_s1 <= read_valid_s0;
      end
      if (read_valid_s1 || read_valid_s2) begin
        read_valid_s2 <= read_valid_s1;
      end
      if (read_valid_s2 || read_valid_s3) begin
        read_valid_s3 <= read_valid_s2;
      end
      if (shadow_read_s0 || shadow_read_s1) begin
        shadow_read_s1 <= shadow_read_s0;
      end
    end
  end

  // Read tracking, payload. An entry turns stale when its SRAM is written
  // while the read is in flight. The issue cycle itself cannot hold a write
  // to the same SRAM.
  always_ff @(posedge clk) begin
    if (read_valid_s0) begin
      read_tag_s1 <= read_tag_s0;
    end
    if (read_valid_s1) begin
      read_tag_s2 <= read_tag_s1;
      stale_s2    <= write_s0[read_tag_s1.bank];
      row_s2      <= ram_rdata[read_tag_s1.bank];
    end
    if (read_valid_s2) begin
      read_bank_s3 <= read_tag_s2.bank;
      stale_s3     <= stale_s2 || write_s0[read_tag_s2.bank];
    end
    if (read_valid_s3) begin
      stale_s4 <= stale_s3 || write_s0[read_bank_s3];
    end
    if (shadow_read_s0) begin
      shadow_bank_s1 <= shadow_hit_s0[1];
    end
  end

  // Raw row of a shadow-side read, zero otherwise so the rows can be ORed
  assign slice_maint_row_s1 = shadow_read_s1 ? ram_rdata[shadow_bank_s1] : '0;

  // Decoder
  dct_rs_dec #(
      .TAG_WIDTH(TagW)
  ) u_dec (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .mem_dec_valid_s0        (read_valid_s2),
      .mem_dec_row_s0          (row_s2),
      .mem_dec_tag_s0          (read_tag_s2),
      .dec_mem_valid_s2        (dec_valid_s4),
      .dec_mem_data_s2         (dec_data_s4),
      .dec_mem_row_s2          (dec_row_s4),
      .dec_mem_corrected_s2    (dec_corrected_s4),
      .dec_mem_uncorrectable_s2(dec_ue_s4),
      .dec_mem_tag_s2          (dec_tag_bits_s4)
  );

  assign dec_tag_s4 = read_tag_t'(dec_tag_bits_s4);

  // In-line result
  always_comb begin
    slice_mem_rdata_s4.valid = dec_valid_s4 && dec_tag_s4.kind == READ_DATAPATH;
    slice_mem_rdata_s4.ue = dec_ue_s4;
    slice_mem_rdata_s4.corrected = dec_corrected_s4;
    slice_mem_rdata_s4.data = dec_data_s4;
  end

  // APB read of a bank in use
  logic [WINDOW_WORDS-1:0][APB_DATA_W-1:0] apb_words_s4;

  assign apb_words_s4 = PaddedW'(dec_data_s4);
  assign slice_maint_apb_done_s4 = dec_valid_s4 && dec_tag_s4.kind == READ_APB;
  assign slice_maint_apb_ue_s4 = slice_maint_apb_done_s4 && dec_ue_s4;
  assign slice_maint_apb_rdata_s4 = slice_maint_apb_done_s4 && !dec_ue_s4 ?
      apb_words_s4[maint_slice_apb_word] : '0;

  // Write-back offer. A correction that arrives in the cycle of a write to its
  // SRAM is stale too, because its read was issued before that write.
  assign offer_location_s4 = '{bank: dec_tag_s4.bank, row: dec_tag_s4.row};
  assign offer_s4 = dec_valid_s4 && dec_corrected_s4 && dec_tag_s4.kind != READ_APB;
  assign stale_now_s4 = stale_s4 || write_s0[dec_tag_s4.bank];
  assign wb_killed_s4 = wb_valid && shadow_write_s0[wb_location.bank];
  assign wb_free_s4 = !wb_valid || wb_go_s0 || wb_killed_s4;
  assign replace_s4 = wb_valid && last_valid && wb_location == last_location
      && offer_location_s4 != wb_location;
  assign load_s4 = offer_s4 && !stale_now_s4 && (wb_free_s4 || replace_s4);

  // Write-back register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_valid <= 1'b0;
    end else if (load_s4 || wb_go_s0 || wb_killed_s4) begin
      wb_valid <= load_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (load_s4) begin
      wb_location <= offer_location_s4;
      wb_row      <= dec_row_s4;
    end
  end

  // Phase 8 history and scrub pointer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_last_slot <= 1'b0;
    end else if (mem_slice_maint_start_s0) begin
      wb_last_slot <= wb_go_s0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid    <= 1'b0;
      last_location <= '0;
    end else if (wb_go_s0) begin
      last_valid    <= 1'b1;
      last_location <= wb_location;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_turn <= 1'b0;
    end else if (apb_go_s0 || scrub_go_s0) begin
      apb_turn <= scrub_go_s0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_bank <= 1'b0;
    end else if (scrub_go_s0) begin
      scrub_bank <= !scrub_bank;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_row <= '0;
    end else if (scrub_go_s0 && scrub_bank) begin
      scrub_row <= scrub_row == AddrW'(ROWS - 1) ? '0 : scrub_row + 1'b1;
    end
  end

  // Events
  always_comb begin
    slice_mem_event_s4 = '0;
    slice_mem_event_s4.cal_corrected = !TABLE_JET && dec_valid_s4 && dec_corrected_s4;
    slice_mem_event_s4.cal_ue = !TABLE_JET && dec_valid_s4 && dec_ue_s4;
    slice_mem_event_s4.jet_corrected = TABLE_JET && dec_valid_s4 && dec_corrected_s4;
    slice_mem_event_s4.jet_ue = TABLE_JET && dec_valid_s4 && dec_ue_s4;
    slice_mem_event_s4.bank = dec_tag_s4.bank;
    slice_mem_event_s4.scrub = dec_valid_s4 && dec_tag_s4.kind == READ_SCRUB;
    slice_mem_event_s4.apb = dec_valid_s4 && dec_tag_s4.kind == READ_APB;
    slice_mem_event_s4.scrub_last = slice_mem_event_s4.scrub && dec_tag_s4.row == AddrW'(ROWS - 1);
    slice_mem_event_s4.wb_dropped = offer_s4 && !load_s4;
    slice_mem_event_s4.wb_discarded = wb_killed_s4 || (load_s4 && replace_s4 && !wb_free_s4);
    slice_mem_event_s4.wb_done = wb_go_s0;
  end

endmodule
