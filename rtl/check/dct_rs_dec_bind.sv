// Decoder checker on every decoder instance
bind dct_rs_dec dct_rs_dec_chk #(
    .ROW_SLOTS(ROW_SLOTS),
    .ROW_WIDTH(ROW_WIDTH),
    .TAG_WIDTH(TAG_WIDTH)
) u_dct_rs_dec_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .mem_dec_valid_s0        (mem_dec_valid_s0),
    .mem_dec_row_s0          (mem_dec_row_s0),
    .mem_dec_tag_s0          (mem_dec_tag_s0),
    .dec_mem_valid_s2        (dec_mem_valid_s2),
    .dec_mem_data_s2         (dec_mem_data_s2),
    .dec_mem_row_s2          (dec_mem_row_s2),
    .dec_mem_corrected_s2    (dec_mem_corrected_s2),
    .dec_mem_uncorrectable_s2(dec_mem_uncorrectable_s2),
    .dec_mem_tag_s2          (dec_mem_tag_s2)
);
