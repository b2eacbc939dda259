# m11 picks the larger of the east and west strips with >= instead of >. On a tie both
# choices give the same value, so the mutant is equivalent. CORE 8 keeps the proof small,
# and the changed line does not depend on CORE.

[gold]
read_slang @GOLD@/dct_rs_pkg.sv @GOLD@/dct_pkg.sv @GOLD@/dct_jet_pileup.sv --top dct_jet_pileup -G CORE=8
prep -top dct_jet_pileup
memory_map
opt_clean

[gate]
read_slang @GATE@/dct_rs_pkg.sv @GATE@/dct_pkg.sv @GATE@/dct_jet_pileup.sv --top dct_jet_pileup -G CORE=8
prep -top dct_jet_pileup
memory_map
opt_clean

[strategy simple]
use sat
depth 2
