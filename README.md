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
- `CORE=8` builds a 16 x 16 grid with 16 lanes.

Not built yet: spy and playback (`SPY_EN` has no effect and `CAPS.SPY` reads
0), and the error counters and interrupt (`irq` stays low). See the known
issues below.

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
| `make synth` | full-size synthesis and timing on ASAP7 (outside CI) |
| `make pnr` | layout of every unit at `CORE=8` on ASAP7, then the report check (outside CI) |
| `make netlist-test` | the synthesized `CORE=8` netlist of dct_top in Icarus against the RTL run of the same stimulus (outside CI) |

## Measured results

| Figure | Target | Result | Measured by |
| --- | --- | --- | --- |
| Latency, last input word to first output word | exactly 72 cycles for every crossing | 72 on every frame of every top-level test, counted by the testbench independently of the model | `make test` (`top_latency_*` and every `top_*` test) |
| Output frames against the reference model | every frame equal | every frame equal in all 59 tests of the last run (full, lite and CORE 8 builds) | `make test` |
| Missing ET magnitude against double precision | within 1% or 2 LSB | worst 0.51 LSB (MET and MHT over 1,039 crossings) | `make test` (`numpy_sums`) |
| Missing ET phi against double precision | within one of 144 bins | worst 0.004 bins (vectors of 1 LSB and more) | `make test` (`numpy_sums`) |
| CORDIC alone, 200,000 vectors | as above | bit exact with an independent model, worst magnitude error 8.6 LSB (0.26 of the allowed), phi within one bin from 1 ET | `make test` (`cordic_random`, `cordic_numpy`) |
| 9 x 9 jet window sums against NumPy | exact | exact (1,933 jets; 3.8 M sums in the unit test) | `make test` (`numpy_window`, `jet_window_numpy`) |
| 3-bit clustered upsets passing silently | under 0.1% of 100,000 | 0 of 100,000 in one row, 0 of 228,834 rows from 3 x 3 clusters | `make test` (`codec`) |
| Codec: single and adjacent double upsets corrected, two-symbol errors detected | proved at a reduced row width | proved by k-induction (depth 4) on an 8-slot row (5 data and 3 check symbols) | `make formal` (`formal-codec`) |
| Bank swap atomic, drain of 9 crossings | proved | proved without a bound (abc pdr) | `make formal` (`formal-swap`) |
| Alignment lock within a bound | proved | lock exactly 11 cycles after the first BC0 header for 2 and 3 lanes with skews 0 to 4, without a bound (abc pdr) | `make formal` (`formal-align`) |
| Table access protocol | no lost write, no deadlock | 26.8 million states, no error, 275 s | `make model` |
| Mutants | 30 across the units, every one killed or proved equivalent | 22 drawn so far (codec, jet finder, CORDIC, link ingest, table memory, e/gamma finder): 21 killed, 1 proved equivalent with eqy, none waived | `make mutants` |
| Setup slack, full design, ASAP7 slow corner, before placement | 0 or more at 2.78 ns | +387 ps, 0 failing endpoints, hold +16 ps (ideal clock) | `make synth` |

`make synth` synthesizes each unit with the OpenROAD flow scripts (Yosys
with slang) and times the assembled full-size netlist with OpenSTA at the
slow corner, data pins only, with port delays of 0.834 ns (max) and 0 (min).
It was last run before the final change to dct_out (a result copy register),
which was not synthesized again.

| Unit | Cells | Flops | Area (um2) | Worst setup slack (ps) |
| --- | ---: | ---: | ---: | ---: |
| dct_lnk | 192,436 | 34,366 | 28,081 | 1074 |
| dct_cal | 233,664 | 12,795 | 27,864 | 1545 |
| dct_egm | 178,917 | 14,658 | 21,795 | 1556 |
| dct_jet | 325,241 | 30,642 | 40,175 | 1508 |
| dct_sum | 173,601 | 7,627 | 19,554 | 1566 |
| dct_srt | 223,282 | 19,657 | 26,045 | 1632 |
| dct_out | 11,107 | 2,612 | 1,752 | 1374 |
| dct_mem (with 40 fakeram7_64x256) | 234,007 | 23,881 | 92,644 | 387 |
| dct_cfg | 5,304 | 534 | 667 | 840 |
| dct_top | 1,577,566 | 146,774 | 258,578 | 387 |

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

The netlist of dct_top at `CORE=8` has about 642,000 cells (dct_mem alone
109,609). Icarus needs 6.9 GB and 4 minutes to compile it and 2.5 GB to run
it. The last run passed: 3,663 cycles with 246 APB transfers and 370 output
frames (8 of them with jets or sums), every control output known from the
release of reset on, and every compared output equal to the RTL run, which in
turn matched the reference model on all 370 frames. The Icarus run took about
50 minutes on a busy machine.

Where a package named in the requirements is served, it is used as named:
reedsolo and galois check the codec, NumPy the sums.

## Known issues

| Issue | Reason |
| --- | --- |
| Spy and playback are not built | later work in the build order; `SPY_EN` has no effect |
| Error counters and the interrupt are not built | later work in the build order; `irq` stays low and the units' event ports end at the top |
| dct_out fails `make pnr` in clock tree synthesis | about 580 flops take input ports directly, and the 20 ps minimum input delay, timed from an ideal clock, leaves them about 100 ps short of hold once the clock tree adds its latency; the minimum input delay should include the sending unit's clock latency, which is not yet decided |
| `make pnr` has laid out dct_cfg only | the CAL and JET slices, dct_mem_maint and dct_srt are under 40,000 cells but were not run for lack of time (dct_cfg alone took 1 h 45 min) |
| dct_egm, dct_lnk, dct_sum, dct_cal and dct_jet are not laid out | 60,111 to 130,234 cells each at `CORE=8`, over the 40,000-cell limit of one layout run; they need a finer split |
| `make netlist-test` takes about an hour and 7 GB | the whole `CORE=8` netlist (642,000 cells) is compiled and simulated in Icarus at once |
| dct_spy and dct_mon are not in `make pnr` or the netlist test | not built yet; each joins `make pnr` with one line in `syn/pnr/Makefile.inc` |
| The dct_mem glue outside the slices and the engine (read-data OR, event counters) is not laid out | only the slices and dct_mem_maint are layout units |
| The minimum port delays of the units (20 ps in, 0 ps out) are estimates | they stand for a neighbouring unit's flop, since there is no top-level layout to budget them from |
| Coverage is not measured | the coverage target comes once every unit, spy and monitor included, runs at the top |
| Mutants: 22 of the 30 are drawn | calibration, sorter, framer, configuration and the sums outside the CORDIC have no unit test of their own, and a mutant of them needs a top-level testbench build of 15 to 20 minutes, so their shares are not drawn yet |
| The e/gamma sorting network is 137,000 cells | a full Batcher network on 64 inputs; a partial top-12 network would be far smaller; timing is met |
| 6,103 pins break slew or capacitance limits before buffering | synthesis without placement does not buffer; to be checked by the layout |
| CI takes well over ten minutes | each top-level testbench build takes 15 to 20 minutes of C++ compilation; the three builds run in parallel |
| The codec's narrow-write proof runs at 5 slots only | the 8-slot proof did not finish in 15 minutes; full width is covered by simulation and reedsolo |
| The protocol model leaves out the replace rule, a row turning uncorrectable while its correction is pending, several slices and reset | cut to finish in five minutes; see `doc/protocol_model.rst` |
| The swap proof does not cover the bank tag inside dct_cal | not attempted; the tag is checked by the dct_cal checker in simulation |
