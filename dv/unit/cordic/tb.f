--top-module dct_cordic
rtl/dct_rs_pkg.sv
rtl/dct_pkg.sv
rtl/dct_cordic.sv
dv/unit/cordic/cordic_test.cpp
