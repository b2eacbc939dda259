// Narrow-write checks: a codeword in gives the codeword of the merged data out
module dct_rs_update_chk
  import dct_rs_pkg::*;
#(
    parameter  int ROW_SLOTS    = CODEC_ROW_SLOTS,
    parameter  int ROW_WIDTH    = CODEC_ROW_WIDTH,
    localparam int DATA_WIDTH   = data_width(ROW_SLOTS),
    localparam int STROBE_WIDTH = strobe_width(ROW_SLOTS)
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [   ROW_WIDTH-1:0] mem_upd_row_s0,
    input logic [  DATA_WIDTH-1:0] mem_upd_data_s0,
    input logic [STROBE_WIDTH-1:0] mem_upd_strobe_s0,
    input logic [   ROW_WIDTH-1:0] upd_mem_row_s0
);

  localparam int DataSymbols = data_symbols(ROW_SLOTS);
  localparam int HamDataBits = ham_data_bits(ROW_SLOTS);
  localparam int HamDataBase = SYMBOL_WIDTH * DataSymbols;
  localparam int PayloadWidth = ROW_SLOTS * SLOT_WIDTH;

  // Syndrome weights, alpha^(root * (slots - 1 - slot))
  typedef symbol_t [CHECK_SYMBOLS-1:0][ROW_SLOTS-1:0] power_table_t;

  function automatic power_table_t power_build();
    power_table_t table_value;
    for (int root = 0; root < CHECK_SYMBOLS; root++) begin
      for (int slot = 0; slot < ROW_SLOTS; slot++) begin
        table_value[root][slot] = gf_alpha_power(root * (ROW_SLOTS - 1 - slot));
      end
    end
    return table_value;
  endfunction

  localparam power_table_t Powers = power_build();

  function automatic logic is_codeword(input logic [ROW_WIDTH-1:0] row);
    symbol_t [CHECK_SYMBOLS-1:0] syndromes;
    logic [HAM_POSITION_W-1:0] ham_syndrome;
    logic ham_parity;
    syndromes = '0;
    ham_syndrome = '0;
    ham_parity = 1'b0;
    for (int slot = 0; slot < ROW_SLOTS; slot++) begin
      for (int root = 0; root < CHECK_SYMBOLS; root++) begin
        syndromes[root] ^= gf_mul(row[slot*SLOT_WIDTH+:SYMBOL_WIDTH], Powers[root][slot]);
      end
      if (row[slot*SLOT_WIDTH+SYMBOL_WIDTH]) begin
        ham_syndrome ^= HAM_POSITION_W'(slot);
        ham_parity = !ham_parity;
      end
    end
    return syndromes == '0 && ham_syndrome == '0 && !ham_parity && (row >> PayloadWidth) == '0;
  endfunction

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

  logic [DATA_WIDTH-1:0] merged_data;
  logic                  base_is_codeword;

  always_comb begin
    merged_data = row_data(mem_upd_row_s0);
    for (int data_bit = 0; data_bit < DATA_WIDTH; data_bit++) begin
      if (mem_upd_strobe_s0[data_bit/SYMBOL_WIDTH])
        merged_data[data_bit] = mem_upd_data_s0[data_bit];
    end
    base_is_codeword = is_codeword(mem_upd_row_s0);
  end

  update_gives_codeword :
  assert property (@(posedge clk) disable iff (!rst_n) base_is_codeword |-> is_codeword(
      upd_mem_row_s0
  ));

  update_keeps_unstrobed_data :
  assert property (@(posedge clk) disable iff (!rst_n) base_is_codeword |-> row_data(
      upd_mem_row_s0
  ) == merged_data);

endmodule
