// Narrow-write update of a table row. The code is linear, so the new row is the old row
// plus the codeword of the data change, and only strobed bytes can change.
module dct_rs_update
  import dct_rs_pkg::*;
#(
    parameter  int ROW_SLOTS    = CODEC_ROW_SLOTS,
    parameter  int ROW_WIDTH    = CODEC_ROW_WIDTH,
    localparam int DATA_WIDTH   = data_width(ROW_SLOTS),
    localparam int STROBE_WIDTH = strobe_width(ROW_SLOTS)
) (
    input  logic [   ROW_WIDTH-1:0] mem_upd_row_s0,
    input  logic [  DATA_WIDTH-1:0] mem_upd_data_s0,
    input  logic [STROBE_WIDTH-1:0] mem_upd_strobe_s0,
    output logic [   ROW_WIDTH-1:0] upd_mem_row_s0
);

  localparam int DataSymbols = data_symbols(ROW_SLOTS);
  localparam int HamDataBits = ham_data_bits(ROW_SLOTS);
  localparam int HamDataBase = SYMBOL_WIDTH * DataSymbols;

  logic [DATA_WIDTH-1:0] old_data;
  logic [DATA_WIDTH-1:0] strobe_mask;
  logic [DATA_WIDTH-1:0] upd_enc_delta_s0;
  logic [ ROW_WIDTH-1:0] enc_upd_delta_s0;

  // Old data from the row
  always_comb begin
    for (int slot = 0; slot < DataSymbols; slot++) begin
      old_data[slot*SYMBOL_WIDTH+:SYMBOL_WIDTH] = mem_upd_row_s0[slot*SLOT_WIDTH+:SYMBOL_WIDTH];
    end
    for (int data_bit = 0; data_bit < HamDataBits; data_bit++) begin
      old_data[HamDataBase+data_bit] =
          mem_upd_row_s0[int'(HAM_DATA_POSITIONS[data_bit])*SLOT_WIDTH+SYMBOL_WIDTH];
    end
  end

  // Strobed change
  always_comb begin
    for (int data_bit = 0; data_bit < DATA_WIDTH; data_bit++) begin
      strobe_mask[data_bit] = mem_upd_strobe_s0[data_bit/SYMBOL_WIDTH];
    end
  end

  assign upd_enc_delta_s0 = (old_data ^ mem_upd_data_s0) & strobe_mask;

  // The delta codeword touches the strobed slots, the check symbols and the parity bits.
  dct_rs_enc #(
      .ROW_SLOTS(ROW_SLOTS),
      .ROW_WIDTH(ROW_WIDTH)
  ) u_delta_enc (
      .mem_enc_data_s0(upd_enc_delta_s0),
      .enc_mem_row_s0 (enc_upd_delta_s0)
  );

  // Pad bits leave as zero whatever the old row held.
  always_comb begin
    upd_mem_row_s0 = mem_upd_row_s0 ^ enc_upd_delta_s0;
    for (int pad = ROW_SLOTS * SLOT_WIDTH; pad < ROW_WIDTH; pad++) begin
      upd_mem_row_s0[pad] = 1'b0;
    end
  end

endmodule
