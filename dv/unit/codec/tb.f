--top-module dct_rs_codec_tb
rtl/dct_rs_pkg.sv
rtl/dct_rs_enc.sv
rtl/dct_rs_dec.sv
rtl/dct_rs_update.sv
rtl/check/dct_rs_chk_pkg.sv
rtl/check/dct_rs_dec_chk.sv
rtl/check/dct_rs_dec_bind.sv
dv/unit/codec/dct_rs_codec_tb.sv
dv/unit/codec/codec_tb.cpp
dv/unit/codec/codec_model.cpp
