// Formal harness of the row codec
module dct_rs_codec_fv
  import dct_rs_pkg::*;
#(
    parameter  int ROW_SLOTS    = 8,
    parameter  int ROW_WIDTH    = 74,
    parameter  int KIND         = -1,
    parameter  bit CHECK_DECODE = 1'b1,
    parameter  bit CHECK_ENCODE = 1'b1,
    parameter  bit CHECK_UPDATE = 1'b1,
    localparam int DATA_WIDTH   = data_width(ROW_SLOTS),
    localparam int STROBE_WIDTH = strobe_width(ROW_SLOTS)
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       fv_valid_s0,
    input logic    [   ROW_WIDTH-1:0] fv_row_s0,
    input logic    [             3:0] fv_tag_s0,
    input logic    [             1:0] fv_kind_s0,
    input logic    [             7:0] fv_position_s0,
    input logic    [             4:0] fv_first_slot_s0,
    input logic    [             4:0] fv_second_slot_s0,
    input logic    [             4:0] fv_single_slot_s0,
    input symbol_t                    fv_first_value_s0,
    input symbol_t                    fv_second_value_s0,
    input logic                       fv_single_enable_s0,
    input logic    [  DATA_WIDTH-1:0] fv_data_s0,
    input logic    [  DATA_WIDTH-1:0] fv_new_data_s0,
    input logic    [STROBE_WIDTH-1:0] fv_strobe_s0
);

  localparam logic [1:0] KindSingle = 2'd0;
  localparam logic [1:0] KindDouble = 2'd1;
  localparam logic [1:0] KindSymbol = 2'd2;
  localparam logic [1:0] KindTwoSymbols = 2'd3;
  localparam int DataSymbols = data_symbols(ROW_SLOTS);
  localparam int HamDataBits = ham_data_bits(ROW_SLOTS);
  localparam int HamDataBase = SYMBOL_WIDTH * DataSymbols;
  localparam int PayloadWidth = ROW_SLOTS * SLOT_WIDTH;

  // Codeword test: the three syndromes, the Hamming syndrome, parity and pad
  function automatic logic [DATA_WIDTH-1:0] row_data(input logic [ROW_WIDTH-1:0] row);
    logic [DATA_WIDTH-1:0] data;
    for (int slot = 0; slot < DataSymbols; slot++) begin
      data[slot*SYMBOL_WIDTH+:SYMBOL_WIDTH] = row[slot*SLOT_WIDTH+:SYMBOL_WIDTH];
    end
    for (int data_bit = 0; data_bit < HamDataBits; data_bit++) begin
      data[HamDataBase+data_bit] = row[int'(HAM_DATA_POSITIONS[data_bit])*SLOT_WIDTH+SYMBOL_WIDTH];
    end
    return data;
  endfunction

  // Hamming syndrome and overall parity
  function automatic logic [8:0] ham_check(input logic [ROW_WIDTH-1:0] row);
    logic [7:0] syndrome;
    logic parity;
    syndrome = '0;
    parity   = 1'b0;
    for (int position = 0; position < ROW_SLOTS; position++) begin
      if (row[position*SLOT_WIDTH+SYMBOL_WIDTH]) begin
        syndrome = syndrome ^ 8'(position);
        parity   = !parity;
      end
    end
    return {parity, syndrome};
  endfunction

  logic    [ROW_WIDTH-1:0] enc_fv_row_s0;
  logic    [ROW_WIDTH-1:0] fv_raw_s0;
  logic    [ROW_WIDTH-1:0] fv_error_s0;
  symbol_t [CHECK_SYMBOLS-1:0][ROW_SLOTS-1:0] raw_terms;
  symbol_t [CHECK_SYMBOLS-1:0][ROW_SLOTS-1:0] error_terms;
  symbol_t [CHECK_SYMBOLS-1:0][ROW_SLOTS-1:0] enc_terms;
  symbol_t [CHECK_SYMBOLS-1:0] raw_syndromes;
  symbol_t [CHECK_SYMBOLS-1:0] error_syndromes;
  symbol_t [CHECK_SYMBOLS-1:0] enc_syndromes;

  assign fv_raw_s0 = fv_row_s0 ^ fv_error_s0;

  for (genvar slot = 0; slot < ROW_SLOTS; slot++) begin : g_slot
    for (genvar root = 0; root < CHECK_SYMBOLS; root++) begin : g_root
      localparam symbol_t Power = gf_alpha_power(root * (ROW_SLOTS - 1 - slot));
      assign raw_terms[root][slot]   = gf_mul(fv_raw_s0[slot*SLOT_WIDTH+:SYMBOL_WIDTH], Power);
      assign error_terms[root][slot] = gf_mul(fv_error_s0[slot*SLOT_WIDTH+:SYMBOL_WIDTH], Power);
      assign enc_terms[root][slot]   = gf_mul(enc_fv_row_s0[slot*SLOT_WIDTH+:SYMBOL_WIDTH], Power);
    end
  end

  always_comb begin
    raw_syndromes   = '0;
    error_syndromes = '0;
    enc_syndromes   = '0;
    for (int root = 0; root < CHECK_SYMBOLS; root++) begin
      for (int slot = 0; slot < ROW_SLOTS; slot++) begin
        raw_syndromes[root] ^= raw_terms[root][slot];
        error_syndromes[root] ^= error_terms[root][slot];
        enc_syndromes[root] ^= enc_terms[root][slot];
      end
    end
  end

  // Start in reset
  logic fv_started = 1'b0;
  always_ff @(posedge clk) fv_started <= 1'b1;
  always_comb if (!fv_started) assume (!rst_n);

  // The written row is any codeword. Both checks are linear, so we state S(row) = 0 as
  // S(row ^ error) = S(error). The solver then meets the decoder's own syndrome trees on
  // the raw row and never has to cancel a codeword through them.
  always_comb begin
    if (CHECK_DECODE) begin
      assume (raw_syndromes == error_syndromes);
      assume (ham_check(fv_raw_s0) == ham_check(fv_error_s0));
      assume (fv_row_s0[ROW_WIDTH-1:PayloadWidth] == '0);
    end
  end

  // Error shapes, built with compares so that no index runs out of range

  always_comb begin
    if (KIND >= 0) assume (fv_kind_s0 == KIND[1:0]);
    unique case (fv_kind_s0)
      KindSingle: assume (fv_position_s0 < ROW_WIDTH);
      KindDouble: assume (fv_position_s0 < ROW_WIDTH - 1);
      KindSymbol: assume (fv_first_slot_s0 < ROW_SLOTS);
      default: begin
        assume (fv_first_slot_s0 < ROW_SLOTS);
        assume (fv_second_slot_s0 < ROW_SLOTS);
        assume (fv_first_slot_s0 != fv_second_slot_s0);
        assume (fv_first_value_s0 != '0);
        assume (fv_second_value_s0 != '0);
      end
    endcase
    if (fv_kind_s0 >= KindSymbol && fv_single_enable_s0) assume (fv_single_slot_s0 < ROW_SLOTS);

    for (int bit_index = 0; bit_index < ROW_WIDTH; bit_index++) begin
      fv_error_s0[bit_index] = fv_kind_s0 <= KindDouble && (fv_position_s0 == bit_index
          || fv_kind_s0 == KindDouble && fv_position_s0 + 1 == bit_index);
    end
    for (int slot = 0; slot < ROW_SLOTS; slot++) begin
      if (fv_kind_s0 >= KindSymbol && fv_first_slot_s0 == slot) begin
        fv_error_s0[slot*SLOT_WIDTH+:SYMBOL_WIDTH] ^= fv_first_value_s0;
      end
      if (fv_kind_s0 == KindTwoSymbols && fv_second_slot_s0 == slot) begin
        fv_error_s0[slot*SLOT_WIDTH+:SYMBOL_WIDTH] ^= fv_second_value_s0;
      end
      if (fv_kind_s0 >= KindSymbol && fv_single_enable_s0 && fv_single_slot_s0 == slot) begin
        fv_error_s0[slot*SLOT_WIDTH+SYMBOL_WIDTH] ^= 1'b1;
      end
    end
  end

  logic                  dec_fv_valid_s2;
  logic [DATA_WIDTH-1:0] dec_fv_data_s2;
  logic [ ROW_WIDTH-1:0] dec_fv_row_s2;
  logic                  dec_fv_corrected_s2;
  logic                  dec_fv_uncorrectable_s2;
  logic [           3:0] dec_fv_tag_s2;

  dct_rs_dec #(
      .ROW_SLOTS(ROW_SLOTS),
      .ROW_WIDTH(ROW_WIDTH),
      .TAG_WIDTH(4)
  ) u_dec (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .mem_dec_valid_s0        (fv_valid_s0),
      .mem_dec_row_s0          (fv_raw_s0),
      .mem_dec_tag_s0          (fv_tag_s0),
      .dec_mem_valid_s2        (dec_fv_valid_s2),
      .dec_mem_data_s2         (dec_fv_data_s2),
      .dec_mem_row_s2          (dec_fv_row_s2),
      .dec_mem_corrected_s2    (dec_fv_corrected_s2),
      .dec_mem_uncorrectable_s2(dec_fv_uncorrectable_s2),
      .dec_mem_tag_s2          (dec_fv_tag_s2)
  );

  // Expected results, delayed by the decoder latency
  typedef struct packed {
    logic                 valid;
    logic [1:0]           kind;
    logic [3:0]           tag;
    logic [ROW_WIDTH-1:0] row;
  } expect_t;

  expect_t [DEC_LATENCY:0] expected;

  assign expected[0] = '{valid: fv_valid_s0, kind: fv_kind_s0, tag: fv_tag_s0, row: fv_row_s0};

  for (genvar stage = 1; stage <= DEC_LATENCY; stage++) begin : g_history
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) expected[stage] <= '0;
      else expected[stage] <= expected[stage-1];
    end
  end

  // Correction and detection
  always_comb begin
    if (CHECK_DECODE && rst_n) begin
      assert (dec_fv_valid_s2 == expected[DEC_LATENCY].valid);
      if (dec_fv_valid_s2) begin
        assert (dec_fv_tag_s2 == expected[DEC_LATENCY].tag);
        assert (!(dec_fv_corrected_s2 && dec_fv_uncorrectable_s2));
        if (expected[DEC_LATENCY].kind == KindTwoSymbols) begin
          assert (dec_fv_uncorrectable_s2);
        end else begin
          assert (!dec_fv_uncorrectable_s2);
          assert (dec_fv_row_s2 == expected[DEC_LATENCY].row);
          assert (dec_fv_data_s2 == row_data(expected[DEC_LATENCY].row));
        end
      end
    end
  end

  // Every kind of upset reaches the output, so the assumptions leave room for each
  always_comb begin
    if (CHECK_DECODE && rst_n && dec_fv_valid_s2) begin
      cover (expected[DEC_LATENCY].kind == KindSingle && dec_fv_corrected_s2);
      cover (expected[DEC_LATENCY].kind == KindDouble && dec_fv_corrected_s2);
      cover (expected[DEC_LATENCY].kind == KindSymbol && dec_fv_corrected_s2);
      cover (expected[DEC_LATENCY].kind == KindTwoSymbols && dec_fv_uncorrectable_s2);
    end
  end

  // Encoder output is a codeword that carries the data
  dct_rs_enc #(
      .ROW_SLOTS(ROW_SLOTS),
      .ROW_WIDTH(ROW_WIDTH)
  ) u_enc (
      .mem_enc_data_s0(fv_data_s0),
      .enc_mem_row_s0 (enc_fv_row_s0)
  );

  always_comb begin
    if (CHECK_ENCODE) begin
      assert (enc_syndromes == '0);
      assert (ham_check(enc_fv_row_s0) == '0);
      assert (enc_fv_row_s0[ROW_WIDTH-1:PayloadWidth] == '0);
      assert (row_data(enc_fv_row_s0) == fv_data_s0);
    end
  end

  // Narrow write equals a full encode of the merged data
  logic [DATA_WIDTH-1:0] fv_merged_s0;
  logic [ ROW_WIDTH-1:0] enc_fv_merged_row_s0;
  logic [ ROW_WIDTH-1:0] upd_fv_row_s0;

  always_comb begin
    for (int data_bit = 0; data_bit < DATA_WIDTH; data_bit++) begin
      fv_merged_s0[data_bit] = fv_strobe_s0[data_bit/SYMBOL_WIDTH] ? fv_new_data_s0[data_bit]
          : fv_data_s0[data_bit];
    end
  end

  dct_rs_enc #(
      .ROW_SLOTS(ROW_SLOTS),
      .ROW_WIDTH(ROW_WIDTH)
  ) u_merged_enc (
      .mem_enc_data_s0(fv_merged_s0),
      .enc_mem_row_s0 (enc_fv_merged_row_s0)
  );

  dct_rs_update #(
      .ROW_SLOTS(ROW_SLOTS),
      .ROW_WIDTH(ROW_WIDTH)
  ) u_update (
      .mem_upd_row_s0   (enc_fv_row_s0),
      .mem_upd_data_s0  (fv_new_data_s0),
      .mem_upd_strobe_s0(fv_strobe_s0),
      .upd_mem_row_s0   (upd_fv_row_s0)
  );

  always_comb begin
    if (CHECK_UPDATE) assert (upd_fv_row_s0 == enc_fv_merged_row_s0);
  end

endmodule
