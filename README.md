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
make lint elab test formal mutants
```

`.ci/run` installs the Python packages (numpy, reedsolo, galois) into a venv
under `build/` and expects Verilator, slang, Yosys and SymbiYosys on the PATH.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the full and the lite build, waivers in `rtl/lint/` |
| `make elab` | Yosys reads both builds and fails on a latch, a loop, an undriven or a multiply driven net |
| `make test` | every unit and top-level test in `dv/tests.list` |
| `make formal` | SymbiYosys proofs of the row codec, the bank swap and the alignment lock |
| `make model` | Murphi model of the table access protocol (outside CI) |
| `make mutants` | applies each row of `dv/mutants/mutants.tsv` to a copy and runs its test |
| `make coverage` | line, branch and cover point coverage of every top-level test, merged over the full, lite and CORE 8 builds (see Coverage below) |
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

`make coverage` builds the three testbenches again with `--coverage-line` and
`--coverage-user` (`build/cov-*`), runs every top-level test of
`dv/tests.list` on them, merges the data with `verilator_coverage` and reports
it per RTL file with `dv/scripts/coverage.py`. Verilator has no separate
branch option. Its line coverage counts a point at the start of every
statement block and at each arm of `if`, `else if`, `else` and `case`
(reported as lines), and a taken and a not-taken point for an `if` without
`else` (reported as branches). A point counts as hit when any instance in any
build reached it. The target is 90% for lines and for branches alike. Every
cover property of `rtl/check/dct_cover.sv`, which is bound into `dct_top` and
names the test plan case that must reach it, is reported as hit or missed,
and a missed one fails the target. Exclusions are listed with their reasons
in `dv/coverage/exclusions.tsv`. The unit tests do not add to the figures.

### Run times

Measured with `JOBS=2` and `taskset -c` on two cores of the shared
development machine (8 cores), while other builds kept its load between 17
and 24, so every process got a fraction of a core. The wall times are
therefore two to four times what an idle two-core machine needs, and the CPU
time is the better guide. Targets that did not finish in the measuring
window are given by their parts.

| Target or part | Wall time | CPU time |
| --- | ---: | ---: |
| `make lint` (both builds side by side) | 302 s | 230 s |
| `make elab`, full build (fails, see the known issues) | 148 s | 101 s |
| `make elab`, lite build (fails likewise) | 160 s | 75 s |
| `make formal` (sby runs up to 4 engines on the two cores) | 2,737 s | 885 s |
| full testbench build: Verilator, C++, link | not timed whole | 69 + 321 + 35 s |
| CORE 8 testbench build | 402 s | 220 s |
| coverage builds: CORE 8, then full and lite side by side | 1,045 s, 1,976 s | 314 s, 1,065 s |
| coverage runs: the 20 CORE 8 tests (3 jobs), the 21 full and lite tests (5 jobs) | 74 s, 236 s | 101 s, 701 s |
| one full-build test (`top_smoke`, `top_latency`, `top_commit_random` with 40 commits) | | 5, 10, about 80 s (160 s measured at -Os) |
| `make test`, `make mutants`, `make coverage` whole | not finished | |

A clean-clone `.ci/run` on the same machine with nothing else running, after
the spy and the monitor landed, took 101 s for `make lint`, 122 s for `make
elab`, 1,091 s for `make test` (105 entries) and 457 s for `make formal`
(wall times, all cores). Those targets and the first ten minutes of `make
mutants` used 7,605 s of CPU time. `make mutants` alone, run after them on the
same clone, took 1,965 s and 7,535 s of CPU time (four mutants at a time, one
compile job each).

Before the build settings changed, Verilator alone took 243 s of CPU on the
full build and wrote 171 MB of C++ (54 MB now), and the last clean-clone CI
run took 2,821 s on 8 cores.

## Measured results

| Figure | Target | Result | Measured by |
| --- | --- | --- | --- |
| Latency, last input word to first output word | exactly 72 cycles for every crossing | 72 on every frame of every top-level test, counted by the testbench independently of the model | `make test` (`top_latency_*` and every `top_*` test) |
| Output frames against the reference model | every frame equal | every frame equal in 104 of the 105 entries of `dv/tests.list` in a clean-clone `.ci/run` (full, lite and CORE 8 builds, spy and monitor tests included); `top_spy_reset` on the full build differs after its mid-playback reset (see the known issues) | `make test` |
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
| Mutants | 30 across the units, every one killed or proved equivalent | 30 drawn (codec, jet finder, CORDIC, link ingest, table memory, e/gamma finder, configuration, calibration, sums, sorter, spy, monitor), 15 control and 15 datapath. Last clean-clone run: 28 killed, 1 proved equivalent with eqy (m11), 1 waived with its reason (m32, an enable term that is redundant); m15 and m25 had moved lines, were given their new lines and were run again on their own, both killed | `make mutants` |
| Line and branch coverage of the RTL, and the cover points of the test plan | 90% of the lines and 90% of the branches, every cover point hit | measured before the spy and the monitor landed: lines 95.9% (631 of 658 points), branches 97.4% (701 of 720) over the 41 top-level tests of the three builds then listed, 41 of 43 cover points; the two missed ones (a lane lost and a commit requested while the old bank drains) are hit by `top_drain_lane_loss` and `top_drain_commit`, run alone on the CORE 8 coverage build. Not measured again with the spy, the monitor and their tests | the steps of `make coverage`, run in parts |
| Setup slack, full design, ASAP7 slow corner, before placement | 0 or more at 2.78 ns | +610 ps, 0 failing endpoints, hold +17 ps (ideal clock), every unit of the full build including dct_spy and dct_mon | `make synth` |

`make synth` synthesizes each unit with the OpenROAD flow scripts (Yosys
with slang), then the top level with the units as black boxes, and times the
assembled full-size netlist with OpenSTA at the slow corner, data pins only,
with port delays of 0.834 ns (max) and 0 (min). Every unit gets the parameters
that dct_top passes to it in the build. The figures below are from one run of
`make synth SYNTH_CORES=2` on the RTL of commit dac83a9, which took 84 minutes
on a busy machine, 24 of them in OpenSTA. A unit whose RTL changes after that
commit has to be synthesized again, and the assembled design timed again,
before its row and the dct_top row stand.

| Unit | Cells | Flops | Macros | Area (um2) | Worst setup slack (ps) |
| --- | ---: | ---: | --- | ---: | ---: |
| dct_lnk | 203,201 | 34,619 | | 28,764 | 1082 |
| dct_cal | 233,664 | 12,795 | | 27,864 | 1643 |
| dct_egm | 182,032 | 14,658 | | 22,077 | 1578 |
| dct_jet | 325,241 | 30,642 | | 40,175 | 1508 |
| dct_sum | 173,601 | 7,627 | | 19,554 | 1566 |
| dct_srt | 56,113 | 4,784 | | 6,782 | 1581 |
| dct_out | 13,332 | 3,350 | | 2,145 | 1363 |
| dct_mem | 242,289 | 24,111 | 40 fakeram7_64x256 | 93,537 | 610 |
| dct_cfg | 5,837 | 586 | | 710 | 747 |
| dct_mon | 33,829 | 3,599 | | 4,230 | 1691 |
| dct_spy | 65,187 | 6,613 | 27 fakeram7_256x256, 3 fakeram_256x128, 1 fakeram7_2048x39 | 89,421 | 1088 |
| dct_top, full build | 1,534,331 | 143,386 | 71 | 335,260 | 610 |
| dct_top, lite build | | | | | not run |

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

OpenSTA reports 11,474 slew or capacitance violations on 11,456 pins before
buffering. Of these pins, 8,467 are asynchronous set and reset pins on the
unbuffered reset net, and 2,989 are other cell pins (1,824 in dct_lnk, 909 in
dct_mem, 162 in dct_cal, 90 in dct_spy, 3 in dct_cfg, 1 at the top level).
Synthesis places no buffers, so these are expected here and are left to the
layout, which buffers the nets.

### Layout at the reduced size

Even at the reduced region size the whole design is far past 40,000 cells, so
`make pnr` lays out every unit on its own at `CORE=8` (a 16 x 16 grid with 16
lanes). The table memory is laid out as its CAL slice, its JET slice and the
maintenance engine (`dct_mem_slice` with 8 and with 32 rows, and
`dct_mem_maint`). Every unit uses the one config `syn/pnr/config.mk` and the
one SDC `syn/pnr/dct_unit.sdc`: a 2.78 ns clock, 834 ps maximum input and
output delays, 20 ps minimum input delay and 0 minimum output delay on every
port, and no timing exception. A unit is one line in `syn/pnr/Makefile.inc`,
run one at a time with `PNR_CORES=2` threads. A unit over 40,000 cells after
synthesis is not placed and fails the check.

`make pnr` ends with `syn/pnr/check_reports.py`, which reads the flow's
reports and fails on a missing report or section, on any router DRC
violation, on any unrouted net and on negative setup or hold slack at either
corner. The slack is taken from the routed design with its extracted
parasitics at the slow (WC) and the fast (BC) corner by
`syn/pnr/corner_report.tcl`. `make pnr PNR_RUN="dct_cfg dct_out"` runs only
the named units.

| Unit | Cells after synthesis | Cells placed | Area (um2) | Setup WC (ps) | Hold WC (ps) | Setup BC (ps) | Hold BC (ps) | Router DRC | Unrouted nets | Result |
| --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | --- |
| dct_cfg | 5,393 | 7,275 | 774 | +347.9 | +9.0 | +881.0 | +8.2 | 0 | 0 | pass |
| dct_mem_slice, JET (32 rows, 2 fakeram7_64x256) | 10,213 | | | | | | | | | not laid out yet |
| dct_mem_slice, CAL (8 rows, 2 fakeram7_64x256) | 10,502 | | | | | | | | | not laid out yet |
| dct_out | 13,148 | | | | | | | | | fails in clock tree synthesis: hold repair stops at the buffer limit with 2,948 buffers and -96 ps left |
| dct_mem_maint | 14,289 | | | | | | | | | not laid out yet |
| dct_srt | 37,866 | | | | | | | | | not laid out yet |
| dct_egm | 60,111 | | | | | | | | | over 40,000 cells |
| dct_lnk | 84,688 | | | | | | | | | over 40,000 cells |
| dct_sum | 96,910 | | | | | | | | | over 40,000 cells |
| dct_cal | 104,009 | | | | | | | | | over 40,000 cells |
| dct_jet | 130,234 | | | | | | | | | over 40,000 cells |

All figures are from `make pnr`. "Cells placed" leaves out fill cells, and
area is the standard-cell area. The worst dct_cfg setup path runs from
`paddr` through 35 cells to a banked parameter register. The worst hold paths
start at `rst_n` (WC) and at the response of the spy register window (BC). The
layout of dct_cfg took 1 h 45 min on two threads of a busy machine and peaked
at 2.3 GB.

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
| `top_spy_reset` fails on the full build | after the reset in mid-playback the design locks one orbit before the model does (output headers carry orbit 1 where the model expects 0) and every later frame differs in its orbit and CRC; the CORE 8 entry passes. The likely cause is the two cycles after the post-reset clear in which the design already looks for BC0 and the model does not, which a BC0 header of the running lanes can hit; not confirmed |
| SATURATED and the clear that meets a saturated counter are not reached at the top level | a 16-bit lane field needs 65,535 bad frames; left to the unit testbench of `dct_mon` |
| `make coverage` is not in the CI command | it builds the three testbenches again with coverage and runs every top-level test a second time, about 20 more minutes on two cores, and CI without it already runs past the half hour of the requirements (see Run times); it runs as its own target |
| Coverage is not measured with the spy and the monitor | `make coverage` was last run in parts before those units and their tests landed, so dct_spy and dct_mon have no coverage figure yet |
| Coverage leaves out the unit tests | only the top-level tests are run on coverage builds |
| dct_out fails `make pnr` in clock tree synthesis | about 580 flops take input ports directly, and the 20 ps minimum input delay, timed from an ideal clock, leaves them about 100 ps short of hold once the clock tree adds its latency; the minimum input delay should include the sending unit's clock latency, which is not yet decided |
| `make pnr` has laid out dct_cfg only | the CAL and JET slices, dct_mem_maint and dct_srt are under 40,000 cells but were not run for lack of time (dct_cfg alone took 1 h 45 min) |
| dct_egm, dct_lnk, dct_sum, dct_cal and dct_jet are not laid out | 60,111 to 130,234 cells each at `CORE=8`, over the 40,000-cell limit of one layout run; they need a finer split |
| `make netlist-test` takes about an hour and 7 GB | the whole `CORE=8` netlist (about 680,000 cells) is compiled and simulated in Icarus at once |
| dct_spy and dct_mon are not in `make pnr` | they were built while the layout runs went on; each joins `make pnr` with one line in `syn/pnr/Makefile.inc` |
| `make netlist-test` has not passed with dct_spy and dct_mon as units | they joined its unit list after its last passing run, and the run with them had not finished when this was written |
| The lite build has not been through `make synth` with the current RTL | only the full build was run after the last RTL changes, for lack of time |
| The dct_mem glue outside the slices and the engine (read-data OR, event counters) is not laid out | only the slices and dct_mem_maint are layout units |
| The minimum port delays of the units (20 ps in, 0 ps out) are estimates | they stand for a neighbouring unit's flop, since there is no top-level layout to budget them from |
| The cycle in which a new ORBIT_LEN applies is not specified | the RTL takes it when word 8 of the previous crossing is in the alignment register, the model when word 0 reaches the alignment point; a write right at a crossing boundary may differ by one cycle, and a write in the 3 cycles before a playback decision can make the spy predict the wrong BCN for that decision |
| The first cycle whose lane words are used after the post-reset clear is not stated exactly | the RTL starts looking for BC0 two cycles before the model does; tests keep BC0 headers away from the end of the clear |
| The old `wb_dropped` field of `mem_mon_event` is 5 bits | a bank clear that drops corrections in more than 31 slices in one cycle would wrap it; only the memory unit testbench reads that field, and the monitor counts from `mem_mon_counts` |
| Two pending upsets in one SRAM position are not tested at the top level | the monitor model assumes one pending upset per position, so the write-back replace rule is covered only by the memory unit tests |
| The spy tests of the uncorrectable-row and failed-commit triggers accept a window of trigger crossings | the model does not time uncorrectable reads or the end of a checksum walk, so any crossing in the window the test reports is accepted |
| The swap proof stops at the tag leaving dct_cal | dct_egm, dct_jet and dct_sum take their parameters and JET bank from that tag; their use of it is checked in simulation only |
| 11,456 pins break slew or capacitance limits in `make synth` | 8,467 of them are set and reset pins of the unbuffered reset net and 2,989 other cell pins; synthesis without placement does not buffer, and the layout, which does, has not been run on the whole design |
| CI takes more than half an hour, and is not yet well inside its limit on two cores | a clean-clone `.ci/run` on the 8-core development machine took 1.7 min for lint, 2 min for elab, 18 min for test and 7.6 min for formal, and those four and the first ten minutes of `make mutants` used 7,605 s of CPU time, so on two cores they alone need about an hour; `make mutants` used another 7,535 s of CPU time, so a two-core run would take about two hours, at the limit; the whole run on two cores was not measured |
| The codec's narrow-write proof runs at 5 slots only | the 8-slot proof did not finish in 15 minutes; full width is covered by simulation and reedsolo |
| The protocol model leaves out the replace rule, a row turning uncorrectable while its correction is pending, several slices and reset | cut to finish in five minutes; see `doc/protocol_model.rst` |
