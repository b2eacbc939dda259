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

This is release 1.0. Every feature below is built and tested, and the
known-issues list holds no missing feature and no known data corruption or
hang. One sign-off target is not met: `make pnr` has laid out and passed 14 of
its 33 layout units, and the others have not been laid out (see Known
issues).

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

Besides the bound checkers and the SRAM backdoors, the exclusions are the
constant functions that Verilator evaluates at elaboration, the `if` arms of two dct_spy_ring functions that end
in `return` (Verilator 5.052 removes the counter of such an arm as dead code
behind the return, so the arm never counts) and the saturating update of
dct_mon_counter, which only the monitor unit tests reach. An exclusion of a
function or an arm fails `make coverage` when one of its points is hit or its
code is gone. The test plan (Cover points) gives the details.

In the clean-clone run on commit 662e149 every RTL file is at 100% of its own
lines and branches after the exclusions, except these two. The points they
miss are not excluded:

| File | Lines | Branches | Points missed |
| --- | ---: | ---: | --- |
| `dct_cfg.sv` | 113 of 117 | 54 of 56 | the `default` arms of the register decode, the read mux, the parameter update and the APB state, which every value of their selector already names |
| `dct_spy.sv` | 62 of 63 | 28 of 28 | the `default` arm of the write decode, which every target of the window already names |

Six files were under 90% of their own lines or branches before the
exclusions of constant functions and `return` arms were written. The
exclusions were chosen on 39 of the then 45 CORE 8 entries of
`dv/tests.list` and then checked on the whole list by the clean-clone run,
which showed one of them wrong: the relock arm without a frame check in
dct_lnk_lane had been excluded as unreachable, but the full-build entries
`mon_random_full` and `top_spy_no_bcn` reach it, and `make coverage` failed on
that. The exclusion is gone, and the arm counts as hit.

### Run times

CI has 120 minutes on a machine that may have only two cores, and the
requirements aim it at half an hour. `.ci/run` prints the wall time and the
CPU time (user and system, of every process the target waited for) of each
target. The last clean-clone `.ci/run` ran on commit 662e149 with
`taskset -c` on four cores of the 8-core development machine (`nproc` and
`JOBS` were 4), an empty HOME and no standard input, while a full-size
synthesis, a netlist test and three layouts shared the machine. It passed
every target in 3,723 s (62 minutes): lint 213 s, elab 162 s, test 1,911 s
(142 of 142 entries), coverage 10 s (lines 867 of 872, branches 911 of 913,
90 of 90 cover points), formal 501 s and mutants 882 s (28 killed, 1 proved
equivalent, 1 waived). It used 10,075 s of CPU time, so on two cores the same
run would take at least 84 minutes, inside the 120-minute limit; it was not
measured there this round. The commits after 662e149 change the README and
the engines of two formal tasks (see Measured results), with which
`make formal` on its own passed in 455 s of CPU time against 800 s in that
run.

| Target | Wall time, 4 cores (commit 662e149) | CPU time | Wall time, 4 cores (commit 55c93f4) | CPU time | Wall time, 2 cores (commit 489a9d3) | CPU time |
| --- | ---: | ---: | ---: | ---: | ---: | ---: |
| `make lint` | 213 s | 222 s | 101 s | 199 s | 117 s | 232 s |
| `make elab` | 162 s | 124 s | 110 s | 116 s | 142 s | 152 s |
| `make test` (9 testbench builds; 142, 120 and 117 entries) | 1,911 s | 5,610 s | 1,619 s | 5,693 s | 2,815 s | 5,573 s |
| `make coverage` (merge and report) | 10 s | 10 s | 6 s | 5 s | 6 s | 5 s |
| `make formal` | 501 s | 800 s | 303 s | 500 s | 447 s | 753 s |
| `make mutants` (30 rows and their baselines) | 882 s | 3,309 s | 845 s | 3,195 s | 964 s | 1,914 s |

The two-core run on commit 489a9d3 passed in 4,524 s (75 minutes), with
`nproc` and `JOBS` at 2 and two layouts and a synthesis run on the other six
cores. Since then the test list has grown by 25 entries, and `make mutants`
finds fewer objects in the compiler cache after the RTL changes to dct_egm,
`dct_jet_strip` and dct_cfg.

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

#### Where the CPU time goes

The figures below are CPU time (user and system) on the 8-core development
machine while two layouts and other builds ran beside them, with the load
average between 25 and 50 and the memory at times short. Under that load the
same work costs more CPU time than on a quiet machine (two runs of one test
took 0.1 s and 43 s of system time), so they are good for shares and
comparisons and too high as absolute figures. They were taken on commit
7dace81 with `JOBS=2` and an empty `build/`, and the whole `.ci/run` was not
run.

| Part | Command | CPU time |
| --- | --- | ---: |
| Every testbench build of `make test` (three top-level, nine unit), empty compiler cache | `make -k -j2 JOBS=2 test-bins` | 1,894 s |
| Verilator alone, top-level builds full, lite and CORE 8 | the same, `verilate.log` | 60 s, 55 s, 31 s |
| Testbench and model C++ of one top-level build at `-O2`, 21 files | `g++` file by file | 91 s |
| 22 unit entries of `dv/tests.list` | `run_tests.py --only ...` | 510 s |
| 98 top-level entries | `run_tests.py --only ... --coverage-dir ...` | 4,052 s |
| 16 spy entries among them | the same | 2,712 s |
| `make formal`, 12 proofs | `make formal` | 1,085 s |
| One top-level mutant with its baseline, warm compiler cache | `make mutants MUTANT_IDS=m27 JOBS=2` | 65 s |

The full-build entries took 2,508 s of the top-level time, the CORE 8 entries
1,311 s and the lite entries 239 s. The spy tests read the rings back through
the APB window, and the full build simulates a few hundred cycles a second,
so the three full-build capture tests alone took 994 s. The longest unit entries
are `mem_upsets_core8` (106 s), `mem_core16` (95 s) and `codec_python` (75 s).
Every entry's figure is in `dv/test_costs.tsv`.

The proofs took, in seconds of process time as SymbiYosys reports it: codec
`single` 24, `symbol` 28, `reach` 33, `encode` 41, `update` 43, `double` 92
and `two_symbols` 199, swap `prove` 15 and `reach` 73, align `reach` 2,
`two_lanes` 178 and `three_lanes` 761. The align proofs now OR their
assertions into one output and run pdr with its CTG option, and the codec's
two-symbol detection is proved by induction at depth 3, which cut those three
tasks by 42% to 58% of their CPU time, each measured alone twice. The whole
`make formal` then passed in 455 s of CPU time (user), on commit f79c18e.

A profile of `top_random` (perf, CORE 8 and full build) puts 85% to 90% of
the time in the Verilated design, 6% to 7% in the model's row decoder and
3% in Verilator's checks of whether assertions are on, and the rest of the
model and the testbench under 3%. So the CPU time of the tests is nearly all
simulation of the design, and there is little to gain in the testbench. A
word-wise field access in the model's codec did not change the CPU time of
`top_random` on the full build (21.3 s before and after), and it was not
kept.

The runners now report what each part costs and schedule by it:

- `run_tests.py` prints the wall and CPU time of every entry and of the whole
  run, writes them to `build/test/results.tsv`, and starts the entries in the
  order of `dv/test_costs.tsv`, longest first. An entry missing from that list
  counts as the longest. After a change that moves an entry's cost a lot, the
  list is written again with `python3 dv/scripts/run_tests.py dv/tests.list
  --jobs 2 --write-costs dv/test_costs.tsv`.
- `dv/mutants/run.py` prints the CPU time of every row and of the whole run
  and starts the rows of the longest tests first.
- A mutant baseline takes the verdict of `make test` for its test when no file
  of the tree has changed since that run began, so the ten baseline tests
  (180 s of CPU time) no longer run twice in CI. Run on its own, `make
  mutants` still runs them.

Replayed on the measured costs, starting the longest entries first shortens
the entries of `make test` by only 4 s on two jobs (2,284 s against 2,288 s
in the order of the list) and by 56 s on four, because enough short entries
already followed the long ones in the list. The whole run is still about 10,000 s of CPU
time on this machine (test 6,461 s and formal 1,085 s measured here, lint and
elab 384 s and mutants 1,900 s to 3,200 s in the last clean-clone runs), which
is over 80 minutes on two cores, so the 55-minute aim is not met.

Two build options were measured and not taken:

| Option | Measured | Result |
| --- | --- | --- |
| Generated C++ at `-O2` instead of `-O1` | three CORE 8 files of 1.0 to 1.5 MB | 35.5 s against 19.1 s of compile time; simulation speed not measured |
| Verilator `-fno-inline` for the CORE 8 testbench | build and `top_random_core8` | 29 MB of C++ in 430 files against 39 MB in 59; 551 s of build time on the loaded machine, with no same-day figure of the inlined build to set beside it; the run took 10.5 s against 11.0 s with the same frames, but 66 of 4,598 coverage points changed between hit and missed, which needs a full coverage run before it can be used |

## Measured results

| Figure | Target | Result | Measured by |
| --- | --- | --- | --- |
| Latency, last input word to first output word | exactly 72 cycles for every crossing | 72 on every frame of all 120 top-level entries (minimum and maximum 72 in each), counted by the testbench independently of the model | `make test` (`top_latency_*` and every `top_*` test) |
| Output frames against the reference model | every frame equal | every frame equal in all 142 entries of `dv/tests.list` (120 top-level, on the full, lite and CORE 8 builds, spy, monitor, link timing, rollback, contention and stress tests included), 369,633 frames with 0 mismatched, in the clean-clone `.ci/run` on commit 662e149; no entry is listed as a known issue | `make test` |
| Reconfiguration under full traffic | 200 random commits, no crossing dropped, none mixing epochs | 200 of 200 commits swapped (five seeds of 40 in the full build), every frame of both output lanes equal to the model, epoch included (35,255 frames), with a lane losing alignment across every third swap; 15 of 15 more in the lite build | `make test` (`top_commit_random`, `top_commit_random_s2` to `_s5`, `top_commit_random_lite`) |
| Missing ET magnitude against double precision | within 1% or 2 LSB | worst 0.51 LSB (MET and MHT over 1,039 crossings) | `make test` (`numpy_sums`) |
| Missing ET phi against double precision | within one of 144 bins | worst 0.004 bins (vectors of 1 LSB and more) | `make test` (`numpy_sums`) |
| CORDIC alone, 200,000 vectors | as above | bit exact with an independent model, worst magnitude error 8.6 LSB (0.26 of the allowed), phi within one bin from 1 ET | `make test` (`cordic_random`, `cordic_numpy`) |
| 9 x 9 jet window sums against NumPy | exact | exact (1,933 jets; 3.8 M sums in the unit test) | `make test` (`numpy_window`, `jet_window_numpy`) |
| 3-bit clustered upsets passing silently | under 0.1% of 100,000 | 0 of 100,000 in one row, 0 of 228,834 rows from 3 x 3 clusters | `make test` (`codec`) |
| 3-bit clustered upsets passing silently through dct_mem (datapath ports, scrubber, table reads) | under 0.1% of 100,000 | 0 of 100,602 at CORE 8 (89,100 through the datapath ports, 10,800 through the scrubber, 702 through table reads); 1,814 detected, the rest corrected | `make test` (`mem_upsets_core8`) |
| Codec: single and adjacent double upsets corrected, two-symbol errors detected | proved at a reduced row width | decoding proved by k-induction on an 8-slot row (5 data and 3 check symbols), at depth 4 and at depth 3 for the two-symbol detection; encoding and the narrow write proved without a bound (ABC BDD collapse, then pdr) on the full 28-slot, 256-bit row: the encoder's row is a codeword carrying its data, and a narrow write over a codeword equals a fresh encode of the merged data | `make formal` (`formal-codec`) |
| Bank swap atomic, drain of 9 crossings, one bank per crossing | proved | proved without a bound (abc pdr) on dct_cfg_swap with dct_cal at CORE 8 (towers and table data tied to zero): the pointer moves only at an armed BC0 or a rollback's BC0, every CAL read of a crossing and the tag of each of its row groups use the bank that is active from its phase 0, and the read request that dct_cal registers a cycle ahead equals the one the live phase gives (proof run again on commit 7d738f2) | `make formal` (`formal-swap`) |
| Alignment lock within a bound | proved | lock exactly 11 cycles after the first BC0 header for 2 and 3 lanes with skews 0 to 4, without a bound (abc pdr) | `make formal` (`formal-align`) |
| Table access protocol | no lost write, no deadlock, each run under five minutes | no error in the 4 runs, CPU time on one thread: CAL slice with one upset and reset (6.8 million states, 241 s), JET slice with one upset and reset (7.6 million, 273 s), CAL and JET slices with a stuck cell and one more upset (4.3 and 4.4 million, 134 s and 136 s); a correctable row read by the datapath is written back within 3 crossings; the walk of an ended commit runs on to its last row, and with ROLLBACK allowed during it the CAL run finds the hang of the port in 105 steps (`top_rollback_walk`) | `make model` |
| Mutants | 30 across the units, every one killed or proved equivalent | 30 drawn (codec, jet finder, CORDIC, link ingest, table memory, e/gamma finder, configuration, calibration, sums, sorter, spy, monitor), 15 control and 15 datapath. Clean-clone run on commit 662e149: 28 killed, 1 proved equivalent with eqy (m11), 1 waived with its reason (m32, an enable term that is redundant) | `make mutants` |
| Line and branch coverage of the RTL, and the cover points of the test plan | 90% of the lines and 90% of the branches, every cover point hit | lines 99.4% (867 of 872 points), branches 99.8% (911 of 913), 90 of 90 cover points hit, over the 120 top-level entries of `dv/tests.list` on the full, lite and CORE 8 builds in the clean-clone `.ci/run` on commit 662e149, with the 38 exclusions of `dv/coverage/exclusions.tsv` | `make test` and `make coverage` |
| Layout of every unit at `CORE=8`, ASAP7, 360 MHz | every net routed, no router DRC violation, no negative setup or hold slack at the slow and the fast corner | 14 of the 33 layout units pass, 19 are not laid out and none failed its check; over the 14 the smallest setup slack is +292.8 ps (WC, `dct_egm_store_last`) and the smallest hold slack +9.2 ps (BC, JET slice), with 0 router DRC and 0 unrouted nets. Per unit in Layout at the reduced size | `make pnr` |
| Synthesized netlist at `CORE=8`, started from X in Icarus | passes one top-level test, every control output known after reset | passed: 370 output frames, 246 APB transfers and every `prdata` of a read equal to the RTL run, which matched the model; `out_valid`, `out_data`, `pready`, `pslverr` and `irq` known from the release of reset on (684,247 cells, final RTL) | `make netlist-test` |
| Setup slack, full design, ASAP7 slow corner, before placement | 0 or more at 2.78 ns | +716 ps, 0 failing endpoints, hold +17 ps (ideal clock), every unit of the full build including dct_spy and dct_mon (1,592,172 cells), on the final RTL; lite build +692 ps (1,265,285 cells) | `make synth` and `make synth-lite` |

`make synth` synthesizes each unit with the OpenROAD flow scripts (Yosys
with slang), then the top level with the units as black boxes, and times the
assembled full-size netlist with OpenSTA at the slow corner, data pins only,
with port delays of 0.834 ns (max) and 0 (min). Every unit gets the parameters
that dct_top passes to it in the build, and a unit keeps its child modules
as separate modules (`SYNTH_HIERARCHICAL=1`). The figures below come from
`make synth` (`SYNTH_CORES=3`) run from scratch on the RTL of commit 3946c93,
which the final tree has unchanged. The unit syntheses and the timing run took
about an hour of wall time on a machine shared with layouts, a netlist test and
a CI run. `make synth-lite` then synthesized and timed the lite build from
scratch on the same RTL in 28 minutes. dct_cfg changed after its layout in
Layout at the reduced size was run.

| Unit | Cells | Flops | Macros | Area (um2) | Worst setup slack (ps) |
| --- | ---: | ---: | --- | ---: | ---: |
| dct_lnk | 203,318 | 34,633 | | 28,758 | 1247 |
| dct_cal | 233,498 | 12,799 | | 27,858 | 1466 |
| dct_egm | 236,187 | 14,658 | | 27,713 | 1603 |
| dct_jet | 329,059 | 30,642 | | 41,265 | 1647 |
| dct_sum | 173,601 | 7,627 | | 19,554 | 1567 |
| dct_srt | 56,113 | 4,784 | | 6,782 | 1581 |
| dct_out | 13,332 | 3,350 | | 2,145 | 1363 |
| dct_mem | 242,289 | 24,111 | 40 fakeram7_64x256 | 93,537 | 1257 |
| dct_cfg | 5,785 | 588 | | 706 | 716 |
| dct_mon | 33,829 | 3,599 | | 4,230 | 1688 |
| dct_spy | 65,156 | 6,613 | 27 fakeram7_256x256, 3 fakeram_256x128, 1 fakeram7_2048x39 | 89,420 | 1076 |
| dct_top, full build | 1,592,172 | 143,406 | 71 | 341,968 | 716 |
| dct_top, lite build | 1,265,285 | 120,265 | 40 | 221,687 | 692 |

dct_egm was 182,032 cells and 22,077 um2 as one module. Split into child
modules for layout it is 236,187 cells with the same 14,658 flops, and
dct_jet grew by 3,818 cells with its strip split. Two effects of synthesis
cause the growth. Neither changes the logic.

The first is in yosys. `wreduce` narrows each add of a sum tree to its
natural width, visiting the cells in the order of their names, and it does
not visit the next add again after narrowing an output. Where the next add
came first, it keeps the narrowed partial sum as a zero-extended input, and
`alumacc` then no longer merges the two adds into one multi-operand adder. That
part of the tree becomes a carry-propagate adder (AOI21, OAI21 and NOR2 in the
Kogge-Stone map) in place of a carry-save stage (XOR2 and MAJ). The split
changed the cell names and with them the outcome. It hit the flat synthesis
of the split RTL (204,545 cells) and, at full size, part of the sums in
`dct_egm_column` and `dct_egm_cand`, as a run of the flow's hierarchical
steps by hand up to `alumacc` shows, while the children synthesized alone at
`CORE=8` happened to keep every merge.

The strip sums of `dct_jet_strip_row` now declare every partial sum at its
natural width, so the narrowing has nothing left to do there. Synthesized flat
at `CORE=8`, `dct_jet_strip` went from 62,072 to 57,323 cells (58,753 as one
module), and the row unit alone from 19,326 to 19,440. The new sums were
proven equal to the old ones with yosys (`equiv_make`, `equiv_simple` and
`equiv_induct` at `CORE=8` and `CORE=16`). The same rewrite of the sums of
`dct_egm_column` and `dct_egm_cand` was tried and not kept, because the ring
trees of the window sums, which subtract the 3x3 sum and keep only the low
bits, still lost merges and moved the loss elsewhere. At `CORE=8`, with both
rewritten, dct_egm synthesized flat went from 65,795 to 60,861 cells (60,111
as one module), but `dct_egm_cand` alone from 30,786 to 32,192, and the full
size (`make build/synth/full/dct_egm.v`) from 236,187 to 238,243. With only
the column sums rewritten, the flat count rose to 79,653. These counts come
from `make pnr-synth-<name>`, with a one-line `PNR_UNITS` and no black boxes
for the flat runs, and the e/gamma RTL is unchanged.

The second is in ABC and stays. The flow's area script (`ABC_AREA=1`) has
no delay target in its `map` step, so the `-D 2780` that yosys passes is not
used, and ABC maps each module for its own shortest delay, recovering area
only off that module's critical path. In the whole module the long adder
paths left the muxes and flop enables with slack, and they were mapped small.
A child made only of shallow logic, such as a line buffer of `dct_jet_strip`,
is mapped almost entirely for speed. For the tower line buffer
(`dct_jet_strip_tower`), yosys and ABC run by hand on its netlist before ABC
give 22,684 cells with the flow's script, 17,756 with `map -D 2780` in the
same script and 17,608 with a plain area map (`strash` and `map -a`, no
buffering). The three line buffers run the same way in one module, with the
row stages as a black box, give 50,273 cells, exactly the sum of their
separate counts, so it is the deep logic of the row stages, not the number of
modules, that makes the difference. Flat, the split `dct_jet_strip` is 57,323
cells, and its four children alone add up to 69,713. The row-store slices of
dct_egm are logic of the same kind and were not run this way. The RTL cannot
give ABC a delay target, and the flow's scripts are left as they are.

The area counts the macros. A unit's slack is the worst over the endpoints in
that unit, taken in the assembled design, so the path may start in another
unit. The top level itself holds the reset synchronizer (5 cells) and its
output ports have +1737 ps. No endpoint fails setup, and the worst hold slack
is +17 ps with an ideal clock.

The worst path (+716 ps) starts at the APB address input, which takes 834 ps
of the period as its input delay, and runs through the register decode of
dct_cfg (a CANCEL write, which now also checks the swap flip) into the
checksum register of dct_cfg_swap. Before the CANCEL check and the other
dct_cfg changes of this release, the same path had +853 ps on the RTL of
commit 7d738f2.

Until the last RTL change the worst path (+610 ps, 25 logic cells) started at
the crossing phase register of the timing generator in dct_lnk, ran through
the CAL read request that dct_cal formed from the phase in the same cycle and
the write enable of the maintenance engine in dct_mem, and ended at the
write-back row register of a CAL slice. Two of its nets were unbuffered before
placement (fanout 92 on the read request and 58 on the write enable) and took
590 ps and 311 ps of it. dct_cal now forms the read enable and row a cycle
ahead and registers them, and the bank of the request comes without a gate
from a flop in dct_cfg_swap (see Swap point in `doc/microarchitecture.rst`),
so every bit of the request comes straight from a flop and no path crosses
three units there. With the read request alone registered, the bank took over
as the worst path at +669 ps, from the bank pointer through its XOR with the
flip in dct_cfg and the bank select in dct_cal. The worst endpoint in dct_mem
is now +1255 ps, from that bank flop to the write-back row register of a CAL
slice, and the two nets are still unbuffered before placement.

OpenSTA reports slew or capacitance violations on 11,572 pins before
buffering. In the first run, with 11,456 such pins, 8,467 were asynchronous
set and reset pins on the unbuffered reset net and 2,989 other cell pins
(1,824 in dct_lnk, 909 in dct_mem, 162 in dct_cal, 90 in dct_spy, 3 in
dct_cfg, 1 at the top level); the later runs were not broken down.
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
| dct_cfg (`SPY_EN=1`) | 5,488 | 6,932 | 753 | +349.4 | +18.6 | +1230.0 | +18.1 | 0 | 0 | 44 min | 3.1 | pass |
| dct_mem_slice, CAL (8 rows, 2 fakeram7_64x256) | 10,137 | 11,691 | 4,560 | +391.1 | +12.1 | +791.7 | +11.8 | 0 | 0 | 2 h 49 min | 4.7 | pass |
| dct_mem_slice, JET (32 rows, 2 fakeram7_64x256) | 10,268 | 11,877 | 4,584 | +438.8 | +12.8 | +811.1 | +9.2 | 0 | 0 | 1 h 28 min | 5.9 | pass |
| dct_out | 12,920 | 14,490 | 2,242 | +859.1 | +19.2 | +1466.4 | +17.1 | 0 | 0 | 1 h 08 min | 5.2 | pass |
| dct_mem_maint | 14,976 | 15,798 | 2,190 | +373.7 | +20.0 | +788.1 | +14.6 | 0 | 0 | 1 h 17 min | 9.0 | pass |
| dct_mon | 24,291 | | | | | | | | | | | not laid out |
| dct_spy (with 12 fakeram7_256x256, 3 fakeram_256x128, 1 fakeram7_2048x39) | 37,114 | | | | | | | | | | | not laid out |
| dct_srt | 37,866 | | | | | | | | | | | not laid out |

All figures are from `make pnr-<unit>` and the check, `make pnr-check`. The
units of the last round were run with `make pnr-<unit>` two to four at a
time, each on two threads, rather than one after another as `make pnr` runs
them. "Cells placed" leaves out fill cells, area is the standard-cell area, and time and
memory are those of the layout after synthesis, on two threads of a busy
machine, so they vary with the load (the CAL slice ran while seven other
jobs shared the eight cores). dct_cfg is laid out with `SPY_EN=1`, as the full
build instantiates it; its earlier pass with the first SDC had the spy
register window left out. "Not laid out" means that the run was not started
for lack of machine time, and "not finished" that it was still running when
this was written. No unit has failed its check.

#### Units split for layout

dct_lnk, dct_cal, dct_egm, dct_jet and dct_sum are over 40,000 cells at
`CORE=8` when synthesized whole (84,688, 104,009, 60,111, 130,234 and 96,910, the
last two before the split of their row stages), so each is laid out as
its child modules and its own logic. The table memory was already split into its slices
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
| dct_lnk | `dct_lnk_lane0` | `dct_lnk_lane`, `LANE_ID=0` (lanes 1 to 15: 3,910 to 3,936 cells, not laid out) | 3,917 | pass: setup +666.3 ps WC and +909.5 ps BC, hold +23.7 ps WC and +20.5 ps BC, 0 DRC, 21 min, 2.0 GB |
| | `dct_lnk_align` | `dct_lnk_align`, `LANES=16` | 3,069 | pass: setup +980.6 ps WC and +1052.0 ps BC, hold +36.5 ps WC and +22.1 ps BC, 0 DRC, 21 min, 1.7 GB |
| | `dct_lnk_timing` | `dct_lnk_timing` | 697 | pass: setup +831.7 ps WC and +983.7 ps BC, hold +36.9 ps WC and +26.6 ps BC, 0 DRC, 16 min, 1.2 GB |
| | `dct_lnk_store` | `dct_lnk_store`, `CORE=8` | 26,229 | not laid out |
| | `dct_lnk_glue` | `dct_lnk`, `CORE=8`, the four children above as black boxes | 11,149 | not laid out |
| dct_cal | `dct_cal_layer` | `dct_cal_layer` (64 instances) | 1,376 | pass: setup +708.1 ps WC and +1395.3 ps BC, hold +72.1 ps WC and +44.2 ps BC, 0 DRC, 16 min, 1.3 GB |
| | `dct_cal_glue` | `dct_cal`, `CORE=8`, `dct_cal_layer` as a black box | 18,580 | not laid out |
| dct_egm | `dct_egm_store` | `dct_egm_store`, `CORE=8`, `COLS=3` (the two middle eta slices of the row store, all fields) | 9,212 | not laid out |
| | `dct_egm_store_first` | `dct_egm_store`, `CORE=8`, `COLS=3`, `FIRST_COL=2` (first eta slice) | 7,430 | pass: setup +300.7 ps WC and +699.7 ps BC, hold +49.0 ps WC and +31.0 ps BC, 0 DRC, 35 min, 2.9 GB |
| | `dct_egm_store_last` | `dct_egm_store`, `CORE=8`, `COLS=3`, `FIRST_COL=11` (last eta slice) | 7,430 | pass: setup +292.8 ps WC and +722.4 ps BC, hold +43.9 ps WC and +27.5 ps BC, 0 DRC, 35 min, 2.9 GB |
| | `dct_egm_column` | `dct_egm_column`, `CORE=8` | 14,666 | pass: setup +1155.2 ps WC and +1566.8 ps BC, hold +27.6 ps WC and +17.0 ps BC, 0 DRC, 1 h 09 min, 4.6 GB |
| | `dct_egm_cand` | `dct_egm_cand`, `CORE=8` | 30,786 | not laid out |
| | `dct_egm_glue` | `dct_egm`, `CORE=8`, the three children above as black boxes | 6,642 | pass: setup +1016.2 ps WC and +1060.5 ps BC, hold +21.0 ps WC and +16.4 ps BC, 0 DRC, 1 h 11 min, 9.6 GB |
| dct_jet | `dct_jet_strip_row` | `dct_jet_strip_row`, `CORE=8` (row stages and pair walk of `dct_jet_strip`) | 19,440 | not laid out |
| | `dct_jet_strip_sum` | `dct_jet_strip_line`, `CORE=8`, `ENTRY_W=120`, `WINDOW_ROWS=12`, `FIRST_ROW=-1` | 16,247 | not laid out |
| | `dct_jet_strip_tower` | `dct_jet_strip_line`, `CORE=8`, `ENTRY_W=176`, `WINDOW_ROWS=10`, `FIRST_ROW=0` | 22,684 | not laid out |
| | `dct_jet_strip_max` | `dct_jet_strip_line`, `CORE=8`, `ENTRY_W=88`, `WINDOW_ROWS=10`, `FIRST_ROW=0` | 11,342 | pass: setup +389.5 ps WC and +774.3 ps BC, hold +51.0 ps WC and +31.6 ps BC, 0 DRC, 1 h 49 min, 3.8 GB |
| | `dct_jet_seed` | `dct_jet_seed`, `CORE=8` | 24,259 | not laid out |
| | `dct_jet_pileup` | `dct_jet_pileup`, `CORE=8` | 39,006 | not laid out |
| | `dct_jet_calib` | `dct_jet_calib`, `CORE=8` | 12,157 | not finished: the kernel stopped the router for lack of memory after 85 minutes |
| | `dct_jet_glue` | `dct_jet`, `CORE=8`, `dct_jet_strip`, `dct_jet_seed`, `dct_jet_pileup` and `dct_jet_calib` as black boxes | 8,692 | not laid out |
| dct_sum | `dct_sum_cordic_met` | `dct_cordic`, `IN_W=35`, `TAG_W=33` | 26,131 | not laid out |
| | `dct_sum_cordic_mht` | `dct_cordic`, `IN_W=35`, `TAG_W=157` | 30,174 | not laid out |
| | `dct_sum_glue` | `dct_sum`, `CORE=8`, `dct_cordic` as a black box | 37,651 | not laid out |
| dct_mem | `dct_mem_glue` | `dct_mem`, `CORE=8`, `dct_mem_slice` and `dct_mem_maint` as black boxes | 8,694 | not laid out |

The cell counts come from `make pnr-synth-<layout unit>`.

dct_egm was split for layout along its pipeline. Its row store, with the read
mux that picks the window rows of a step, took 60,587 cells on its own, so it
is cut into four slices of eta columns. Because synthesis cannot trim logic
across the ports of a kept child, the children store and pass only what their
consumers read. The store holds the `CORE+4` columns that stage 1 reads, and
a column keeps only the fields used at its position: the outer column on each
side keeps the total, the next one the layer energies as well, and only the
core columns keep the flags. Each field is read out only on the window rows
that use it, stage 1 sums only the columns that stage 2 reads, and the eta of
a candidate is set by the own logic. The two middle slices are identical and
laid out once, and the first and last slices are laid out on their own lines.
Stage 1 (column sums and seed tests) and stages 2 and 3 (window sums, H/E and
isolation) are the other two children, and the own logic keeps the step
sequence, the slots and the hand-off to the sorter. About half of the own
logic's cells are buffers (3,242 of 6,642).

`dct_jet_strip` (58,753 cells at `CORE=8` when it was one module) is only the
wiring of its four children, so it has no own-logic layout unit and stays a
black box of `dct_jet_glue`. Its children are the row stages with the pair walk
(`dct_jet_strip_row`) and three line buffers with their window ports, one for
each field (`dct_jet_strip_line` for the strip sums, the tower totals and the
running maxima). The children add up to 69,713 cells, 10,960 more than the
module had whole, with the same 7,082 flops. The extra cells are combinational
(mostly OAI21, NOR2 and inverters where the whole module had AO22 and AO21).
The line buffers hold only flops, their enables and the window muxes, and ABC
maps such shallow logic for speed when it is synthesized on its own (see
Measured results).

#### Die size and pin room

The floorplan makes a square core from the cell area at `CORE_UTILIZATION=40`
with a 1 um margin, and `place_pins` puts a pin on every second track of M4
(left and right edges) and M5 (top and bottom), both at a 48 nm pitch. That
gives about 10 pin slots per micron of edge, which is plenty for most units
(dct_out uses 1,203 of 3,028). The own-logic units have far more port bits
than cells, though. With that die, `dct_lnk_glue` stopped in pin placement
with 20,250 pins for 1,976 slots on a 48.9 um die (`PPL-0024`).

The flow therefore sources `syn/pnr/die_size.tcl` before the floorplan,
before both global placements and before pin placement. It applies one rule
to every unit, using only the unit's own signal port count and cell area:

1. If the ports fill at most 80% of the M4 and M5 slots of the die that
   `CORE_UTILIZATION=40` gives, the script changes nothing.
2. Otherwise the die side is set so that the ports fill 80% of the slots on
   M4 and M6 (left and right) and M5 and M7 (top and bottom). With pins on
   every second track that is about 73 slots per micron of die side, so
   `dct_lnk_glue` needs 20,250 / (0.8 x 73) + 2 um of corners, or 350 um. The
   script reaches that side by lowering `CORE_UTILIZATION` (to 0.727% for
   `dct_lnk_glue`), puts the pins on the four layers and runs both global
   placements on 256 x 256 bins.

The coarser bins are needed because the placer otherwise picks bins of about
four cells, capped at 1024 x 1024, and a first try on a 558 um die spent
about 2.5 s on each placement iteration. On the 350 um die of `dct_lnk_glue`
a bin is 1.4 um wide. The 80% fill leaves some room for the M6 power straps,
which reach the left and right edges. It has not yet been tried in a route
(see the known issues), and dct_out and dct_cfg, which passed, fill about 40%.

A unit whose ports fit gets no new setting, so it has the same floorplan,
pin layers and placement as before. Run by hand with `initialize_floorplan`
on the synthesized netlists of the passing runs, the script left dct_out,
dct_cfg and the JET slice at 40% and their 74.225, 42.923 and 107.908 um
dies, so dct_out and the JET slice need no new run. dct_cfg is laid out
again for the current SDC anyway. `dct_egm_glue` (6,958 port bits) and
`dct_egm_column` (2,016) came out of the split after this table was made and
were not checked against the rule by hand; the rule applies to them in
their own runs like to any other unit.

| Layout unit | Signal ports | Cell area (um2) | Die at 40% (um) | Slots on M4, M5 | Die by the rule (um) | Slots on M4 to M7 | Pin placement | Global placement | Time, floorplan to global placement | Peak memory (GB) |
| --- | ---: | ---: | ---: | ---: | ---: | ---: | --- | --- | ---: | ---: |
| `dct_lnk_glue` | 20,250 | 880 | 48.9 | 1,976 | 349.9 | 25,388 | pass | pass | 24 min | 1.3 |
| `dct_jet_glue` | 14,296 | 688 | 43.5 | 1,748 | 247.6 | 17,924 | pass | pass | 9 min | 0.9 |
| `dct_mem_glue` | 11,510 | 820 | 47.3 | 1,908 | 199.7 | 14,440 | pass | pass | 17 min | 0.8 |
| `dct_cal_glue` | 6,906 | 2,858 | 86.5 | 3,544 | 120.6 | 8,672 | pass | pass | 7 min | 0.8 |
| `dct_lnk_store` | 6,389 | 3,298 | 92.8 | 3,804 | 111.7 | 8,020 | | not run | | |
| `dct_sum_glue` | 2,029 | 4,217 | 104.7 | 4,300 | unchanged | | | not run | | |

The die at 40% and its slots are from `make pnr-place-dct_lnk_glue` before the
die rule, and for the other units from `initialize_floorplan`, `make_tracks`
and `place_pins` run by hand on the output of `make pnr-synth-<unit>`.
`place_pins` stopped there with `PPL-0024` on every unit of the table but `dct_sum_glue`. The slots on M4 to M7
are counted by `place_pins` in the same way on the die of the rule. The pin
placement, global placement, time and memory columns are from
`make pnr-place-<unit>`, which runs the flow up to global placement
(`3_3_place_gp`) with two threads and no route. "Not run" means that the run
had not finished for lack of time. `dct_sum_glue` fits its 40% die (2,029
ports, 47% of the slots), so the rule leaves it as it was.

Most of the time goes to the check of the timing setup in the floorplan step (5 minutes on `dct_lnk_glue`), the global placement without
pins that seeds pin placement (5.5 minutes) and the timing-driven global
placement (9.5 minutes). On `dct_lnk_glue` the timing-driven step added 8,517
buffers on 3,805 long nets, so the placed area is 2,531 um2. The worst setup
slack in the flow's global placement report (`3_global_place.rpt`, estimated
from the placement without a route) is +570 ps on `dct_lnk_glue`, +774 ps
on `dct_jet_glue`, +523 ps on `dct_mem_glue` and +804 ps on `dct_cal_glue`.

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
which the layout config leaves out. The last run, from scratch on the RTL of
commit 3946c93, which the final tree has unchanged, took 3,663 cycles with
246 APB transfers and 370 output frames (8 of them with jets or sums). Every
control output was known from the release of reset on, and every compared
output equalled the RTL run, which in turn matched the reference model on all
370 frames. The netlist had 684,247 cells (dct_jet 129,696, dct_mem 110,127,
dct_cal 103,481, dct_sum 96,910, dct_lnk 85,341, dct_egm 65,795, dct_spy
36,898, dct_mon 24,291). The run took 1 h 38 min and 7.4 GB at its peak on a
machine shared with a full-size synthesis, layouts and a CI run.

Where a package named in the requirements is served, it is used as named:
reedsolo and galois check the codec, NumPy the sums.

## Known issues

| Issue | Reason |
| --- | --- |
| SATURATED and the clear that meets a saturated counter are not reached at the top level | a 16-bit lane field needs 65,535 bad frames; left to the unit testbench of `dct_mon` |
| 38 line and branch points are excluded from coverage as uncountable in Verilator or not reached at the top level | constant functions (33 points) run only at elaboration, the `return` arms of dct_spy_ring (4) run but cannot count, and the saturating update of dct_mon_counter is checked only in the monitor unit tests (see Coverage) |
| Coverage leaves out the unit tests | only the top-level tests are run on coverage builds |
| dct_out and the JET slice needed the SDC change to get through clock tree synthesis | with port delays timed from the ideal clock, about 580 flops of dct_out and the port-fed flops and macro data pins of the JET slice were 77 to 200 ps short of hold once the tree (about 190 to 240 ps at WC) was built, and hold repair stopped at the buffer limit; with the reference flop both end clock tree synthesis with no hold violation |
| `make pnr` has laid out 14 of its 33 layout units, and the other 19 have no layout | every unit is under 40,000 cells after synthesis, and each of the 14 passes its check at both corners with 0 router DRC and 0 unrouted nets (figures in Layout at the reduced size); no layout has failed its check. In this fourth round `dct_jet_strip_max`, `dct_egm_column`, `dct_egm_glue`, `dct_egm_store_first` and `dct_egm_store_last` passed (the last two on the final RTL), and the router of `dct_jet_calib` was stopped by the kernel for lack of memory after 85 minutes while other jobs shared the machine. The rest were not run for lack of machine time: a layout took 16 to 21 minutes for 700 to 3,900 cells and 44 minutes to 2 h 49 min for 5,500 to 15,000 cells on two or three threads of a shared machine, and 14 units have 15,000 to 39,000 cells. dct_cfg was laid out before this release's changes to it (explicit enables on four strobe flops, the CANCEL check and the CAL bank flop of dct_cfg_swap) and has not been laid out again. The miss stays listed with these figures |
| The sub-units of dct_lnk, dct_cal, dct_egm, dct_jet, dct_sum and dct_mem are never assembled into their unit | no layout contains the wiring between them, and a path from one sub-unit into another is timed only in pieces against the port delays at each end |
| dct_egm is 236,187 cells at full size in `make synth`, 54,155 more than as one module | the flops are the same 14,658. The flow's ABC script has no delay target, so each child is mapped for its own shortest delay and the shallow ones (row-store slices, line buffers) mostly for speed; this stays with the split. Part of the sum trees of `dct_egm_column` and `dct_egm_cand` also lose their multi-operand adder at full size through the order in which yosys `wreduce` visits cells; a rewrite with partial sums at their natural widths fixed this for the jet strip sums but not for the e/gamma ring trees, so the e/gamma RTL is unchanged. The four children of `dct_jet_strip` add up to 10,960 more cells at `CORE=8` than the module whole, for the same 7,082 flops (see Measured results) |
| The units whose die is sized by their port count are mostly empty and have not been routed | `dct_lnk_glue`, `dct_jet_glue` and `dct_mem_glue` get dies of 350, 248 and 200 um for 680 to 880 um2 of cells, and `dct_cal_glue` one of 121 um. All four pass pin placement and global placement (see Die size and pin room). `dct_lnk_store` gets a 112 um die on which `place_pins` finds room, but it was not placed for lack of time. The port buffers sit along the edges, the timing-driven placement of `dct_lnk_glue` added 8,517 buffers on long nets, and the placer's own estimate puts its worst 0.5% of routing tiles at 1.75 times their capacity. Whether an 80% pin fill on M4 to M7 routes without DRC, and how long such a route takes, is not known yet |
| `make netlist-test` takes one to two hours and 7.4 GB from scratch | the whole `CORE=8` netlist (684,247 cells) is compiled and simulated in Icarus at once |
| Flop-to-port setup checks in `make pnr` are looser than with the first SDC, by the insertion delay of the reference flop | the port delays now start at the clock of one of the unit's own flops, which stands for the neighbour's flop behind a balanced top-level tree; the first SDC charged our tree at the launching flop but gave the receiving flop none. The figure is a model, not a budget from a top-level layout |
| The port delays of a unit follow one reference flop, not the average of its tree | a port is off by that flop's skew from the rest of the tree (tens of ps); the SDC picks the DFF with the lowest instance name, because the tree does not exist when the SDC is read |
| The minimum port delays of the units (20 ps in, 0 ps out) are estimates | they stand for a neighbouring unit's flop, since there is no top-level layout to budget them from |
| `top_stress` and `top_stress_wide` keep some stimulus inside what the model can time | LANE_MASK writes mid-crossing and playback of captured entries only, where the specification leaves the outcome open. The specification fixes which phase 8 each scrub read takes only through the write-back register of every position, which the model does not keep, so the model does not time the scrubber (see the test plan, Monitor counters and interrupt). `top_stress_wide` places upsets of every shape in any row of either bank, also on rows still waiting for their write-back, and commits shadows that hold an uncorrectable row with C never four cycles after a phase 8, but while a MEM_UE trigger waits a 3-bit upset still goes only into active CAL rows right after a phase 8, and a row the walk has already read is made uncorrectable only when the walk has met another one |
| dct_sum pairs the MET of a crossing with its MHT by looking up the BCN in a four-entry buffer | a crossing that found no match would go out with ET, MET and phi of zero and no flag. The assertion `a_met_parked` of the sum checker guards this in every simulation and has never fired, but a fixed-delay pipe would rule the mismatch out by construction. Found by reading the RTL and not changed in this release |
| Some schedule offsets are written out per `CORE` instead of derived from the schedule | the offsets of dct_out (41 and 35 cycles) and dct_srt (21 and 13) for `CORE` 16 and 8 are checked by assertions, but would not follow a change of the schedule by themselves |
| Literal widths remain in some RTL files | the row group index (`[2:0]`, `3'd7`) in dct_cal, dct_egm, dct_egm_store and the `dct_jet_strip` modules, the checksum, strobe and row widths in dct_mem_maint, and the address slices and status bit positions of the register decoders in dct_cfg, dct_cfg_swap and dct_spy. dct_pkg names them (`ROW_GROUP_W`, `CHECKSUM_W`, `APB_STRB_W`, `WINDOW_ROW_W`), and the other units use the names; these files were not switched in this release |
| Three state registers load without an explicit enable | the APB state machine of dct_cfg, the commit state machine of dct_cfg_swap and the reset synchronizer, whose comment gives the reason |
| The fakeram models of `make netlist-test` keep their read data through idle cycles | the platform's own models drive X after a cycle without `ce_in`, so a unit that sampled read data late would still pass the netlist test. The RTL simulation model of dct_sram_sp inverts the word after its valid cycle, so the RTL tests would catch such a unit |
| The flow's ABC area script ignores the delay target | every unit is mapped for its shortest delay rather than for area at 2.78 ns, so the cell counts of `make synth` and `make pnr` are higher than they need to be (22,684 against 17,756 cells for `dct_jet_strip_tower` mapped by hand with the target), and timing before placement looks better than an area map would give |
| A few coverage points came out differently in two builds of the same RTL | 66 of 4,598 points switched between hit and missed between the CORE 8 testbench and a build of it with `-fno-inline` (for example a branch of the sorter checker, 0 against 1,096 hits); the cause, probably the random initial state of the two binaries, was not found |
| The interface specification still leaves some meetings open | a ROLLBACK with its access cycle in the phase 0 of a BC0 crossing, a shadow write at the end of a drain, whether a ROLLBACK accepted before the lock crossing swaps at its phase 0, and whether drain crossings are counted while the block is unlocked. The tests keep out of these cycles (see the test plan) |
| The swap proof stops at the tag leaving dct_cal | dct_egm, dct_jet and dct_sum take their parameters and JET bank from that tag; their use of it is checked in simulation only |
| 11,572 pins break slew or capacitance limits in `make synth` | in the first run 8,467 of 11,456 were set and reset pins of the unbuffered reset net and 2,989 other cell pins; synthesis without placement does not buffer, and the layout, which does, has not been run on the whole design |
| CI takes more than half an hour | the last clean-clone `.ci/run` took 62 minutes on four cores of a loaded machine (commit 662e149) and used 10,075 s of CPU time, which is at least 84 minutes on two cores, inside the 120-minute limit but nearly three times the half hour the requirements aim at. Most of it is the simulation of the design in the top-level tests (85 to 90% of their CPU time, see Where the CPU time goes), the 16 spy entries alone about 2,700 s |
| The protocol model leaves out a second slice sharing the maintenance decoder, a commit armed across a BC0 that is not its target, the banked parameter registers, the epoch and the output frame, resync other than as a CANCEL, a JET datapath that reads only the rows of seeded slots, the last 4 cycles in which a walk holds the port, a commit failing at the check after its walk met an uncorrectable row (the model fails it at once and lets the walk run on), and, with two upsets, reset, table reads, row clears, ROLLBACK and any pair of upsets other than a stuck cell present from the start and one more upset | each run of `make model` must finish in five minutes of CPU time on one thread, and the larger two-upset runs were stopped past that with no error found up to then. The rest are simplifications of the model rather than cuts for time (see Table access protocol model, What the model leaves out) |
