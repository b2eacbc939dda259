// Shadow-side engine of the table memory. After reset it clears both banks of
// every slice, then it serves one configuration request at a time: table
// reads, read-modify-writes with the incremental check update, row and bank
// clears and the checksum walk. Its accesses use phases 0 to 7 on a bank the
// datapath is not reading, and go through the maintenance decoder. A read of a
// bank in use is handed to the target slice, which serves it in phase 8.
module dct_mem_maint
  import dct_pkg::*;
  import dct_mem_pkg::*;
#(
    parameter  int CORE   = 16,
    localparam int GRID   = grid_edge(CORE),
    localparam int POS    = GRID * GRID / 32,
    localparam int Slices = POS + JET_POSITIONS,
    localparam int SliceW = $clog2(Slices)
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             mem_maint_data_phase_s0,
    input  logic           [           BANKS-1:0]            mem_maint_cal_busy_s0,
    input  logic           [   JET_POSITIONS-1:0][BANKS-1:0] mem_maint_jet_busy_s0,
    input  dct_tbl_req_t                                     cfg_mem_req,
    output dct_tbl_rsp_t                                     mem_cfg_rsp,
    output dct_walk_rsp_t                                    mem_cfg_walk,
    output logic                                             maint_all_clear_done,
    output logic           [          Slices-1:0][BANKS-1:0] maint_slice_en_s0,
    output logic                                             maint_slice_we_s0,
    output logic           [TABLE_ROW_ADDR_W-1:0]            maint_slice_row_s0,
    output logic           [           ROW_W-1:0]            maint_slice_wdata_s0,
    output logic           [          Slices-1:0]            maint_slice_apb_valid,
    output logic                                             maint_slice_apb_bank,
    output logic           [TABLE_ROW_ADDR_W-1:0]            maint_slice_apb_row,
    output logic           [   WINDOW_WORD_W-1:0]            maint_slice_apb_word,
    input  logic                                             slice_maint_apb_taken_s0,
    input  logic                                             slice_maint_apb_done_s4,
    input  logic                                             slice_maint_apb_ue_s4,
    input  logic           [      APB_DATA_W-1:0]            slice_maint_apb_rdata_s4,
    input  logic           [           ROW_W-1:0]            slice_maint_row_s1,
    output dct_mem_event_t                                   maint_mem_event_s4
);

  localparam int AddrW = TABLE_ROW_ADDR_W;
  localparam int CalSramRows = DATA_PHASES;
  localparam int JetSramRows = CORE * 4;
  localparam int ClearRows = JetSramRows > CalSramRows ? JetSramRows : CalSramRows;
  localparam int WalkRows = GRID * GRID / 4 + CORE * 8;
  localparam int WalkCountW = $clog2(WalkRows + 1);
  localparam int WalkBits = APB_WORDS_PER_ROW * APB_DATA_W;
  localparam int CrcInputW = WalkBits + CHECKSUM_W;
  localparam int StrobeW = dct_rs_pkg::strobe_width(SLOTS);
  localparam int JetRowShift = $clog2(JetSramRows);
  localparam int DecTagW = 2;
  localparam int TagBank = 0;
  localparam int TagJet = 1;

  if (ROW_DATA_W > WalkBits || StrobeW * 8 < ROW_DATA_W) begin : g_width_error
    $error("dct_mem_maint: row data does not fit the APB view");
  end

  // CRC-32 of one row (seven words) as a matrix, so every bit is one balanced
  // XOR tree instead of 224 chained shift steps.
  typedef logic [CHECKSUM_W-1:0][CrcInputW-1:0] crc_matrix_t;

  function automatic crc_matrix_t crc_row_matrix();
    crc_matrix_t matrix;
    logic [CrcInputW-1:0] unit;
    logic [CHECKSUM_W-1:0] crc;
    matrix = '0;
    for (int column = 0; column < CrcInputW; column++) begin
      unit = '0;
      unit[column] = 1'b1;
      crc = unit[CHECKSUM_W-1:0];
      for (int word = 0; word < APB_WORDS_PER_ROW; word++) begin
        crc = dct_crc_pkg::crc32_word(crc, unit[CHECKSUM_W+APB_DATA_W*word+:APB_DATA_W]);
      end
      for (int out = 0; out < CHECKSUM_W; out++) begin
        matrix[out][column] = crc[out];
      end
    end
    return matrix;
  endfunction

  localparam crc_matrix_t CrcRowMatrix = crc_row_matrix();

  typedef enum logic [2:0] {
    STATE_IDLE,
    STATE_READ,
    STATE_WAIT,
    STATE_WRITE,
    STATE_BANK_CLEAR,
    STATE_WALK,
    STATE_FINISH
  } state_e;

  typedef struct packed {
    dct_tbl_op_e              op;
    logic                     bank;
    logic [SliceW-1:0]        slice;
    logic [AddrW-1:0]         row;
    logic [WINDOW_WORD_W-1:0] word;
    logic [APB_DATA_W-1:0]    wdata;
    logic [APB_STRB_W-1:0]    strb;
  } request_t;

  state_e                      state;
  request_t                    request;
  request_t                    request_next;
  logic                        clearing;
  logic     [       AddrW-1:0] clear_row;
  logic     [       AddrW-1:0] bank_clear_row;
  logic     [       ROW_W-1:0] write_row;

  // Walk pointers in APB row order
  logic     [      SliceW-1:0] walk_slice;
  logic     [       AddrW-1:0] walk_row;
  logic     [  WalkCountW-1:0] walk_issued;
  logic     [  WalkCountW-1:0] walk_received;
  logic     [  CHECKSUM_W-1:0] walk_crc;
  logic                        walk_ue;

  // Maintenance decoder path
  logic                        read_go_s0;
  logic                        walk_go_s0;
  logic                        write_go_s0;
  logic                        bank_clear_go_s0;
  logic                        read_s1;
  logic                        read_s2;
  logic                        bank_s1;
  logic                        bank_s2;
  logic                        jet_s1;
  logic                        jet_s2;
  logic     [       ROW_W-1:0] row_s2;
  logic                        dec_valid_s4;
  logic     [  ROW_DATA_W-1:0] dec_data_s4;
  logic     [       ROW_W-1:0] dec_row_s4;
  logic                        dec_corrected_s4;
  logic                        dec_ue_s4;
  logic     [     DecTagW-1:0] dec_tag_s4;

  // Target of a new request. CAL row r sits in position r % POS at SRAM row
  // r / POS, found by comparing with the multiples of POS.
  logic     [      SliceW-1:0] cal_slice;
  logic     [       AddrW-1:0] cal_row;
  logic     [WINDOW_ROW_W-1:0] cal_base;

  always_comb begin
    cal_row  = '0;
    cal_base = '0;
    for (int multiple = 1; multiple < CalSramRows; multiple++) begin
      if (int'(cfg_mem_req.row) >= multiple * POS) begin
        cal_row  = AddrW'(multiple);
        cal_base = WINDOW_ROW_W'(multiple * POS);
      end
    end
    cal_slice = SliceW'(cfg_mem_req.row - cal_base);
  end

  always_comb begin
    request_next.op = cfg_mem_req.op;
    request_next.bank = cfg_mem_req.bank;
    request_next.word = cfg_mem_req.word;
    request_next.wdata = cfg_mem_req.wdata;
    request_next.strb = cfg_mem_req.strb;
    if (cfg_mem_req.table_jet) begin
      request_next.slice = SliceW'(POS) + SliceW'(cfg_mem_req.row >> JetRowShift);
      request_next.row   = AddrW'(cfg_mem_req.row & WINDOW_ROW_W'(JetSramRows - 1));
    end else begin
      request_next.slice = cal_slice;
      request_next.row   = cal_row;
    end
  end

  // Port availability. The datapath owns the bank it reads in this cycle.
  function automatic logic slice_busy(input logic [SliceW-1:0] slice, input logic bank);
    logic busy;
    busy = mem_maint_cal_busy_s0[bank];
    for (int position = 0; position < JET_POSITIONS; position++) begin
      if (int'(slice) == POS + position) begin
        busy = mem_maint_jet_busy_s0[position][bank];
      end
    end
    return busy;
  endfunction

  logic shadow_slot_s0;
  logic request_free_s0;
  logic walk_free_s0;
  logic bank_clear_free_s0;

  assign shadow_slot_s0 = mem_maint_data_phase_s0 && !cfg_mem_req.in_use;
  assign request_free_s0 = shadow_slot_s0 && !slice_busy(request.slice, request.bank);
  assign walk_free_s0 = shadow_slot_s0 && !slice_busy(walk_slice, request.bank);
  assign bank_clear_free_s0 = shadow_slot_s0 && !mem_maint_cal_busy_s0[request.bank]
      && !mem_maint_jet_busy_s0[0][request.bank] && !mem_maint_jet_busy_s0[1][request.bank];

  assign read_go_s0 = state == STATE_READ && request_free_s0;
  assign walk_go_s0 = state == STATE_WALK && walk_free_s0 && walk_issued != WalkCountW'(WalkRows);
  assign write_go_s0 = state == STATE_WRITE && request_free_s0;
  assign bank_clear_go_s0 = state == STATE_BANK_CLEAR && bank_clear_free_s0;

  // Slice access
  logic clear_request_s0;

  assign clear_request_s0 = clearing || bank_clear_go_s0;
  assign maint_slice_we_s0 = clear_request_s0 || write_go_s0;
  assign maint_slice_row_s0 = clearing ? clear_row
      : bank_clear_go_s0 ? bank_clear_row : walk_go_s0 ? walk_row : request.row;
  assign maint_slice_wdata_s0 = clear_request_s0 ? '0 : write_row;

  for (genvar slice = 0; slice < Slices; slice++) begin : g_slice
    logic clear_row_used;
    logic bank_clear_row_used;
    logic request_here;
    logic walk_here;

    // CAL positions use only the first rows of their SRAMs.
    assign clear_row_used = slice >= POS || int'(clear_row) < CalSramRows;
    assign bank_clear_row_used = slice >= POS || int'(bank_clear_row) < CalSramRows;
    assign request_here = int'(request.slice) == slice;
    assign walk_here = int'(walk_slice) == slice;

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      assign maint_slice_en_s0[slice][bank] = (clearing && clear_row_used)
          || (request.bank == 1'(bank) && ((bank_clear_go_s0 && bank_clear_row_used)
          || ((read_go_s0 || write_go_s0) && request_here) || (walk_go_s0 && walk_here)));
    end

    // Read of a bank in use, served by the slice in phase 8
    assign maint_slice_apb_valid[slice] = state == STATE_READ && request.op == TBL_OP_READ
        && cfg_mem_req.in_use && request_here;
  end

  assign maint_slice_apb_bank = request.bank;
  assign maint_slice_apb_row  = request.row;
  assign maint_slice_apb_word = request.word;

  // Maintenance decoder input
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_s1 <= 1'b0;
      read_s2 <= 1'b0;
    end else begin
      if (read_go_s0 || walk_go_s0 || read_s1) begin
        read_s1 <= read_go_s0 || walk_go_s0;
      end
      if (read_s1 || read_s2) begin
        read_s2 <= read_s1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_go_s0 || walk_go_s0) begin
      bank_s1 <= request.bank;
      jet_s1  <= read_go_s0 ? int'(request.slice) >= POS : int'(walk_slice) >= POS;
    end
    if (read_s1) begin
      bank_s2 <= bank_s1;
      jet_s2  <= jet_s1;
      row_s2  <= slice_maint_row_s1;
    end
  end

  dct_rs_dec #(
      .TAG_WIDTH(DecTagW)
  ) u_dec (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .mem_dec_valid_s0        (read_s2),
      .mem_dec_row_s0          (row_s2),
      .mem_dec_tag_s0          ({jet_s2, bank_s2}),
      .dec_mem_valid_s2        (dec_valid_s4),
      .dec_mem_data_s2         (dec_data_s4),
      .dec_mem_row_s2          (dec_row_s4),
      .dec_mem_corrected_s2    (dec_corrected_s4),
      .dec_mem_uncorrectable_s2(dec_ue_s4),
      .dec_mem_tag_s2          (dec_tag_s4)
  );

  // Word of the decoded row, and the read-modify-write update
  logic [WINDOW_WORDS-1:0][APB_DATA_W-1:0] dec_words_s4;
  logic [  ROW_DATA_W-1:0]                 new_data_s4;
  logic [     StrobeW-1:0]                 new_strobes_s4;
  logic [       ROW_W-1:0]                 updated_row_s4;
  logic [    WalkBits-1:0]                 walk_data_s4;
  logic [  CHECKSUM_W-1:0]                 walk_crc_next_s4;

  assign dec_words_s4 = (WINDOW_WORDS * APB_DATA_W)'(dec_data_s4);

  // Word 6 ends at data bit 221, so the top of its last byte lane falls off.
  assign new_data_s4 = ROW_DATA_W'(WalkBits'(request.wdata) << (APB_DATA_W * request.word));
  assign new_strobes_s4 = StrobeW'(request.strb) << (APB_STRB_W * request.word);

  dct_rs_update u_update (
      .mem_upd_row_s0   (dec_row_s4),
      .mem_upd_data_s0  (new_data_s4),
      .mem_upd_strobe_s0(new_strobes_s4),
      .upd_mem_row_s0   (updated_row_s4)
  );

  // Walk CRC step over the seven words of a row
  assign walk_data_s4 = WalkBits'(dec_data_s4);

  always_comb begin
    for (int out = 0; out < CHECKSUM_W; out++) begin
      walk_crc_next_s4[out] = ^(CrcRowMatrix[out] &{walk_data_s4, walk_crc});
    end
  end

  // Post-reset clear
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_row <= '0;
    end else if (clearing) begin
      clear_row <= clear_row + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clearing <= 1'b1;
    end else if (clearing && clear_row == AddrW'(ClearRows - 1)) begin
      clearing <= 1'b0;
    end
  end

  assign maint_all_clear_done = !clearing;

  // Responses
  logic                  accept;
  logic                  walk_result_s4;
  logic                  walk_last_s4;
  logic                  walk_ue_s4;
  logic                  read_rsp_s4;
  logic                  rsp_set_s4;
  logic                  rsp_error_s4;
  logic [APB_DATA_W-1:0] rsp_rdata_s4;

  assign accept = state == STATE_IDLE && cfg_mem_req.valid && !clearing;
  assign walk_result_s4 = state == STATE_WALK && dec_valid_s4;
  assign walk_last_s4 = walk_result_s4 && walk_received == WalkCountW'(WalkRows - 1);
  assign walk_ue_s4 = walk_ue || dec_ue_s4;
  assign read_rsp_s4 = state == STATE_WAIT && request.op == TBL_OP_READ
      && (dec_valid_s4 || slice_maint_apb_done_s4);

  assign rsp_set_s4 = read_rsp_s4
      || (state == STATE_WAIT && dec_valid_s4 && dec_ue_s4)
      || (state == STATE_WRITE && write_go_s0)
      || (bank_clear_go_s0 && bank_clear_row == AddrW'(ClearRows - 1))
      || walk_last_s4;
  assign rsp_error_s4 = state == STATE_WALK ? walk_ue_s4
      : state == STATE_WAIT && (dec_valid_s4 ? dec_ue_s4 : slice_maint_apb_ue_s4);
  assign rsp_rdata_s4 = !read_rsp_s4 ? '0
      : !dec_valid_s4 ? slice_maint_apb_rdata_s4
      : dec_ue_s4 ? '0 : dec_words_s4[request.word];

  logic                  rsp_done;
  logic                  rsp_error;
  logic [APB_DATA_W-1:0] rsp_rdata;
  logic                  walk_done;
  logic                  walk_result_ue;
  logic [CHECKSUM_W-1:0] walk_result_crc;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_done <= 1'b0;
    end else if (rsp_set_s4 || rsp_done) begin
      rsp_done <= rsp_set_s4;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_done <= 1'b0;
    end else if (walk_last_s4 || walk_done) begin
      walk_done <= walk_last_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_set_s4) begin
      rsp_error <= rsp_error_s4;
      rsp_rdata <= rsp_rdata_s4;
    end
    if (walk_last_s4) begin
      walk_result_ue  <= walk_ue_s4;
      walk_result_crc <= walk_crc_next_s4;
    end
  end

  assign mem_cfg_rsp  = '{done: rsp_done, error: rsp_error, rdata: rsp_rdata};
  assign mem_cfg_walk = '{done: walk_done, ue: walk_result_ue, crc: walk_result_crc};

  // Request state
  state_e start_state;
  state_e state_next;

  always_comb begin
    unique case (cfg_mem_req.op)
      TBL_OP_READ, TBL_OP_WRITE: start_state = STATE_READ;
      TBL_OP_ROW_CLEAR: start_state = STATE_WRITE;
      TBL_OP_BANK_CLEAR: start_state = STATE_BANK_CLEAR;
      default: start_state = STATE_WALK;
    endcase
  end

  always_comb begin
    unique case (state)
      STATE_IDLE: state_next = accept ? start_state : STATE_IDLE;
      STATE_READ: state_next = read_go_s0 || slice_maint_apb_taken_s0 ? STATE_WAIT : STATE_READ;
      STATE_WAIT: state_next = rsp_set_s4 ? STATE_FINISH : dec_valid_s4 ? STATE_WRITE : STATE_WAIT;
      STATE_WRITE, STATE_BANK_CLEAR, STATE_WALK: state_next = rsp_set_s4 ? STATE_FINISH : state;
      default: state_next = STATE_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= STATE_IDLE;
    end else if (state_next != state) begin
      state <= state_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request <= '0;
    end else if (accept) begin
      request <= request_next;
    end
  end

  // A row clear writes the zero codeword, a write the updated row.
  logic write_row_load;

  assign write_row_load = accept || (state == STATE_WAIT && dec_valid_s4);

  always_ff @(posedge clk) begin
    if (write_row_load) begin
      write_row <= accept ? '0 : updated_row_s4;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_clear_row <= '0;
    end else if (accept || bank_clear_go_s0) begin
      bank_clear_row <= accept ? '0 : bank_clear_row + 1'b1;
    end
  end

  // Walk pointers, APB row order
  logic              walk_cal;
  logic              walk_cal_wrap;
  logic              walk_cal_done;
  logic              walk_jet_wrap;
  logic [SliceW-1:0] walk_slice_next;
  logic [ AddrW-1:0] walk_row_next;

  assign walk_cal = int'(walk_slice) < POS;
  assign walk_cal_wrap = int'(walk_slice) == POS - 1;
  assign walk_cal_done = walk_cal_wrap && int'(walk_row) == CalSramRows - 1;
  assign walk_jet_wrap = int'(walk_row) == JetSramRows - 1;
  assign walk_slice_next = walk_cal_done ? SliceW'(POS)
      : walk_cal_wrap ? '0 : walk_cal || walk_jet_wrap ? walk_slice + 1'b1 : walk_slice;
  assign walk_row_next = walk_cal_done ? '0 : walk_cal_wrap ? walk_row + 1'b1
      : walk_cal ? walk_row : walk_jet_wrap ? '0 : walk_row + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_slice  <= '0;
      walk_row    <= '0;
      walk_issued <= '0;
    end else if (accept || walk_go_s0) begin
      walk_slice  <= accept ? '0 : walk_slice_next;
      walk_row    <= accept ? '0 : walk_row_next;
      walk_issued <= accept ? '0 : walk_issued + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_received <= '0;
      walk_crc      <= '0;
      walk_ue       <= 1'b0;
    end else if (accept || walk_result_s4) begin
      walk_received <= accept ? '0 : walk_received + 1'b1;
      walk_crc      <= accept ? dct_crc_pkg::CRC32_INIT : walk_crc_next_s4;
      walk_ue       <= !accept && walk_ue_s4;
    end
  end

  // Events of the maintenance decoder
  always_comb begin
    maint_mem_event_s4 = '0;
    maint_mem_event_s4.cal_corrected = dec_valid_s4 && !dec_tag_s4[TagJet] && dec_corrected_s4;
    maint_mem_event_s4.cal_ue = dec_valid_s4 && !dec_tag_s4[TagJet] && dec_ue_s4;
    maint_mem_event_s4.jet_corrected = dec_valid_s4 && dec_tag_s4[TagJet] && dec_corrected_s4;
    maint_mem_event_s4.jet_ue = dec_valid_s4 && dec_tag_s4[TagJet] && dec_ue_s4;
    maint_mem_event_s4.bank = dec_tag_s4[TagBank];
    maint_mem_event_s4.apb = dec_valid_s4;
  end

endmodule
