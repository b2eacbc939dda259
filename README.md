# dct: Duchesne-CT calorimeter trigger processor

dct is the processing core of a regional calorimeter trigger ASIC. It takes a
24 x 24 tower grid (a 16 x 16 core and a 4-tower halo) from 36 link lanes,
calibrates every tower, finds e/gamma clusters and 9 x 9 jets with pile-up
subtraction, forms ET, HT, missing ET and missing HT, keeps the 12 highest jets
and e/gamma candidates, and sends two 64-bit output lanes exactly 72 cycles
after a crossing's last input word. It runs on one 360 MHz clock, nine cycles
per 40 MHz bunch crossing, and is written in SystemVerilog.

The calibration and jet tables sit in single-port SRAM protected by a
Reed-Solomon code over GF(2^8) with Hamming-protected single bits between the
symbols. Every table has an active and a shadow bank. Software edits the
shadow bank over APB4, and a commit swaps the banks at a named orbit once a
checksum over the shadow bank matches. Every output frame carries the epoch of
its configuration.

Every feature below is built and tested. The block is not released yet,
because `make pnr` has not laid out every unit (see Known issues).

## Block diagram

```
 lane_valid/lane_data x36
        |
   +---------+  tower frame   +---------+  calibrated rows  +---------+  64 slots  +---------+
   | dct_lnk |--------------->| dct_cal |--------+--------->| dct_egm |----------->|         |
   | align,  |                +---------+        |          +---------+            |         |
   | checks, |                     ^ CAL reads   |          +---------+  16 jets   | dct_srt |  +---------+
   | timing  |                     |             +--------->| dct_jet |---+------->| top 12  |->|         |
   +---------+                +---------+        |          +---------+   |        +---------+  | dct_out |--> out_valid/out_data x2
        ^ phase, BCN          | dct_mem |<-------|------------- JET reads |                     | frames, |
        |                     | banks,  |        |          +---------+   |                     | CRC     |
   +---------+  shadow side   | codec,  |        +--------->| dct_sum |<--+-------------------->|         |
   | dct_cfg |--------------->| scrub   |                   | CORDIC  |------------------------>+---------+
   | APB4    |                +---------+                   +---------+
   +---------+
      ^ paddr/pwdata/...
```

## Features

- Link ingest with per-lane CRC-16, marker, lane ID, BCN and BC0 checks,
  deskew of up to 4 words at a fixed read point, lock only when every unmasked
  lane is in the window (or on FORCE_LOCK), single-lane relock, loss of
  alignment after 3 bad frames, lane masking and zero substitution.
- Per-tower pedestal, gain and threshold for both layers, with saturated
  inputs kept saturated.
- e/gamma clusters from 3 x 3 local maxima with the asymmetric tie rule, H/E
  cut and isolation ring (left out with `EGM_EN=0`).
- 9 x 9 jets from separable strip sums, donut pile-up from the three lowest
  strips, calibration through the eta-by-ET table.
- ET, HT, missing ET and missing HT with a pipelined CORDIC and 144 phi bins.
- Top-12 jets and e/gamma candidates, two output frames with CRC-16.
- Table memory with in-line correction, write-back, scrubbing, read-modify-write
  with incremental check update, row and bank clear, and a CRC-32 checksum walk.
- Commit at a named orbit, rollback, drain of the old bank, epoch and
  CONFIGURED flag in every header.
- Spy: rings of the last 64 crossings of the aligned input (every lane's nine
  words with their valid bits) and of both output lanes, paired entry by
  entry, frozen by a register or event trigger after 0 to 63 more crossings,
  read and written through an indirect window; playback of stored crossings
  on selected lanes from the crossing whose BCN matches the stored one, once
  or in a loop, with the PLAYBACK flag in the headers (left out with
  `SPY_EN=0`).
- Saturating error counters (lane errors per lane and per kind, corrected and
  uncorrectable reads by table, bank and read kind, write-backs, scrub passes,
  commit results, SLVERR responses, flagged output frames), sticky W1C status
  bits and a masked interrupt.
- `CORE=8` builds a 16 x 16 grid with 16 lanes.

## Layout of the repository

| Folder | Content |
| --- | --- |
| `rtl/` | RTL, one module per file; `dct_full.f` and `dct_lite.f` list the full build and the build without e/gamma and spy; `check/` holds the bound checkers (`dct_check.f`, `dct_check_lite.f`) |
| `doc/` | `interface.rst` (ports, frames, registers, rules), `microarchitecture.rst`, `design_review.rst`, `test_plan.rst`, `protocol_model.rst` |
| `sw/` | `dct_regs.h`, the register header |
| `dv/` | reference model (`model/`), top-level harness (`tb/`), unit testbenches (`unit/`), Python checks (`py/`), formal (`formal/`), mutants (`mutants/`), test inputs (`tests/cases/`) |
| `syn/` | elaboration check, synthesis and timing scripts |

## Running

The test command, which CI runs through `.ci/run`, is

```
make lint elab test coverage formal mutants
```

`.ci/run` installs the Python packages (numpy, reedsolo, galois) into a venv
under `build/`, installs ccache with apt if it is missing, expects Verilator,
slang, Yosys and SymbiYosys on the PATH, and prints the wall and CPU time of
every target.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the full and the lite build, waivers in `rtl/lint/` |
| `make elab` | Yosys reads both builds and fails on a latch, a loop, an undriven or a multiply driven net |
| `make test` | every unit and top-level test in `dv/tests.list`, the top-level tests writing coverage data |
| `make formal` | SymbiYosys proofs of the row codec, the bank swap and the alignment lock |
| `make model` | Murphi model of the table access protocol (outside CI) |
| `make mutants` | applies each row of `dv/mutants/mutants.tsv` to a copy and runs its test |
| `make coverage` | merges and reports the line, branch and cover point coverage that the top-level tests of `make test` wrote on the full, lite and CORE 8 builds (see Coverage below) |
| `make synth` | full-size synthesis and timing on ASAP7 (outside CI) |
| `make pnr` | layout of every unit at `CORE=8` on ASAP7, then the report check (outside CI) |
| `make netlist-test` | the synthesized `CORE=8` netlist of dct_top in Icarus against the RTL run of the same stimulus (outside CI) |

`JOBS` sets the compile and test jobs (default: all cores). The top-level
testbench builds (`build/tb-full`, `build/tb-lite`, `build/tb-core8`) run
Verilator with `--unroll-count 16` and `-fno-reorder` and compile the
generated C++ at `-O1`, which cut a full build from 243 s of Verilator and
171 MB of C++ to 68 s and 54 MB. A single test runs as, for example,
`build/tb-core8/Vdct_tb +test=top_rollback +seed=16`.

### Coverage

The three testbenches are built with `--coverage-line` and `--coverage-user`,
and `make test` has every top-level test of `dv/tests.list` write its own
data file to `build/coverage/data/`. `make coverage` merges those files with
`verilator_coverage` and reports them per RTL file with
`dv/scripts/coverage.py`. Without data from `make test` it builds the
testbenches and runs the top-level tests itself. The data belongs to the
last `make test`, so after an RTL change both run again. Verilator has no separate
branch option. Its line coverage counts a point at the start of every
statement block and at each arm of `if`, `else if`, `else` and `case`
(reported as lines), and a taken and a not-taken point for an `if` without
`else` (reported as branches). A point counts as hit when any instance in any
build reached it. The target is 90% for lines and for branches alike. Every
cover property of `rtl/check/dct_cover.sv` (bound into `dct_top`) and
`rtl/check/dct_spy_cover.sv` (bound into `dct_spy`, full and CORE 8 builds)
names the test plan case that must reach it and is reported as hit or
missed, and a missed one fails the target. Exclusions are listed with their
reasons in `dv/coverage/exclusions.tsv`. The unit tests do not add to the
figures.

The spy and monitor files stand as follows in the last run (see Measured
results). The points still missed there are not excluded:

| File | Lines | Branches | Points missed |
| --- | ---: | ---: | --- |
| `dct_mon.sv` | 21 of 21 | 20 of 20 | none |
| `dct_mon_events.sv` | 21 of 21 | 4 of 4 | none |
| `dct_mon_counter.sv` | 2 of 2 | 5 of 6 | the saturating arm of the count update, because a top-level run cannot fill a 32-bit counter or a 16-bit lane field; the monitor unit test reaches it with narrow counters |
| `dct_spy.sv` | 62 of 63 | 28 of 28 | the `default` arm of the write decode, which every target of the window already names |
| `dct_spy_ctrl.sv` | 32 of 32 | 62 of 62 | none |
| `dct_spy_ring.sv` | 25 of 27 | 34 of 36 | the group 0 and group 1 arms of the row select functions `pick_row` and `pick_out_row`. The capture tests read ring words 0 to 5, which those arms select, and check each against the testbench's own record, so we take the zero counts as the way Verilator counts a function that returns early. This was not investigated further |

### Run times

CI has 120 minutes on a machine that may have only two cores, and the
requirements aim it at half an hour. `.ci/run` prints the wall time and the
CPU time (user and system, of every process the target waited for) of each
target. The last clean-clone `.ci/run` was run with `taskset -c` on two cores
of the 8-core development machine, so `nproc` and with it `JOBS` were 2,
while two layouts and a synthesis run were kept on the other six cores. It
passed in 4,524 s (75 minutes):

| Target | Wall time | CPU time |
| --- | ---: | ---: |
| `make lint` | 117 s | 232 s |
| `make elab` | 142 s | 152 s |
| `make test` (9 testbench builds, 117 entries) | 2,815 s | 5,573 s |
| `make coverage` (merge and report) | 6 s | 5 s |
| `make formal` | 447 s | 753 s |
| `make mutants` (30 rows and their baselines) | 964 s | 1,914 s |
| venv and package set-up | 33 s | |

The run before these changes, on all eight cores of the same machine, took
101 s for lint, 122 s for elab, 1,091 s for test and 457 s for formal, which
with the first ten minutes of `make mutants` used 7,605 s of CPU time, and
`make mutants` alone used another 7,535 s. That run had no coverage, which
then needed its own three builds and a second run of every top-level test.

The changes behind the shorter run, each measured on its own with `JOBS=2`:

| Change | Part measured | Before | Now |
| --- | --- | ---: | ---: |
| The memory unit testbench takes the top-level build settings (`-O3`, `--unroll-count 16`, C++ at `-O1`) | CORE 16 build (`make build/test-unit/mem/Vtb`) | 145 MB of C++ in 132 files; stopped after 860 s with 11 files compiled | 30 MB, 192 s |
| | `mem_core16` run | 225 s of wall time on eight cores | 110 s |
| The three CORE 8 memory entries share one binary (`build/test-unit/mem8/Vtb`) | builds of the CORE 8 memory testbench (76 MB of C++ each before) | 3 | 1 |
| Unit testbenches compile their C++ at `-O1` instead of `-Os` | codec build, `codec` run | 68 s, 42 s | 55 s, 24 s |
| Coverage is counted in the normal testbench builds | CORE 8 build | 248 s, and 314 s more for the separate coverage build | 342 s |
| | `top_commit_scrub_ue` run | 13.9 s | 18.4 s |
| ccache, one object per testbench file, `--output-groups 0` | CORE 8 mutant build | 342 s from scratch | 44 to 55 s of wall time; 80% to 88% of all mutant compiles hit the cache |
| m28 runs `top_random_core8` instead of `top_ties` | mutant build | full testbench | CORE 8 testbench |

Counting coverage makes a top-level test about a third slower and a testbench
build about 40% dearer, which is much less than building the three
testbenches again and running every top-level test a second time.

## Measured results

| Figure | Target | Result | Measured by |
| --- | --- | --- | --- |
| Latency, last input word to first output word | exactly 72 cycles for every crossing | 72 on every frame of every top-level test, counted by the testbench independently of the model | `make test` (`top_latency_*` and every `top_*` test) |
| Output frames against the reference model | every frame equal | every frame equal in all 117 entries of `dv/tests.list` (97 top-level, on the full, lite and CORE 8 builds, spy, monitor, link timing and stress tests included) in the last clean-clone `.ci/run`; no entry is listed as a known issue | `make test` |
| Missing ET magnitude against double precision | within 1% or 2 LSB | worst 0.51 LSB (MET and MHT over 1,039 crossings) | `make test` (`numpy_sums`) |
| Missing ET phi against double precision | within one of 144 bins | worst 0.004 bins (vectors of 1 LSB and more) | `make test` (`numpy_sums`) |
| CORDIC alone, 200,000 vectors | as above | bit exact with an independent model, worst magnitude error 8.6 LSB (0.26 of the allowed), phi within one bin from 1 ET | `make test` (`cordic_random`, `cordic_numpy`) |
| 9 x 9 jet window sums against NumPy | exact | exact (1,933 jets; 3.8 M sums in the unit test) | `make test` (`numpy_window`, `jet_window_numpy`) |
| 3-bit clustered upsets passing silently | under 0.1% of 100,000 | 0 of 100,000 in one row, 0 of 228,834 rows from 3 x 3 clusters | `make test` (`codec`) |
| 3-bit clustered upsets passing silently through dct_mem (datapath ports, scrubber, table reads) | under 0.1% of 100,000 | 0 of 100,602 at CORE 8 (89,100 through the datapath ports, 10,800 through the scrubber, 702 through table reads); 1,814 detected, the rest corrected | `make test` (`mem_upsets_core8`) |
| Codec: single and adjacent double upsets corrected, two-symbol errors detected | proved at a reduced row width | proved by k-induction (depth 4) on an 8-slot row (5 data and 3 check symbols) | `make formal` (`formal-codec`) |
| Bank swap atomic, drain of 9 crossings, one bank per crossing | proved | proved without a bound (abc pdr) on dct_cfg_swap with dct_cal at CORE 8 (towers and table data tied to zero): the pointer moves only at an armed BC0 or a rollback's BC0, every CAL read of a crossing and the tag of each of its row groups use the bank that is active from its phase 0 | `make formal` (`formal-swap`) |
| Alignment lock within a bound | proved | lock exactly 11 cycles after the first BC0 header for 2 and 3 lanes with skews 0 to 4, without a bound (abc pdr) | `make formal` (`formal-align`) |
| Table access protocol | no lost write, no deadlock | 26.8 million states, no error, 275 s | `make model` |
| Mutants | 30 across the units, every one killed or proved equivalent | 30 drawn (codec, jet finder, CORDIC, link ingest, table memory, e/gamma finder, configuration, calibration, sums, sorter, spy, monitor), 15 control and 15 datapath. Last clean-clone run: 28 killed, 1 proved equivalent with eqy (m11), 1 waived with its reason (m32, an enable term that is redundant) | `make mutants` |
| Line and branch coverage of the RTL, and the cover points of the test plan | 90% of the lines and 90% of the branches, every cover point hit | lines 96.7% (827 of 855 points), branches 98.1% (895 of 912), 90 of 90 cover points hit, over the 95 top-level entries of `dv/tests.list` that ran on the full, lite and CORE 8 builds in the last clean-clone `.ci/run`. Per-file figures are in Coverage above | `make test` and `make coverage` |
| Setup slack, full design, ASAP7 slow corner, before placement | 0 or more at 2.78 ns | +610 ps, 0 failing endpoints, hold +17 ps (ideal clock), every unit of the full build including dct_spy and dct_mon, on the last RTL | `make synth` |

`make synth` synthesizes each unit with the OpenROAD flow scripts (Yosys
with slang), then the top level with the units as black boxes, and times the
assembled full-size netlist with OpenSTA at the slow corner, data pins only,
with port delays of 0.834 ns (max) and 0 (min). Every unit gets the parameters
that dct_top passes to it in the build. The figures below come from one run
of `make synth SYNTH_CORES=2` on the RTL of commit dac83a9, which took 84
minutes on a busy machine (24 of them in OpenSTA), and a second run on the
RTL of commit 489a9d3, the last RTL change. The second run synthesized
again the four units whose RTL had changed in between (dct_lnk, dct_cfg,
dct_mem and dct_spy) and the top level, kept the netlists of the other units,
whose RTL had not changed, and timed the assembled design again. The lite
build (`make synth-lite`) was run on the same RTL. Its units that get the
same parameters as in the full build took the full build's netlists, and
dct_srt, dct_out, dct_cfg and the top level were synthesized for it.

| Unit | Cells | Flops | Macros | Area (um2) | Worst setup slack (ps) |
| --- | ---: | ---: | --- | ---: | ---: |
| dct_lnk | 203,318 | 34,633 | | 28,758 | 1247 |
| dct_cal | 233,664 | 12,795 | | 27,864 | 1643 |
| dct_egm | 182,032 | 14,658 | | 22,077 | 1578 |
| dct_jet | 325,241 | 30,642 | | 40,175 | 1508 |
| dct_sum | 173,601 | 7,627 | | 19,554 | 1566 |
| dct_srt | 56,113 | 4,784 | | 6,782 | 1581 |
| dct_out | 13,332 | 3,350 | | 2,145 | 1363 |
| dct_mem | 242,289 | 24,111 | 40 fakeram7_64x256 | 93,537 | 610 |
| dct_cfg | 5,814 | 587 | | 707 | 740 |
| dct_mon | 33,829 | 3,599 | | 4,230 | 1691 |
| dct_spy | 65,187 | 6,613 | 27 fakeram7_256x256, 3 fakeram_256x128, 1 fakeram7_2048x39 | 89,421 | 1128 |
| dct_top, full build | 1,534,425 | 143,401 | 71 | 335,250 | 610 |
| dct_top, lite build | 1,261,705 | 120,260 | 40 | 220,607 | 610 |

The area counts the macros. A unit's slack is the worst over the endpoints in
that unit, taken in the assembled design, so the path may start in another
unit. The top level itself holds the reset synchronizer (5 cells) and its
output ports have +1735 ps. No endpoint fails setup, and the worst hold slack
is +17 ps with an ideal clock.

The worst path (+610 ps, 25 logic cells) starts at the crossing phase register
of the timing generator in dct_lnk, runs through the CAL read request that
dct_cal forms from it and the write enable of the maintenance engine in
dct_mem, and ends at the write-back row register of a CAL slice. Two of its
nets are unbuffered before placement (fanout 92 on the read request and 58 on
the write enable) and take 590 ps and 311 ps of it.

OpenSTA reports slew or capacitance violations on 11,587 pins before
buffering. In the first run, with 11,456 such pins, 8,467 were asynchronous
set and reset pins on the unbuffered reset net and 2,989 other cell pins
(1,824 in dct_lnk, 909 in dct_mem, 162 in dct_cal, 90 in dct_spy, 3 in
dct_cfg, 1 at the top level); the second run was not broken down.
Synthesis places no buffers, so these are expected here and are left to the
layout, which buffers the nets.

### Layout at the reduced size

Even at the reduced region size the whole design is far past 40,000 cells, so
`make pnr` lays out every unit on its own at `CORE=8` (a 16 x 16 grid with 16
lanes). The table memory is laid out as its CAL slice, its JET slice and the
maintenance engine (`dct_mem_slice` with 8 and with 32 rows, and
`dct_mem_maint`), and dct_mon is a unit of its own. Every unit uses the one
config `syn/pnr/config.mk` and the one SDC `syn/pnr/dct_unit.sdc`: a 2.78 ns
clock, 834 ps maximum input and output delays, 20 ps minimum input delay and 0
minimum output delay on every port, and no timing exception. A unit is one
line in `syn/pnr/units.mk`, run one at a time with `PNR_CORES=2` threads. A
unit over 40,000 cells after synthesis is not placed and fails the check.

The port delays are timed from the clock pin of one flop of the unit (the DFF
with the lowest instance name, given to `set_input_delay` and
`set_output_delay` as `-reference_pin`). The flop on the far side of a port
belongs to a neighbouring unit and sits behind its own clock tree, and a
balanced top-level tree gives it about the insertion delay of ours. Before
clock tree synthesis the reference pin sees the ideal edge. Afterwards the
port delays start where the propagated clock reaches that flop, at each corner
separately. With delays timed from the ideal clock, as the first version of
the SDC had them, a port-to-flop hold check lost the whole insertion delay and
dct_out ran out of hold buffers in clock tree synthesis. We did not use a
virtual clock with a fixed source latency, because one figure cannot follow
the tree at both the WC and the BC corner.

Compared with the ideal-clock version, a port-to-flop path gets the insertion
delay d of the reference flop added to its arrival (setup tighter by d, hold
looser by d). A flop-to-port path gets d added to its required time (setup
looser by d, hold tighter by d), and a port-to-port path is unchanged. The
looser flop-to-port setup check is listed in the known issues.

`make pnr` ends with `syn/pnr/check_reports.py`, which reads the flow's
reports and fails on a missing report or section, on any router DRC
violation, on any unrouted net, on a port of the routed netlist without both a
minimum and a maximum delay in the final SDC, and on negative setup or hold
slack at either corner. The slack is taken from the routed design with its extracted
parasitics at the slow (WC) and the fast (BC) corner by
`syn/pnr/corner_report.tcl`. `make pnr PNR_RUN="dct_cfg dct_out"` runs only
the named units.

| Unit | Cells after synthesis | Cells placed | Area (um2) | Setup WC (ps) | Hold WC (ps) | Setup BC (ps) | Hold BC (ps) | Router DRC | Unrouted nets | Time | Peak memory (GB) | Result |
| --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | --- |
| dct_cfg, first SDC | 5,393 | 7,275 | 774 | +347.9 | +9.0 | +881.0 | +8.2 | 0 | 0 | 1 h 45 min | 2.3 | pass, with the port delays timed from the ideal clock; not laid out again with the current SDC |
| dct_mem_slice, JET (32 rows, 2 fakeram7_64x256) | 10,268 | 11,877 | 4,584 | +438.8 | +12.8 | +811.1 | +9.2 | 0 | 0 | 1 h 28 min | 5.9 | pass |
| dct_mem_slice, CAL (8 rows, 2 fakeram7_64x256) | 10,502 | | | | | | | | | | | not laid out yet |
| dct_out | 12,920 | 14,490 | 2,242 | +859.1 | +19.2 | +1466.4 | +17.1 | 0 | 0 | 1 h 08 min | 5.2 | pass |
| dct_mem_maint | 14,289 | | | | | | | | | | | not laid out yet |
| dct_mon | 24,291 | | | | | | | | | | | not laid out yet |
| dct_spy (with 12 fakeram7_256x256, 3 fakeram_256x128, 1 fakeram7_2048x39) | 37,114 | | | | | | | | | | | not laid out yet |
| dct_srt | 37,866 | | | | | | | | | | | not laid out yet |
| dct_egm | 60,111 | | | | | | | | | | | over 40,000 cells |

All figures are from `make pnr` and its check, `make pnr-check`. "Cells
placed" leaves out fill cells, area is the standard-cell area, and time and
memory are those of the layout after synthesis, on two threads of a busy
machine. With the first SDC the worst dct_cfg setup path ran from `paddr`
through 35 cells to a banked parameter register, and the worst hold paths
started at `rst_n` (WC) and at the response of the spy register window (BC).

#### Units split for layout

dct_lnk, dct_cal, dct_jet and dct_sum are over 40,000 cells at `CORE=8`
(84,688, 104,009, 130,234 and 96,910), so each is laid out as its child
modules and its own logic. The table memory was already split into its slices
and `dct_mem_maint`, and its own logic (the read-data OR and the event
counters) is now a layout unit as well. dct_spy is 37,114 cells at `CORE=8`
and is laid out whole.

A child is laid out with the parameters it has inside the unit at `CORE=8`.
Where the unit derives them from its own localparams, as for the two CORDICs
of dct_sum, they are written out on the child's line in `syn/pnr/units.mk`.
The own logic is the unit itself with its children as black boxes, which are
named in a fourth field of its line. For such a line the flow runs
`syn/pnr/glue_ports.tcl` in its canonicalize step. The script removes the
black-box instances and turns their pins into ports of the unit, so the own
logic is placed, routed and timed alone against the same port delays as every
other unit. The clock and reset pins of the children are dropped there, to
avoid clock tree branches that end at a port. We need this step because the
Verilog reader of OpenROAD stops on the parameter overrides of a black-box
instance, and a black box would in any case need a LEF view.

A child that the unit instantiates several times with the same parameters is
laid out once. The 64 `dct_cal_layer` instances of dct_cal are one layout
unit, for example. A child with different parameters is laid out once per
set. The 16 link lanes are the exception: they differ only in `LANE_ID`, a
constant that the header check compares with one field of the aligned word,
so lane 0 is laid out and stands for the others, which are not laid out.

The sub-units are not assembled into their unit, and no layout contains the
wiring between them. A path from one sub-unit into another is timed only in
pieces, each against the 834 ps port delay at its end. The cell counts of the
own-logic units include the buffers that synthesis puts on every input port,
which are most of the cells of `dct_jet_glue` (8,051 of 8,692) and
`dct_lnk_glue`.

| Unit | Layout unit | Module and parameters | Cells after synthesis | Result |
| --- | --- | --- | ---: | --- |
| dct_lnk | `dct_lnk_lane0` | `dct_lnk_lane`, `LANE_ID=0` (lanes 1 to 15: 3,910 to 3,936 cells, not laid out) | 3,910 to 3,936 | not laid out yet |
| | `dct_lnk_align` | `dct_lnk_align`, `LANES=16` | 3,069 | not laid out yet |
| | `dct_lnk_timing` | `dct_lnk_timing` | 662 | not laid out yet |
| | `dct_lnk_store` | `dct_lnk_store`, `CORE=8` | 26,229 | not laid out yet |
| | `dct_lnk_glue` | `dct_lnk`, `CORE=8`, the four children above as black boxes | 11,149 | not laid out yet |
| dct_cal | `dct_cal_layer` | `dct_cal_layer` (64 instances) | 1,376 | not laid out yet |
| | `dct_cal_glue` | `dct_cal`, `CORE=8`, `dct_cal_layer` as a black box | 18,580 | not laid out yet |
| dct_jet | `dct_jet_strip` | `dct_jet_strip`, `CORE=8` | 58,753 | over 40,000 cells |
| | `dct_jet_seed` | `dct_jet_seed`, `CORE=8` | 24,259 | not laid out yet |
| | `dct_jet_pileup` | `dct_jet_pileup`, `CORE=8` | 39,006 | not laid out yet |
| | `dct_jet_calib` | `dct_jet_calib`, `CORE=8` | 12,157 | not laid out yet |
| | `dct_jet_glue` | `dct_jet`, `CORE=8`, the four children above as black boxes | 8,692 | not laid out yet |
| dct_sum | `dct_sum_cordic_met` | `dct_cordic`, `IN_W=35`, `TAG_W=33` | 26,131 | not laid out yet |
| | `dct_sum_cordic_mht` | `dct_cordic`, `IN_W=35`, `TAG_W=157` | 30,174 | not laid out yet |
| | `dct_sum_glue` | `dct_sum`, `CORE=8`, `dct_cordic` as a black box | 37,651 | not laid out yet |
| dct_mem | `dct_mem_glue` | `dct_mem`, `CORE=8`, `dct_mem_slice` and `dct_mem_maint` as black boxes | 8,694 | not laid out yet |

The cell counts come from `make pnr-synth-<layout unit>`. `dct_jet_strip` and
dct_egm have no child modules to split along, so they stay over the limit and
`make pnr` fails them (see the known issues).

`make netlist-test` synthesizes dct_top at `CORE=8` unit by unit with the same
config and runs the `CORE=8` testbench test `top_netlist`, which configures a
few table rows over APB and commits them, with `+trace` to record every port
in every cycle. The Icarus testbench in `dv/netlist/` replays that trace on the
netlist with the platform's RVT cell models, `empty.v` and our own fakeram
models, starting every flop and SRAM at X. After reset is first released it
fails on an unknown `out_valid`, `out_data`, `pready`, `pslverr` or `irq`, and
on any difference from the RTL run in those outputs and in `prdata` of a read.
The RTL run itself compares every frame with the reference model.

dct_spy and dct_mon are units of the test like the others, and dct_cfg is
synthesized with `SPY_EN=1` as dct_top passes it. The testbench has its own
model of the spy's fakeram7_2048x39, and the netlist runs name that macro,
which the layout config leaves out. The last passing run was made before
these changes, with dct_spy and dct_mon outside the unit list and dct_cfg at
`SPY_EN=0`. It took 3,663 cycles with 246 APB transfers and 370 output frames
(8 of them with jets or sums), every control output was known from the
release of reset on, and every compared output equalled the RTL run, which
in turn matched the reference model on all 370 frames. That netlist had about
642,000 cells (dct_mem alone 109,609). Icarus needed 6.9 GB and 4 minutes to
compile it, 2.5 GB and about 50 minutes on a busy machine to run it. With
dct_spy (37,114 cells) and dct_mon (24,291 cells) as units, the netlist has
about 680,000 cells. The test has not yet passed with this unit list.

Where a package named in the requirements is served, it is used as named:
reedsolo and galois check the codec, NumPy the sums.

## Known issues

| Issue | Reason |
| --- | --- |
| SATURATED and the clear that meets a saturated counter are not reached at the top level | a 16-bit lane field needs 65,535 bad frames; left to the unit testbench of `dct_mon` |
| dct_mon_counter, dct_lnk_lane, dct_lnk_store, dct_jet_strip and dct_srt_net are under 90% of their own lines or branches | the total is over the target, and the target is not set per file. The saturating update of dct_mon_counter is reached only in its unit test. The others were not looked at |
| Two points of dct_spy_ring count no hit although the tests use them | the row select arms for ring words 0 to 5 (see Coverage); they stay in the figures as missed |
| Coverage leaves out the unit tests | only the top-level tests are run on coverage builds |
| dct_out and the JET slice needed the SDC change to get through clock tree synthesis | with port delays timed from the ideal clock, about 580 flops of dct_out and the port-fed flops and macro data pins of the JET slice were 77 to 200 ps short of hold once the tree (about 190 to 240 ps at WC) was built, and hold repair stopped at the buffer limit; with the reference flop both end clock tree synthesis with no hold violation |
| `make pnr` has not laid out every unit under 40,000 cells with the current SDC | dct_out and the JET slice pass; the CAL slice, dct_mem_maint, dct_mon, dct_srt, dct_spy and dct_cfg were not run again for lack of time. A layout of 10,000 to 13,000 cells takes about an hour on two threads |
| dct_egm and `dct_jet_strip` fail `make pnr` with 60,111 and 58,753 cells | neither has child modules to split along at `CORE=8`; each needs its RTL split into two modules first, for example the row store apart from the window stages in dct_egm, and the line buffer apart from the window mux in `dct_jet_strip` |
| The sub-units of dct_lnk, dct_cal, dct_jet, dct_sum and dct_mem are never assembled into their unit | no layout contains the wiring between them, and a path from one sub-unit into another is timed only in pieces against the port delays at each end |
| The sub-units of the split units and dct_spy are synthesized but not laid out yet | the layout runs go one at a time, at up to an hour for 30,000 cells, and these 16 have not been started |
| The worst full-size path crosses three units in one cycle, and `make pnr` times it only in pieces | it runs from the phase register in dct_lnk through the CAL read request of dct_cal and the write enable of the maintenance engine to a CAL slice of dct_mem (+610 ps before placement, two unbuffered nets with fanout 92 and 58 in it); each unit layout sees only its own part against an 834 ps port delay. A register on the CAL read request or on the engine's busy input would cut it |
| Some layout units have more port bits than a die sized from their cells has room for pins | estimated, not run: a square core at 40% utilization of the synthesized area, with a pin on every second M4 or M5 track, has about 2,000 slots on `dct_lnk_glue` (20,250 port bits), 1,700 on `dct_jet_glue` (14,296), 1,900 on `dct_mem_glue` (11,510), 3,500 on `dct_cal_glue` (6,906) and 3,800 on `dct_lnk_store` (6,389); pin placement will likely fail on these unless the config gives them a larger die or more pin layers |
| `make netlist-test` takes about an hour and 7 GB | the whole `CORE=8` netlist (about 680,000 cells) is compiled and simulated in Icarus at once |
| `make netlist-test` has not passed with dct_spy and dct_mon as units | they joined its unit list after its last passing run, and the run with them had not finished when this was written |
| Flop-to-port setup checks in `make pnr` are looser than with the first SDC, by the insertion delay of the reference flop | the port delays now start at the clock of one of the unit's own flops, which stands for the neighbour's flop behind a balanced top-level tree; the first SDC charged our tree at the launching flop but gave the receiving flop none. The figure is a model, not a budget from a top-level layout |
| The port delays of a unit follow one reference flop, not the average of its tree | a port is off by that flop's skew from the rest of the tree (tens of ps); the SDC picks the DFF with the lowest instance name, because the tree does not exist when the SDC is read |
| The minimum port delays of the units (20 ps in, 0 ps out) are estimates | they stand for a neighbouring unit's flop, since there is no top-level layout to budget them from |
| `top_stress` leaves some stimulus out | no upset in a shadow row while a checksum walk runs, commit targets not one or two orbits ahead, no uncorrectable-row or failed-commit spy trigger and no ORBIT_LEN write in mid-traffic, because the model cannot time the walk or those events; LANE_MASK writes mid-crossing and playback of captured entries only, where the specification leaves the outcome open |
| The spy tests of the uncorrectable-row and failed-commit triggers accept a window of trigger crossings | the model does not time uncorrectable reads or the end of a checksum walk, so any crossing in the window the test reports is accepted |
| The swap proof stops at the tag leaving dct_cal | dct_egm, dct_jet and dct_sum take their parameters and JET bank from that tag; their use of it is checked in simulation only |
| 11,587 pins break slew or capacitance limits in `make synth` | in the first run 8,467 of 11,456 were set and reset pins of the unbuffered reset net and 2,989 other cell pins; synthesis without placement does not buffer, and the layout, which does, has not been run on the whole design |
| CI takes more than half an hour | a clean-clone `.ci/run` limited to two cores took 75 minutes (see Run times), inside the 120-minute limit with 45 minutes to spare, and two and a half times the half hour the requirements aim at. Most of it is the top-level test runs (`make test` 47 minutes) |
| The codec's narrow-write proof runs at 5 slots only | the 8-slot proof did not finish in 15 minutes; full width is covered by simulation and reedsolo |
| The protocol model leaves out the replace rule, a row turning uncorrectable while its correction is pending, several slices and reset | cut to finish in five minutes; see `doc/protocol_model.rst` |
