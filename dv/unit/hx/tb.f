--top-module dct_lnk_hx
-GCORE=16
rtl/dct_crc_pkg.sv
rtl/dct_rs_pkg.sv
rtl/dct_pkg.sv
rtl/dct_sram_tp.sv
rtl/dct_lnk_hx.sv
rtl/check/dct_sram_tp_chk.sv
rtl/check/dct_lnk_hx_chk.sv
dv/unit/hx/hx_test.cpp
