// Narrow-write checks: a codeword in gives the codeword of the merged data out
module dct_rs_update_chk
  import dct_rs_pkg::*;
  import dct_rs_chk_pkg::*;
#(
    parameter  int ROW_SLOTS    = CODEC_ROW_SLOTS,
    parameter  int ROW_WIDTH    = CODEC_ROW_WIDTH,
    localparam int DATA_WIDTH   = data_width(ROW_SLOTS),
    localparam int STROBE_WIDTH = strobe_width(ROW_SLOTS)
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    mem_upd_valid_s0,
    input logic [   ROW_WIDTH-1:0] mem_upd_row_s0,
    input logic [  DATA_WIDTH-1:0] mem_upd_data_s0,
    input logic [STROBE_WIDTH-1:0] mem_upd_strobe_s0,
    input logic [   ROW_WIDTH-1:0] upd_mem_row_s0
);

  localparam int DataSymbols = data_symbols(ROW_SLOTS);
  localparam int HamDataBits = ham_data_bits(ROW_SLOTS);
  localparam int HamDataBase = SYMBOL_WIDTH * DataSymbols;
  localparam int PayloadWidth = ROW_SLOTS * SLOT_WIDTH;

  typedef logic [ROW_WIDTH-1:0] row_t;

  // Syndrome masks
  localparam syndrome_masks_t SyndromeMasks = syndrome_masks(ROW_SLOTS);
  localparam ham_masks_t HamMasks = ham_masks(ROW_SLOTS);
  localparam row_t SinglesMask = row_t'(singles_mask(ROW_SLOTS));
  localparam row_t PayloadMask = row_t'({PayloadWidth{1'b1}});

  function automatic logic is_codeword(input row_t row);
    logic syndromes_zero;
    syndromes_zero = 1'b1;
    for (int root = 0; root < CHECK_SYMBOLS; root++) begin
      for (int out_bit = 0; out_bit < SYMBOL_WIDTH; out_bit++) begin
        if (^(row & row_t'(SyndromeMasks[root][out_bit]))) syndromes_zero = 1'b0;
      end
    end
    for (int position_bit = 0; position_bit < HAM_POSITION_W; position_bit++) begin
      if (^(row & row_t'(HamMasks[position_bit]))) syndromes_zero = 1'b0;
    end
    return syndromes_zero && !(^(row & SinglesMask)) && (row & ~PayloadMask) == '0;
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

  // Reference update
  // A function called in a property runs in every simulated cycle, so the reference and the
  // result checks sit behind an if on the valid bit of the row.
  logic [DATA_WIDTH-1:0] merged_data;
  logic                  base_is_codeword;
  logic                  result_is_codeword;
  logic                  result_keeps_data;

  always_comb begin
    merged_data = '0;
    base_is_codeword = 1'b0;
    result_is_codeword = 1'b0;
    result_keeps_data = 1'b0;
    if (mem_upd_valid_s0) begin
      merged_data = row_data(mem_upd_row_s0);
      for (int data_bit = 0; data_bit < DATA_WIDTH; data_bit++) begin
        if (mem_upd_strobe_s0[data_bit/SYMBOL_WIDTH])
          merged_data[data_bit] = mem_upd_data_s0[data_bit];
      end
      base_is_codeword   = is_codeword(mem_upd_row_s0);
      result_is_codeword = is_codeword(upd_mem_row_s0);
      result_keeps_data  = row_data(upd_mem_row_s0) == merged_data;
    end
  end

  update_gives_codeword :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_upd_valid_s0 && base_is_codeword |-> result_is_codeword);

  update_keeps_unstrobed_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_upd_valid_s0 && base_is_codeword |-> result_keeps_data);

endmodule
