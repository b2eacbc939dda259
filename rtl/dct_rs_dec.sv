// Table row decoder. The first stage forms the three Reed-Solomon syndromes and the
// Hamming syndrome of the raw row. The second stage finds the symbol whose position
// matches S1 = S0 * alpha^(slots-1-k), which is the log rule of the code written as one
// comparison per slot, flips the Hamming bit named by the syndrome and sets the flags.
// Latency is DEC_LATENCY cycles for every row, and a new row can enter every cycle.
module dct_rs_dec
  import dct_rs_pkg::*;
#(
    parameter  int ROW_SLOTS  = CODEC_ROW_SLOTS,
    parameter  int ROW_WIDTH  = CODEC_ROW_WIDTH,
    parameter  int TAG_WIDTH  = 8,
    localparam int DATA_WIDTH = data_width(ROW_SLOTS)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  mem_dec_valid_s0,
    input  logic [ ROW_WIDTH-1:0] mem_dec_row_s0,
    input  logic [ TAG_WIDTH-1:0] mem_dec_tag_s0,
    output logic                  dec_mem_valid_s2,
    output logic [DATA_WIDTH-1:0] dec_mem_data_s2,
    output logic [ ROW_WIDTH-1:0] dec_mem_row_s2,
    output logic                  dec_mem_corrected_s2,
    output logic                  dec_mem_uncorrectable_s2,
    output logic [ TAG_WIDTH-1:0] dec_mem_tag_s2
);

  localparam int DataSymbols = data_symbols(ROW_SLOTS);
  localparam int HamDataBits = ham_data_bits(ROW_SLOTS);
  localparam int HamDataBase = SYMBOL_WIDTH * DataSymbols;
  localparam int HamSyndromeWidth = $clog2(ROW_SLOTS);

  typedef struct packed {
    logic [TAG_WIDTH-1:0]        tag;
    symbol_t [ROW_SLOTS-1:0]     symbols;
    logic [ROW_SLOTS-1:0]        singles;
    symbol_t [CHECK_SYMBOLS-1:0] syndromes;
    logic [HamSyndromeWidth-1:0] ham_syndrome;
    logic                        ham_parity;
  } syndrome_stage_t;

  typedef struct packed {
    logic [TAG_WIDTH-1:0]  tag;
    logic [DATA_WIDTH-1:0] data;
    logic [ROW_WIDTH-1:0]  row;
    logic                  corrected;
    logic                  uncorrectable;
  } result_stage_t;

  syndrome_stage_t                                    dec_dec_syndrome_s0;
  syndrome_stage_t                                    dec_dec_syndrome_s1;
  logic                                               dec_dec_valid_s1;
  result_stage_t                                      dec_mem_result_s1;
  result_stage_t                                      dec_mem_result_s2;

  // Syndrome terms
  symbol_t         [    ROW_SLOTS-1:0]                raw_symbols;
  logic            [    ROW_SLOTS-1:0]                raw_singles;
  symbol_t         [CHECK_SYMBOLS-1:0][ROW_SLOTS-1:0] syndrome_terms;

  for (genvar slot = 0; slot < ROW_SLOTS; slot++) begin : g_syndrome_slot
    assign raw_symbols[slot] = mem_dec_row_s0[slot*SLOT_WIDTH+:SYMBOL_WIDTH];
    assign raw_singles[slot] = mem_dec_row_s0[slot*SLOT_WIDTH+SYMBOL_WIDTH];
    for (genvar root = 0; root < CHECK_SYMBOLS; root++) begin : g_root
      localparam symbol_t Coefficient = rs_syndrome_coefficient(ROW_SLOTS, slot, root);
      assign syndrome_terms[root][slot] = gf_mul(raw_symbols[slot], Coefficient);
    end
  end

  // Syndromes
  always_comb begin
    dec_dec_syndrome_s0.tag = mem_dec_tag_s0;
    dec_dec_syndrome_s0.symbols = raw_symbols;
    dec_dec_syndrome_s0.singles = raw_singles;
    dec_dec_syndrome_s0.syndromes = '0;
    for (int root = 0; root < CHECK_SYMBOLS; root++) begin
      for (int slot = 0; slot < ROW_SLOTS; slot++) begin
        dec_dec_syndrome_s0.syndromes[root] ^= syndrome_terms[root][slot];
      end
    end
    dec_dec_syndrome_s0.ham_syndrome = '0;
    for (int position = 1; position < ROW_SLOTS; position++) begin
      if (raw_singles[position]) begin
        dec_dec_syndrome_s0.ham_syndrome ^= HamSyndromeWidth'(position);
      end
    end
    dec_dec_syndrome_s0.ham_parity = ^raw_singles;
  end

  // Stage 1 registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_dec_valid_s1 <= 1'b0;
    end else if (mem_dec_valid_s0 || dec_dec_valid_s1) begin
      dec_dec_valid_s1 <= mem_dec_valid_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (mem_dec_valid_s0) begin
      dec_dec_syndrome_s1 <= dec_dec_syndrome_s0;
    end
  end

  // Correction
  symbol_t                 syndrome0;
  symbol_t                 syndrome1;
  symbol_t                 syndrome2;
  logic    [ROW_SLOTS-1:0] rs_position_match;
  logic                    rs_nonzero;
  logic                    rs_progression;
  logic                    rs_single_error;
  logic                    rs_correctable;
  logic                    rs_uncorrectable;
  logic                    ham_correctable;
  logic                    ham_uncorrectable;
  symbol_t [ROW_SLOTS-1:0] fixed_symbols;
  logic    [ROW_SLOTS-1:0] fixed_singles;

  assign syndrome0 = dec_dec_syndrome_s1.syndromes[0];
  assign syndrome1 = dec_dec_syndrome_s1.syndromes[1];
  assign syndrome2 = dec_dec_syndrome_s1.syndromes[2];

  for (genvar slot = 0; slot < ROW_SLOTS; slot++) begin : g_match_slot
    localparam symbol_t SlotPower = gf_alpha_power(ROW_SLOTS - 1 - slot);
    assign rs_position_match[slot] = syndrome1 == gf_mul(syndrome0, SlotPower);
  end

  // A single symbol error has S0, S1, S2 nonzero in geometric progression. At most one
  // slot can match, because the slot powers of alpha are distinct.
  assign rs_nonzero = |{syndrome0, syndrome1, syndrome2};
  assign rs_progression = gf_mul(syndrome1, syndrome1) == gf_mul(syndrome0, syndrome2);
  assign rs_single_error = syndrome0 != '0 && syndrome1 != '0 && syndrome2 != '0 && rs_progression;
  assign rs_correctable = rs_single_error && |rs_position_match;
  assign rs_uncorrectable = rs_nonzero && !rs_correctable;

  assign ham_correctable = dec_dec_syndrome_s1.ham_parity
      && int'(dec_dec_syndrome_s1.ham_syndrome) < ROW_SLOTS;
  assign ham_uncorrectable = dec_dec_syndrome_s1.ham_parity ? !ham_correctable
      : dec_dec_syndrome_s1.ham_syndrome != '0;

  always_comb begin
    for (int slot = 0; slot < ROW_SLOTS; slot++) begin
      fixed_symbols[slot] = dec_dec_syndrome_s1.symbols[slot]
          ^ (rs_single_error && rs_position_match[slot] ? syndrome0 : '0);
      fixed_singles[slot] = dec_dec_syndrome_s1.singles[slot]
          ^ (ham_correctable && int'(dec_dec_syndrome_s1.ham_syndrome) == slot);
    end
  end

  // Result
  always_comb begin
    dec_mem_result_s1.tag = dec_dec_syndrome_s1.tag;
    dec_mem_result_s1.row = '0;
    for (int slot = 0; slot < ROW_SLOTS; slot++) begin
      dec_mem_result_s1.row[slot*SLOT_WIDTH+:SLOT_WIDTH] = {
        fixed_singles[slot], fixed_symbols[slot]
      };
    end
    for (int slot = 0; slot < DataSymbols; slot++) begin
      dec_mem_result_s1.data[slot*SYMBOL_WIDTH+:SYMBOL_WIDTH] = fixed_symbols[slot];
    end
    for (int data_bit = 0; data_bit < HamDataBits; data_bit++) begin
      dec_mem_result_s1.data[HamDataBase+data_bit] = fixed_singles[int'(HAM_DATA_POSITIONS[data_bit])];
    end
    dec_mem_result_s1.uncorrectable = rs_uncorrectable || ham_uncorrectable;
    dec_mem_result_s1.corrected = (rs_correctable || ham_correctable)
        && !dec_mem_result_s1.uncorrectable;
  end

  // Stage 2 registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_mem_valid_s2 <= 1'b0;
    end else if (dec_dec_valid_s1 || dec_mem_valid_s2) begin
      dec_mem_valid_s2 <= dec_dec_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (dec_dec_valid_s1) begin
      dec_mem_result_s2 <= dec_mem_result_s1;
    end
  end

  assign dec_mem_data_s2 = dec_mem_result_s2.data;
  assign dec_mem_row_s2 = dec_mem_result_s2.row;
  assign dec_mem_corrected_s2 = dec_mem_result_s2.corrected;
  assign dec_mem_uncorrectable_s2 = dec_mem_result_s2.uncorrectable;
  assign dec_mem_tag_s2 = dec_mem_result_s2.tag;

endmodule
