--top-module dct_mon_tb
rtl/dct_crc_pkg.sv
rtl/dct_rs_pkg.sv
rtl/dct_pkg.sv
rtl/dct_lnk_pkg.sv
rtl/dct_mem_pkg.sv
rtl/dct_mon_counter.sv
rtl/dct_mon_events.sv
rtl/dct_mon.sv
rtl/check/dct_mon_chk.sv
dv/unit/mon/dct_mon_tb.sv
dv/unit/mon/mon_test.cpp
