// Decoder checks: fixed latency, tag, and the decoding rule of the row code
module dct_rs_dec_chk
  import dct_rs_pkg::*;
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

  typedef struct packed {
    logic                  corrected;
    logic                  uncorrectable;
    logic [ROW_WIDTH-1:0]  row;
    logic [DATA_WIDTH-1:0] data;
  } verdict_t;

  function automatic symbol_t slot_symbol(input logic [ROW_WIDTH-1:0] row, input int slot);
    return row[slot*SLOT_WIDTH+:SYMBOL_WIDTH];
  endfunction

  function automatic symbol_t syndrome(input logic [ROW_WIDTH-1:0] row, input int root);
    symbol_t sum;
    sum = '0;
    for (int slot = 0; slot < ROW_SLOTS; slot++) begin
      sum ^= gf_mul(slot_symbol(row, slot), gf_alpha_power(root * (ROW_SLOTS - 1 - slot)));
    end
    return sum;
  endfunction

  function automatic logic [DATA_WIDTH-1:0] row_data(input logic [ROW_WIDTH-1:0] row);
    logic [DATA_WIDTH-1:0] data;
    for (int slot = 0; slot < DataSymbols; slot++) begin
      data[slot*SYMBOL_WIDTH+:SYMBOL_WIDTH] = slot_symbol(row, slot);
    end
    for (int data_bit = 0; data_bit < HamDataBits; data_bit++) begin
      data[HamDataBase+data_bit] = row[int'(HAM_DATA_POSITIONS[data_bit])*SLOT_WIDTH+SYMBOL_WIDTH];
    end
    return data;
  endfunction

  // Log rule of the code, as written for the table memory
  function automatic verdict_t decode_rule(input logic [ROW_WIDTH-1:0] raw);
    verdict_t verdict;
    symbol_t s0;
    symbol_t s1;
    symbol_t s2;
    int locator;
    int ham_syndrome;
    logic ham_parity;
    logic rs_fixed;
    logic rs_failed;
    logic ham_fixed;
    logic ham_failed;

    verdict.row = '0;
    verdict.row[PayloadWidth-1:0] = raw[PayloadWidth-1:0];
    s0 = syndrome(raw, 0);
    s1 = syndrome(raw, 1);
    s2 = syndrome(raw, 2);
    locator = (int'(GF_LOG[s1]) - int'(GF_LOG[s0]) + FIELD_ORDER) % FIELD_ORDER;
    rs_fixed = 1'b0;
    rs_failed = 1'b0;
    if ({s0, s1, s2} != '0) begin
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

    ham_syndrome = 0;
    ham_parity   = 1'b0;
    for (int position = 0; position < ROW_SLOTS; position++) begin
      if (raw[position*SLOT_WIDTH+SYMBOL_WIDTH]) begin
        ham_parity   = !ham_parity;
        ham_syndrome = ham_syndrome ^ position;
      end
    end
    ham_fixed  = ham_parity && ham_syndrome < ROW_SLOTS;
    ham_failed = ham_parity ? !ham_fixed : ham_syndrome != 0;
    if (ham_fixed) verdict.row[ham_syndrome*SLOT_WIDTH+SYMBOL_WIDTH] ^= 1'b1;

    verdict.uncorrectable = rs_failed || ham_failed;
    verdict.corrected = (rs_fixed || ham_fixed) && !verdict.uncorrectable;
    verdict.data = row_data(verdict.row);
    return verdict;
  endfunction

  function automatic logic is_codeword(input logic [ROW_WIDTH-1:0] row);
    int   ham_syndrome;
    logic ham_parity;
    ham_syndrome = 0;
    ham_parity   = 1'b0;
    for (int position = 0; position < ROW_SLOTS; position++) begin
      if (row[position*SLOT_WIDTH+SYMBOL_WIDTH]) begin
        ham_parity   = !ham_parity;
        ham_syndrome = ham_syndrome ^ position;
      end
    end
    return syndrome(
        row, 0
    ) == '0 && syndrome(
        row, 1
    ) == '0 && syndrome(
        row, 2
    ) == '0 && !ham_parity && ham_syndrome == 0 && (row >> PayloadWidth) == '0;
  endfunction

  // At most one symbol and at most one single bit differ
  function automatic logic within_one_symbol_one_bit(input logic [ROW_WIDTH-1:0] difference);
    int symbols_hit;
    int singles_hit;
    symbols_hit = 0;
    singles_hit = 0;
    for (int slot = 0; slot < ROW_SLOTS; slot++) begin
      symbols_hit += int'(slot_symbol(difference, slot) != '0);
      singles_hit += int'(difference[slot*SLOT_WIDTH+SYMBOL_WIDTH]);
    end
    return symbols_hit <= 1 && singles_hit <= 1;
  endfunction

  verdict_t rule_s0;
  logic [ROW_WIDTH-1:0] payload_s0;

  always_comb begin
    rule_s0 = mem_dec_valid_s0 ? decode_rule(mem_dec_row_s0) : '0;
    payload_s0 = '0;
    payload_s0[PayloadWidth-1:0] = mem_dec_row_s0[PayloadWidth-1:0];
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
      mem_dec_valid_s0 |-> ##DEC_LATENCY
      dec_mem_uncorrectable_s2 == $past(
      rule_s0.uncorrectable, DEC_LATENCY
  ) && dec_mem_corrected_s2 == $past(
      rule_s0.corrected, DEC_LATENCY
  ));

  a_rule_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_dec_valid_s0 && !rule_s0.uncorrectable |-> ##DEC_LATENCY
      dec_mem_row_s2 == $past(
      rule_s0.row, DEC_LATENCY
  ) && dec_mem_data_s2 == $past(
      rule_s0.data, DEC_LATENCY
  ));

  // A usable result is a codeword at most one symbol and one single bit from the raw row,
  // so single upsets and adjacent doubles come back as the row that was written.
  a_result_codeword :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_mem_valid_s2 && !dec_mem_uncorrectable_s2 |->
      is_codeword(
      dec_mem_row_s2
  ) && dec_mem_data_s2 == row_data(
      dec_mem_row_s2
  ));

  a_result_nearest :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_dec_valid_s0 |-> ##DEC_LATENCY
      dec_mem_uncorrectable_s2
      || within_one_symbol_one_bit(
      $past(payload_s0, DEC_LATENCY) ^ dec_mem_row_s2
  ));

  // Clean rows pass without a flag
  a_clean_passes :
  assert property (@(posedge clk) disable iff (!rst_n) mem_dec_valid_s0 && is_codeword(
      payload_s0
  ) |-> ##DEC_LATENCY
      !dec_mem_corrected_s2 && !dec_mem_uncorrectable_s2 && dec_mem_row_s2 == $past(
      payload_s0, DEC_LATENCY
  ));

endmodule
