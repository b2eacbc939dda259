// CRC steps for lane and output frames and for the bank checksum

package dct_crc_pkg;

  localparam int CRC16_W = 16;
  localparam int CRC32_W = 32;
  localparam int CRC16_WORD_W = 64;
  localparam int CRC32_WORD_W = 32;
  localparam logic [CRC16_W-1:0] CRC16_POLY = 16'h1021;
  localparam logic [CRC16_W-1:0] CRC16_INIT = 16'hFFFF;
  localparam logic [CRC32_W-1:0] CRC32_POLY_REFLECTED = 32'hEDB8_8320;
  localparam logic [CRC32_W-1:0] CRC32_INIT = 32'hFFFF_FFFF;
  localparam logic [CRC32_W-1:0] CRC32_XOROUT = 32'hFFFF_FFFF;

  // CRC-16/CCITT-FALSE over one 64-bit word, bit 63 first
  function automatic logic [CRC16_W-1:0] crc16_word(input logic [CRC16_W-1:0] crc_in,
                                                    input logic [CRC16_WORD_W-1:0] word);
    logic [CRC16_W-1:0] crc;
    logic feedback;
    crc = crc_in;
    for (int bit_index = CRC16_WORD_W - 1; bit_index >= 0; bit_index--) begin
      feedback = crc[CRC16_W-1] ^ word[bit_index];
      crc = {crc[CRC16_W-2:0], 1'b0};
      if (feedback) begin
        crc = crc ^ CRC16_POLY;
      end
    end
    return crc;
  endfunction

  // CRC-32/ISO-HDLC over one 32-bit word, least significant byte first, each byte bit 0 first
  function automatic logic [CRC32_W-1:0] crc32_word(input logic [CRC32_W-1:0] crc_in,
                                                    input logic [CRC32_WORD_W-1:0] word);
    logic [CRC32_W-1:0] crc;
    logic feedback;
    crc = crc_in;
    for (int bit_index = 0; bit_index < CRC32_WORD_W; bit_index++) begin
      feedback = crc[0] ^ word[bit_index];
      crc = {1'b0, crc[CRC32_W-1:1]};
      if (feedback) begin
        crc = crc ^ CRC32_POLY_REFLECTED;
      end
    end
    return crc;
  endfunction

endpackage
