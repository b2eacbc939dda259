// Codec unit testbench top, driven from C++
module dct_rs_codec_tb
  import dct_rs_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic [  CODEC_DATA_WIDTH-1:0] tb_enc_data_s0,
    output logic [   CODEC_ROW_WIDTH-1:0] enc_tb_row_s0,
    input  logic                          tb_dec_valid_s0,
    input  logic [   CODEC_ROW_WIDTH-1:0] tb_dec_row_s0,
    input  logic [                   7:0] tb_dec_tag_s0,
    output logic                          dec_tb_valid_s2,
    output logic [  CODEC_DATA_WIDTH-1:0] dec_tb_data_s2,
    output logic [   CODEC_ROW_WIDTH-1:0] dec_tb_row_s2,
    output logic                          dec_tb_corrected_s2,
    output logic                          dec_tb_uncorrectable_s2,
    output logic [                   7:0] dec_tb_tag_s2,
    input  logic [   CODEC_ROW_WIDTH-1:0] tb_upd_row_s0,
    input  logic [  CODEC_DATA_WIDTH-1:0] tb_upd_data_s0,
    input  logic [CODEC_STROBE_WIDTH-1:0] tb_upd_strobe_s0,
    output logic [   CODEC_ROW_WIDTH-1:0] upd_tb_row_s0
);

  dct_rs_enc u_enc (
      .mem_enc_data_s0(tb_enc_data_s0),
      .enc_mem_row_s0 (enc_tb_row_s0)
  );

  dct_rs_dec #(
      .TAG_WIDTH(8)
  ) u_dec (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .mem_dec_valid_s0        (tb_dec_valid_s0),
      .mem_dec_row_s0          (tb_dec_row_s0),
      .mem_dec_tag_s0          (tb_dec_tag_s0),
      .dec_mem_valid_s2        (dec_tb_valid_s2),
      .dec_mem_data_s2         (dec_tb_data_s2),
      .dec_mem_row_s2          (dec_tb_row_s2),
      .dec_mem_corrected_s2    (dec_tb_corrected_s2),
      .dec_mem_uncorrectable_s2(dec_tb_uncorrectable_s2),
      .dec_mem_tag_s2          (dec_tb_tag_s2)
  );

  dct_rs_update u_update (
      .mem_upd_row_s0   (tb_upd_row_s0),
      .mem_upd_data_s0  (tb_upd_data_s0),
      .mem_upd_strobe_s0(tb_upd_strobe_s0),
      .upd_mem_row_s0   (upd_tb_row_s0)
  );

endmodule
