--top-module dct_sram_sp_tb
rtl/dct_sram_sp.sv
rtl/check/dct_sram_sp_chk.sv
dv/unit/sram/dct_sram_sp_tb.sv
dv/unit/sram/sram_test.cpp
dv/common/dct_sram_dpi.cpp
