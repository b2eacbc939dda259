# Bank pointer, commit and drain of dct_cfg_swap, and the bank tag of dct_cal at
# CORE 8, with free commands, free walk results and a legal crossing timing. The
# proof is unbounded (PDR).
[tasks]
prove
reach

[options]
prove: mode prove
reach: mode cover
reach: depth 100

[engines]
prove: abc pdr
reach: smtbmc yices

[script]
read_slang dct_crc_pkg.sv dct_rs_pkg.sv dct_pkg.sv dct_cfg_swap.sv dct_cal_layer.sv dct_cal.sv dct_cfg_swap_fv.sv --top dct_cfg_swap_fv
prep -top dct_cfg_swap_fv

[files]
../../../rtl/dct_crc_pkg.sv
../../../rtl/dct_rs_pkg.sv
../../../rtl/dct_pkg.sv
../../../rtl/dct_cfg_swap.sv
../../../rtl/dct_cal_layer.sv
../../../rtl/dct_cal.sv
dct_cfg_swap_fv.sv
