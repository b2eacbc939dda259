# m33 changes LANE_COUNT_W < 1 to LANE_COUNT_W <= 1 in the width check of dct_mon, which
# only decides whether elaboration stops with an error. Both versions build the same logic
# for every LANE_COUNT_W above 1, and the mutant refuses LANE_COUNT_W = 1. The proof uses
# the counter widths of the narrow monitor in the unit testbench, and CORE 8 keeps it
# small, since the changed line does not depend on CORE.

[gold]
read_slang @GOLD@/dct_crc_pkg.sv @GOLD@/dct_rs_pkg.sv @GOLD@/dct_pkg.sv @GOLD@/dct_lnk_pkg.sv @GOLD@/dct_mem_pkg.sv @GOLD@/dct_mon_counter.sv @GOLD@/dct_mon_events.sv @GOLD@/dct_mon.sv --top dct_mon -G CORE=8 -G COUNT_W=4 -G LANE_COUNT_W=2
prep -top dct_mon
memory_map
opt_clean

[gate]
read_slang @GATE@/dct_crc_pkg.sv @GATE@/dct_rs_pkg.sv @GATE@/dct_pkg.sv @GATE@/dct_lnk_pkg.sv @GATE@/dct_mem_pkg.sv @GATE@/dct_mon_counter.sv @GATE@/dct_mon_events.sv @GATE@/dct_mon.sv --top dct_mon -G CORE=8 -G COUNT_W=4 -G LANE_COUNT_W=2
prep -top dct_mon
memory_map
opt_clean

# One partition for the whole module. Split by net, the proof took 17 minutes of CPU time
# for a design that is the same on both sides.
[partition *]
merge *

[strategy simple]
use sat
depth 2
