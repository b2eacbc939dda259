--top-module dct_mem_tb
rtl/dct_rs_pkg.sv
rtl/dct_pkg.sv
rtl/dct_crc_pkg.sv
rtl/dct_mem_pkg.sv
rtl/dct_rs_enc.sv
rtl/dct_rs_dec.sv
rtl/dct_rs_update.sv
rtl/dct_sram_sp.sv
rtl/dct_mem_slice.sv
rtl/dct_mem_maint.sv
rtl/dct_mem.sv
rtl/check/dct_sram_sp_chk.sv
rtl/check/dct_rs_chk_pkg.sv
rtl/check/dct_rs_dec_chk.sv
rtl/check/dct_rs_update_bind.sv
rtl/check/dct_rs_update_chk.sv
rtl/check/dct_rs_dec_bind.sv
rtl/check/dct_mem_chk.sv
rtl/check/dct_mem_slice_chk.sv
rtl/check/dct_mem_maint_chk.sv
dv/unit/mem/dct_mem_tb.sv
dv/unit/mem/mem_test.cpp
dv/unit/mem/mem_model.cpp
dv/common/dct_sram_dpi.cpp
