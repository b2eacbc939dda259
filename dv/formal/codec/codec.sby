# Row codec at 8 slots: 5 data and 3 check symbols, Hamming over 8 single bits (3 parity,
# 4 data, overall parity), 44 data bits, 74-bit row with 2 pad bits. Encoder and narrow
# write at 5 slots (2 data symbols, 1 Hamming data bit, 47-bit row). Decoding is proved by
# k-induction at depth 4. Encoding and the narrow write are combinational, so depth 1 covers them.
[tasks]
single
double
symbol
two_symbols
encode
reach

[options]
reach: mode cover
reach: depth 5

~reach: mode prove
~reach: depth 4
encode: depth 1

[engines]
smtbmc bitwuzla

[script]
single: read_slang dct_rs_pkg.sv dct_rs_enc.sv dct_rs_dec.sv dct_rs_update.sv dct_rs_codec_fv.sv --top dct_rs_codec_fv -G KIND=0 -G CHECK_ENCODE=0 -G CHECK_UPDATE=0
double: read_slang dct_rs_pkg.sv dct_rs_enc.sv dct_rs_dec.sv dct_rs_update.sv dct_rs_codec_fv.sv --top dct_rs_codec_fv -G KIND=1 -G CHECK_ENCODE=0 -G CHECK_UPDATE=0
symbol: read_slang dct_rs_pkg.sv dct_rs_enc.sv dct_rs_dec.sv dct_rs_update.sv dct_rs_codec_fv.sv --top dct_rs_codec_fv -G KIND=2 -G CHECK_ENCODE=0 -G CHECK_UPDATE=0
two_symbols: read_slang dct_rs_pkg.sv dct_rs_enc.sv dct_rs_dec.sv dct_rs_update.sv dct_rs_codec_fv.sv --top dct_rs_codec_fv -G KIND=3 -G CHECK_ENCODE=0 -G CHECK_UPDATE=0
reach: read_slang dct_rs_pkg.sv dct_rs_enc.sv dct_rs_dec.sv dct_rs_update.sv dct_rs_codec_fv.sv --top dct_rs_codec_fv -G CHECK_ENCODE=0 -G CHECK_UPDATE=0
encode: read_slang dct_rs_pkg.sv dct_rs_enc.sv dct_rs_dec.sv dct_rs_update.sv dct_rs_codec_fv.sv --top dct_rs_codec_fv -G CHECK_DECODE=0 -G ROW_SLOTS=5 -G ROW_WIDTH=47
prep -top dct_rs_codec_fv

[files]
../../../rtl/dct_rs_pkg.sv
../../../rtl/dct_rs_enc.sv
../../../rtl/dct_rs_dec.sv
../../../rtl/dct_rs_update.sv
dct_rs_codec_fv.sv
