# Decoding is proved on an 8-slot row: 5 data and 3 check symbols, Hamming over 8 single
# bits (3 parity, 4 data, overall parity), 44 data bits, 74-bit row with 2 pad bits, by
# k-induction at depth 4, and at depth 3 for two-symbol detection. The first row checked
# there leaves the decoder at step 3, so its base case is trivial and the solver time goes
# to the induction step alone, and a decoder fault shows as a failed induction step
# (UNKNOWN) with its trace. Encoding and the narrow write are proved at the full 28-slot
# row.
# Both are combinational and their XOR trees defeat smtbmc, so ABC collapses each model to
# BDDs, which are small for linear functions, and pdr then proves the constant result
# without a bound.
[tasks]
single
double
symbol
two_symbols
encode combinational
update combinational
reach

[options]
reach: mode cover
reach: depth 5

~reach: mode prove
single: depth 4
double: depth 4
symbol: depth 4
two_symbols: depth 3

[engines]
combinational: abc collapse; strash; pdr
~combinational: smtbmc bitwuzla

[script]
single: read_slang dct_rs_pkg.sv dct_rs_enc.sv dct_rs_dec.sv dct_rs_update.sv dct_rs_codec_fv.sv --top dct_rs_codec_fv -G KIND=0 -G CHECK_ENCODE=0 -G CHECK_UPDATE=0
double: read_slang dct_rs_pkg.sv dct_rs_enc.sv dct_rs_dec.sv dct_rs_update.sv dct_rs_codec_fv.sv --top dct_rs_codec_fv -G KIND=1 -G CHECK_ENCODE=0 -G CHECK_UPDATE=0
symbol: read_slang dct_rs_pkg.sv dct_rs_enc.sv dct_rs_dec.sv dct_rs_update.sv dct_rs_codec_fv.sv --top dct_rs_codec_fv -G KIND=2 -G CHECK_ENCODE=0 -G CHECK_UPDATE=0
two_symbols: read_slang dct_rs_pkg.sv dct_rs_enc.sv dct_rs_dec.sv dct_rs_update.sv dct_rs_codec_fv.sv --top dct_rs_codec_fv -G KIND=3 -G CHECK_ENCODE=0 -G CHECK_UPDATE=0
reach: read_slang dct_rs_pkg.sv dct_rs_enc.sv dct_rs_dec.sv dct_rs_update.sv dct_rs_codec_fv.sv --top dct_rs_codec_fv -G CHECK_ENCODE=0 -G CHECK_UPDATE=0
encode: read_slang dct_rs_pkg.sv dct_rs_enc.sv dct_rs_dec.sv dct_rs_update.sv dct_rs_codec_fv.sv --top dct_rs_codec_fv -G CHECK_DECODE=0 -G CHECK_UPDATE=0 -G ROW_SLOTS=28 -G ROW_WIDTH=256
update: read_slang dct_rs_pkg.sv dct_rs_enc.sv dct_rs_dec.sv dct_rs_update.sv dct_rs_codec_fv.sv --top dct_rs_codec_fv -G CHECK_DECODE=0 -G CHECK_ENCODE=0 -G ROW_SLOTS=28 -G ROW_WIDTH=256
prep -top dct_rs_codec_fv

[files]
../../../rtl/dct_rs_pkg.sv
../../../rtl/dct_rs_enc.sv
../../../rtl/dct_rs_dec.sv
../../../rtl/dct_rs_update.sv
dct_rs_codec_fv.sv
