// Table row encoder: Reed-Solomon check symbols plus the Hamming single bits
module dct_rs_enc
  import dct_rs_pkg::*;
#(
    parameter  int ROW_SLOTS  = CODEC_ROW_SLOTS,
    parameter  int ROW_WIDTH  = CODEC_ROW_WIDTH,
    localparam int DATA_WIDTH = data_width(ROW_SLOTS)
) (
    input  logic [DATA_WIDTH-1:0] mem_enc_data_s0,
    output logic [ ROW_WIDTH-1:0] enc_mem_row_s0
);

  localparam int DataSymbols = data_symbols(ROW_SLOTS);
  localparam int HamDataBits = ham_data_bits(ROW_SLOTS);
  localparam int HamParityBits = ham_parity_bits(ROW_SLOTS);
  localparam int HamDataBase = SYMBOL_WIDTH * DataSymbols;

  symbol_t [ROW_SLOTS-1:0] symbols;
  logic    [ROW_SLOTS-1:0] singles;
  symbol_t [CHECK_SYMBOLS-1:0][DataSymbols-1:0] check_terms;
  logic    [ROW_SLOTS-1:0] ham_data_singles;

  // Data symbols and check terms
  for (genvar slot = 0; slot < DataSymbols; slot++) begin : g_data_symbol
    assign symbols[slot] = mem_enc_data_s0[slot*SYMBOL_WIDTH+:SYMBOL_WIDTH];
    for (genvar check = 0; check < CHECK_SYMBOLS; check++) begin : g_check
      localparam symbol_t Coefficient = rs_check_coefficient(ROW_SLOTS, slot, check);
      assign check_terms[check][slot] = gf_mul(symbols[slot], Coefficient);
    end
  end

  // Check symbols
  always_comb begin
    for (int check = 0; check < CHECK_SYMBOLS; check++) begin
      symbols[DataSymbols+check] = '0;
      for (int slot = 0; slot < DataSymbols; slot++) begin
        symbols[DataSymbols+check] ^= check_terms[check][slot];
      end
    end
  end

  // Hamming data bits
  always_comb begin
    ham_data_singles = '0;
    for (int data_bit = 0; data_bit < HamDataBits; data_bit++) begin
      ham_data_singles[int'(HAM_DATA_POSITIONS[data_bit])] = mem_enc_data_s0[HamDataBase+data_bit];
    end
  end

  // Hamming parity bits
  always_comb begin
    singles = ham_data_singles;
    for (int parity = 0; parity < HamParityBits; parity++) begin
      for (int position = 1; position < ROW_SLOTS; position++) begin
        if (position[parity] && position != (1 << parity)) begin
          singles[1<<parity] ^= ham_data_singles[position];
        end
      end
    end
    singles[0] = ^singles[ROW_SLOTS-1:1];
  end

  // Row packing
  always_comb begin
    enc_mem_row_s0 = '0;
    for (int slot = 0; slot < ROW_SLOTS; slot++) begin
      enc_mem_row_s0[slot*SLOT_WIDTH+:SLOT_WIDTH] = {singles[slot], symbols[slot]};
    end
  end

endmodule
