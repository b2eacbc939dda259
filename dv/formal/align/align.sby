# Lock of dct_lnk_align at two and three lanes, skews 0 to 4, free mask, resync,
# FORCE_LOCK, bank clear and drain. The proof is unbounded (PDR). ABC ORs the assertions
# into one output first, so pdr proves them together instead of time-slicing between
# them, and CTG handling (-c) keeps its clauses short.
[tasks]
two_lanes
three_lanes
reach

[options]
two_lanes: mode prove
three_lanes: mode prove
reach: mode cover
reach: depth 20

[engines]
two_lanes: abc orpos; pdr -c
three_lanes: abc orpos; pdr -c
reach: smtbmc yices

[script]
two_lanes: read_slang dct_crc_pkg.sv dct_rs_pkg.sv dct_pkg.sv dct_lnk_pkg.sv dct_lnk_align.sv dct_lnk_align_fv.sv --top dct_lnk_align_fv -G LANES=2
three_lanes: read_slang dct_crc_pkg.sv dct_rs_pkg.sv dct_pkg.sv dct_lnk_pkg.sv dct_lnk_align.sv dct_lnk_align_fv.sv --top dct_lnk_align_fv -G LANES=3
reach: read_slang dct_crc_pkg.sv dct_rs_pkg.sv dct_pkg.sv dct_lnk_pkg.sv dct_lnk_align.sv dct_lnk_align_fv.sv --top dct_lnk_align_fv -G LANES=3
prep -top dct_lnk_align_fv
techmap t:$shiftx
setundef -anyseq

[files]
../../../rtl/dct_crc_pkg.sv
../../../rtl/dct_rs_pkg.sv
../../../rtl/dct_pkg.sv
../../../rtl/dct_lnk_pkg.sv
../../../rtl/dct_lnk_align.sv
dct_lnk_align_fv.sv
