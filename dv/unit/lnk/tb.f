--top-module dct_lnk
-GCORE=16
rtl/dct_crc_pkg.sv
rtl/dct_rs_pkg.sv
rtl/dct_pkg.sv
rtl/dct_lnk_pkg.sv
rtl/dct_sram_tp.sv
rtl/dct_lnk_hx.sv
rtl/dct_lnk_lane.sv
rtl/dct_lnk_align.sv
rtl/dct_lnk_timing.sv
rtl/dct_lnk_store.sv
rtl/dct_lnk.sv
rtl/check/dct_sram_tp_chk.sv
rtl/check/dct_lnk_hx_chk.sv
rtl/check/dct_lnk_chk.sv
rtl/check/dct_lnk_align_chk.sv
rtl/check/dct_lnk_lane_chk.sv
dv/unit/lnk/lnk_test.cpp
