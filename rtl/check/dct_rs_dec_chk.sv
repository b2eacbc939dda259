// Decoder checks: fixed latency, tag, and the decoding rule of the row code.
// Every valid row is decoded again by the log rule, which the decoder does not use, and the
// reference result travels in its own two-stage pipeline to be compared with the decoder's.
module dct_rs_dec_chk
  import dct_rs_pkg::*;
  import dct_rs_chk_pkg::*;
#(
    parameter  int ROW_SLOTS  = CODEC_ROW_SLOTS,
    parameter  int ROW_WIDTH  = CODEC_ROW_WIDTH,
    parameter  int TAG_WIDTH  = 8,
    localparam int DATA_WIDTH = data_width(ROW_SLOTS)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  mem_dec_valid_s0,
    input logic [ ROW_WIDTH-1:0] mem_dec_row_s0,
    input logic [ TAG_WIDTH-1:0] mem_dec_tag_s0,
    input logic                  dec_mem_valid_s2,
    input logic [DATA_WIDTH-1:0] dec_mem_data_s2,
    input logic [ ROW_WIDTH-1:0] dec_mem_row_s2,
    input logic                  dec_mem_corrected_s2,
    input logic                  dec_mem_uncorrectable_s2,
    input logic [ TAG_WIDTH-1:0] dec_mem_tag_s2
);

  localparam int DataSymbols = data_symbols(ROW_SLOTS);
  localparam int HamDataBits = ham_data_bits(ROW_SLOTS);
  localparam int HamDataBase = SYMBOL_WIDTH * DataSymbols;
  localparam int PayloadWidth = ROW_SLOTS * SLOT_WIDTH;

  typedef logic [ROW_WIDTH-1:0] row_t;
  typedef symbol_t [CHECK_SYMBOLS-1:0] syndromes_t;

  typedef struct packed {
    logic                  clean;
    logic                  corrected;
    logic                  uncorrectable;
    row_t                  raw;
    row_t                  row;
    logic [DATA_WIDTH-1:0] data;
  } verdict_t;

  // The reference pipeline stands for the decoder's stages, so it needs their count.
  if (DEC_LATENCY != 2) begin : g_latency_error
    $error("dct_rs_dec_chk keeps two reference stages, DEC_LATENCY is %0d", DEC_LATENCY);
  end

  // Syndrome masks
  localparam syndrome_masks_t SyndromeMasks = syndrome_masks(ROW_SLOTS);
  localparam ham_masks_t HamMasks = ham_masks(ROW_SLOTS);
  localparam row_t SinglesMask = row_t'(singles_mask(ROW_SLOTS));
  localparam row_t PayloadMask = row_t'({PayloadWidth{1'b1}});

  function automatic syndromes_t syndromes(input row_t row);
    syndromes_t sums;
    for (int root = 0; root < CHECK_SYMBOLS; root++) begin
      for (int out_bit = 0; out_bit < SYMBOL_WIDTH; out_bit++) begin
        sums[root][out_bit] = ^(row & row_t'(SyndromeMasks[root][out_bit]));
      end
    end
    return sums;
  endfunction

  function automatic logic [HAM_POSITION_W-1:0] ham_syndrome(input row_t row);
    logic [HAM_POSITION_W-1:0] syndrome;
    for (int position_bit = 0; position_bit < HAM_POSITION_W; position_bit++) begin
      syndrome[position_bit] = ^(row & row_t'(HamMasks[position_bit]));
    end
    return syndrome;
  endfunction

  function automatic logic [DATA_WIDTH-1:0] row_data(input row_t row);
    logic [DATA_WIDTH-1:0] data;
    for (int slot = 0; slot < DataSymbols; slot++) begin
      data[slot*SYMBOL_WIDTH+:SYMBOL_WIDTH] = row[slot*SLOT_WIDTH+:SYMBOL_WIDTH];
    end
    for (int data_bit = 0; data_bit < HamDataBits; data_bit++) begin
      data[HamDataBase+data_bit] = row[int'(HAM_DATA_POSITIONS[data_bit])*SLOT_WIDTH+SYMBOL_WIDTH];
    end
    return data;
  endfunction

  // Log rule of the code, as written for the table memory
  function automatic verdict_t decode_rule(input row_t raw);
    verdict_t verdict;
    syndromes_t sums;
    symbol_t s0;
    symbol_t s1;
    symbol_t s2;
    int locator;
    int ham_position;
    logic ham_parity;
    logic rs_fixed;
    logic rs_failed;
    logic ham_fixed;
    logic ham_failed;

    verdict.raw = raw & PayloadMask;
    verdict.row = verdict.raw;
    sums = syndromes(verdict.raw);
    s0 = sums[0];
    s1 = sums[1];
    s2 = sums[2];
    locator = (int'(GF_LOG[s1]) - int'(GF_LOG[s0]) + FIELD_ORDER) % FIELD_ORDER;
    rs_fixed = 1'b0;
    rs_failed = 1'b0;
    if (sums != '0) begin
      if (s0 != '0 && s1 != '0 && s2 != '0 && gf_mul(
              s1, s1
          ) == gf_mul(
              s0, s2
          ) && locator <= ROW_SLOTS - 1) begin
        verdict.row[(ROW_SLOTS-1-locator)*SLOT_WIDTH+:SYMBOL_WIDTH] ^= s0;
        rs_fixed = 1'b1;
      end else begin
        rs_failed = 1'b1;
      end
    end

    ham_position = int'(ham_syndrome(verdict.raw));
    ham_parity = ^(verdict.raw & SinglesMask);
    ham_fixed = ham_parity && ham_position < ROW_SLOTS;
    ham_failed = ham_parity ? !ham_fixed : ham_position != 0;
    if (ham_fixed) verdict.row[ham_position*SLOT_WIDTH+SYMBOL_WIDTH] ^= 1'b1;

    verdict.clean = sums == '0 && !ham_parity && ham_position == 0;
    verdict.uncorrectable = rs_failed || ham_failed;
    verdict.corrected = (rs_fixed || ham_fixed) && !verdict.uncorrectable;
    verdict.data = row_data(verdict.row);
    return verdict;
  endfunction

  function automatic logic is_codeword(input row_t row);
    return syndromes(row) == '0 && ham_syndrome(row) == '0 && !(^(row & SinglesMask)) &&
        (row & ~PayloadMask) == '0;
  endfunction

  // At most one symbol and at most one single bit differ
  function automatic logic within_one_symbol_one_bit(input row_t difference);
    logic [ROW_SLOTS-1:0] symbols_hit;
    for (int slot = 0; slot < ROW_SLOTS; slot++) begin
      symbols_hit[slot] = difference[slot*SLOT_WIDTH+:SYMBOL_WIDTH] != '0;
    end
    return $onehot0(symbols_hit) && $onehot0(difference & SinglesMask);
  endfunction

  // Reference decode
  // In simulation a function called in a property or a conditional expression runs in
  // every cycle, so the reference and the result checks sit behind ifs on their valid bits.
  verdict_t rule_s0;
  verdict_t rule_s1;
  verdict_t rule_s2;
  logic     rule_valid_s1;
  logic     rule_valid_s2;
  logic     result_codeword_s2;
  logic     result_nearest_s2;

  always_comb begin
    rule_s0 = '0;
    if (mem_dec_valid_s0) begin
      rule_s0 = decode_rule(mem_dec_row_s0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rule_valid_s1 <= 1'b0;
      rule_valid_s2 <= 1'b0;
    end else if (mem_dec_valid_s0 || rule_valid_s1 || rule_valid_s2) begin
      rule_valid_s1 <= mem_dec_valid_s0;
      rule_valid_s2 <= rule_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (mem_dec_valid_s0) begin
      rule_s1 <= rule_s0;
    end
    if (rule_valid_s1) begin
      rule_s2 <= rule_s1;
    end
  end

  // Result checks
  always_comb begin
    result_codeword_s2 = 1'b0;
    result_nearest_s2  = 1'b0;
    if (dec_mem_valid_s2) begin
      result_codeword_s2 = is_codeword(dec_mem_row_s2) &&
          dec_mem_data_s2 == row_data(dec_mem_row_s2);
    end
    if (rule_valid_s2) begin
      result_nearest_s2 = within_one_symbol_one_bit(rule_s2.raw ^ dec_mem_row_s2);
    end
  end

  // Fixed latency and tag
  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_dec_valid_s0 |-> ##DEC_LATENCY dec_mem_valid_s2);

  a_no_extra_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      !mem_dec_valid_s0 |-> ##DEC_LATENCY !dec_mem_valid_s2);

  a_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_dec_valid_s0 |-> ##DEC_LATENCY dec_mem_tag_s2 == $past(
      mem_dec_tag_s0, DEC_LATENCY
  ));

  a_flags_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_mem_valid_s2 |-> !(dec_mem_corrected_s2 && dec_mem_uncorrectable_s2));

  // Decoding rule
  a_rule_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      rule_valid_s2 |->
      dec_mem_uncorrectable_s2 == rule_s2.uncorrectable
      && dec_mem_corrected_s2 == rule_s2.corrected);

  a_rule_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      rule_valid_s2 && !rule_s2.uncorrectable |->
      dec_mem_row_s2 == rule_s2.row && dec_mem_data_s2 == rule_s2.data);

  // A usable result is a codeword at most one symbol and one single bit from the raw row,
  // so single upsets and adjacent doubles come back as the row that was written.
  a_result_codeword :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_mem_valid_s2 && !dec_mem_uncorrectable_s2 |-> result_codeword_s2);

  a_result_nearest :
  assert property (@(posedge clk) disable iff (!rst_n)
      rule_valid_s2 |-> dec_mem_uncorrectable_s2 || result_nearest_s2);

  // Clean rows pass without a flag
  a_clean_passes :
  assert property (@(posedge clk) disable iff (!rst_n)
      rule_valid_s2 && rule_s2.clean |->
      !dec_mem_corrected_s2 && !dec_mem_uncorrectable_s2 && dec_mem_row_s2 == rule_s2.raw);

endmodule
