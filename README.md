# Chambal-PCU

Chambal-PCU is the droop response and power-capping controller of a 32-core server CPU die built as
eight clusters of four cores. It watches 32 timing-margin channels, counts core activity, models
cluster and die power in a 16-bit logarithmic number system (sign and a Q5.10 log, with a zero
flag), holds the die under two running-average power limits and a current limit, moves each
cluster's frequency and voltage in a safe order, and keeps energy counters and a droop log for
firmware. It is synthesizable SystemVerilog on one 320 MHz clock, built for the ASAP7 reference
flow.

Release 1.0 held every array in flops. This tree keeps the serially accessed arrays and settings
(droop log, energy counters, activity partial sums, the power model's log activities and stores,
the limit controller's banks, and the settings that the power model and the limit controller read
one word at a time) in one-write one-read register files, which the ASAP7 build maps to the
platform's `fakeregfile_32x46` macro. It also adds the first of the later features, per-core
voltage domains: each core has its own linear regulator fed from its cluster's rail, so a core runs
at its own trim below the rail, and the power model forms each core's term as the current it draws
from the rail. Every feature below is built and tested. The block misses its cell limit with the
per-core domains, and the layout has run only on the tree before them, so it is not a release.
That and the other known weaknesses are listed at the end.

## Block diagram

```
 margin codes --> [margin aggregator] --emergency, warning--> [droop sequencer] --> issue throttle,
                                                                ^   ^               clock stretch
 thermal codes --> [thermal, ext throttle] --critical, ext------+   +-- stuck acknowledge fault
 ext throttle in -->  | hot, critical, temperature
                      v
 event incs --> [activity accumulator] --> [log conv] --> [power sequencer] <--> [LNS unit]
                                                               | cluster and die powers  ^
                                                               v                         |
 droop records --> [telemetry] <--- [antilog conv] <--> [limit controller] --------------+
                        ^                                      | frequency targets
                        v                                      v
 APB4 <--> [register block]                             [DVFS sequencer] --> rail, core rail and
                                                                             PLL requests
```

## Features

- Emergency margin code to clock stretch and full throttle (code 7) in one cycle from the input
  register, two from the port, on every channel, also during a DVFS transaction and a release ramp.
- Per-cluster warning debounce, droop event records with the minimum code, and a droop sequencer that
  holds and then releases one eighth of issue rate per step, one cluster per release slot.
- Thermal filtering that reaches a steady code exactly at every filter shift, hot and critical
  thresholds with hysteresis, invalid sensor handling, and an external throttle input and output.
- One weighting engine for 256 event counters, with shift-and-add event weights.
- One shared, pipelined LNS arithmetic unit (MUL, DIV, ADD, SUB, SCALE, with an extended fraction for
  the running averages), log and antilog converters, all table-interpolated.
- Power model in current form (each core's current from its own voltage, leakage at the highest
  core voltage, cluster power as the cluster current times the rail voltage), two running-average
  limits, a current limit on the cluster current, weighted budget split with a returned and
  possibly negative pool, and a multiplicative frequency law on per-cluster log-frequency state. A
  law step beyond the log range takes the cluster to its clamp in the step's direction, a budget
  ratio below the range takes it to its lower clamp and one above the range to its upper clamp,
  and the status flags firmware reads are those of the last completed run.
- DVFS sequencing with the cluster rail, then the core rails, then the frequency on the way up and
  the reverse on the way down, four-phase handshakes, timeouts on a shared timebase, one retry,
  fault and stuck-acknowledge detection, rails that follow the running ratio down, and a table bank
  (operating points, core trims and dropout) that never changes under a rail lower, a frequency
  raise or a core step.
- Per-core voltage domains: 32 core regulator requests with done acknowledges, a signed trim per
  core and one dropout, core rails of a cluster moved as one group step under one timer with its
  own timeout, retry and fault, exact voltage bounds after a timeout, and per-core status and cause
  bits for firmware.
- Telemetry: a 64-bit energy counter per cluster with an atomic two-word read, a 32-entry droop log
  read through a pop register, a saturating lost-record counter that accounts for every ended droop
  event, and log-level and lost-record interrupts.
- APB4 register block with shadowed computation settings that change only at a committed epoch
  boundary, the settings read one word at a time in two-slot register files whose commit flips a
  slot select, zero-wait-state transfers, and a C header generated from the same register list.
- Register-file storage behind one wrapper (`chb_ram_1r1w`), with the project's own model of the
  macro for simulation and for the gate-level run, and a stated rule for every word not written
  since reset.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, file list `chb.f`, lint waivers `lint.vlt`, formatter flags `verible.flags`, table generators in `rtl/gen/` |
| `dv/` | cocotb and pyuvm testbench: unit benches in `dv/unit/`, top-level tests in `dv/tests/`, environment in `dv/tb/`, reference and plant models in `dv/model/`, test inputs in `dv/tests/cases/`, proofs in `dv/formal/`, mutant table in `dv/mutants/`, gate-level testbench in `dv/gate/`, coverage report and exclusions in `dv/coverage.py` and `dv/coverage_waivers.txt` |
| `doc/` | `interface.rst` with its unit sections in `doc/interface/` (ports, registers and behaviour), and `design_review.rst` |
| `syn/` | OpenROAD flow configuration, constraints, timing and report scripts, and elaboration checks |
| `sw/` | C register header `chb_regs.h` and its generator |

## Running

The test command is `make lint test elab coverage formal mutants`. CI runs it through `.ci/run`,
which installs the pinned Python packages from `dv/requirements.txt`, installs Verilator and Yosys
from Debian if they are missing, stops on any other missing tool, and prints the time of each
target. The last complete run on a clean clone of this tree with an empty home folder passed in
31 minutes on an 8-core machine (lint 12 s, test 1,156 s, elab 3 s, coverage 1 s, formal 102 s,
mutants 552 s), over the 30 minutes aimed at. Its test target ran 417 tests with one known
failure. `make test` ends with `dv/summary.py`, which passes
a failing test only when every line of its failure message (`checker: kind: detail`, one line per
failure kind of each checker) is listed for that test in `dv/known_failures.txt`, and
`dv/summary_cases.py` first checks that rule on the result files in `dv/tests/cases/summary/`.
The top-level tests run at simulator seed 1, and the
reset and register tests run again at seed 5 (`make top-seed5`), a seed whose random initial state puts a rising clock edge at time zero.
`make top-cores` runs the core rail cases (raises and lowers
with trims and a dropout, commits held by a core step, a second table commit before the cores have
followed (a known issue), timeouts, a stuck core done, an emergency
during a core step and reset in mid-step), with a plant that fails a test whenever a core sits
above its rail less the dropout or, outside a fault of its cluster, runs a frequency its need and
trim do not support.
`make top-core-power` compares the current-form model with the plant's rail current and power,
reruns the activity-step loop with trims and a dropout, and checks `LIMIT_EXCEEDED` against a limit
between the die power and the power the cores would draw at their rail code. `make top-spec` checks the rules of the specification that the feature tests leave open, one
directed test each, `make top-edges` runs the block with its settings at the ends of their ranges
and checks that it keeps publishing every epoch, and `make top-soak` runs every feature at once for
300 epochs at two named seeds with every checker on (600 before the core rails made each epoch
slower, cut to keep CI within its time). Its two profiles are the benches `make top-soak-light`
and `make top-soak-storm`, each built in its own folder, so `make test` runs them in parallel.
`SOAK_SEED=name` and `SOAK_EPOCHS=n` run the soak at another seed name or length. `make top-review` runs the cases found in a review of the RTL, and
`make top-storage` the register-file cases (a pop meeting a record on an empty, one-entry and full
log, energy reads from the first cycle after reset, settings writes that meet the units' reads and
commits, and resets in mid-traffic with an access in the first cycle after them). `make bench-ram`
checks the wrapper's model against a Python model, once in Icarus Verilog so that its X rule is
seen. Verilator 5.052, Icarus Verilog 13, Yosys with the slang front end, slang, SymbiYosys with
eqy, the yices and bitwuzla solvers, and Verible must be on the path. Other targets are `make format` (Verible with
`rtl/verible.flags`), `make tables`
(function table bits), `make synth` (OpenROAD flow synthesis and timing of the whole block),
`make grt` (the same flow up to global routing with its setup and hold repair, then the slack
of every violating endpoint from `syn/grt_timing.tcl`), `make pnr` (the stock OpenROAD flow to a routed block, whole and flat at full size, then
`syn/pnr_report.py` with the cells,
area, utilization, router DRC count, wire length and both corners' slack) and `make gate`. The last runs the netlist of
`make synth` in Icarus Verilog 13 with the flow's ASAP7 cell models and the project's model of the
register-file macro (`dv/gate/fakeregfile_32x46.v`, because the platform's model merges written
data into the word), zero-delay and with every flop and macro word starting at X. It checks that every output is known after reset, once with the reset settings and
once while it replays the APB writes of `dv/tests/cases/gate_settings.txt` under traffic on every
input, and then runs one top-level test. The programmed run takes 10 to 12 minutes.
`dv/gate/gate_settings.py` writes that schedule from the register, power and limit models, and
`make lint` fails when the file is out of date. `NETLIST=` selects another netlist, such as the
routed one.

## Coverage

`make test` builds every bench with Verilator line, branch and user coverage, and each bench writes
`coverage.dat` into its build folder. `make coverage` merges these files with `verilator_coverage`,
keeps the points of `rtl/` only, and reports lines and branches per file (Verilator counts one line
point per block of statements). It fails when a file is under 90% of its lines or branches, when a
cover point was never hit, or when a bench left no data. Every exclusion is listed with its reason
in `dv/coverage_waivers.txt`.

`make mutants` first runs each catching bench of the mutant table once on an unchanged copy of the
tree, and a bench that fails there fails the run and kills none of its mutants. Each mutant is
then applied to its own copy and run against its bench, without coverage. The table holds
deliberate test bugs only. Rows are drawn by `dv/mutants/draw.py`, and
`draw.py --changed-since REV` draws them from the lines a change added or altered since REV.

The cover points below are written as `cover property` in the assertion section of each module.

| Cover point | Module | Case |
|---|---|---|
| `c_emergency_during_volt_request` | `chb_top` | Emergency in a cluster while its voltage request waits for done |
| `c_db_at_half` | `chb_lns_unit` | Effective subtraction with r exactly -0.5 |
| `c_sb_at_essential_zero` | `chb_lns_unit` | Effective addition with r at the essential-zero point |
| `c_db_at_essential_zero` | `chb_lns_unit` | Effective subtraction with r at the essential-zero point |
| `c_db_equal_operands` | `chb_lns_unit` | Subtraction of equal operands (x - x) |
| `c_all_cores_saturated` | `chb_activity_acc` | Last window of all 32 cores saturated |
| `c_invalid_at_critical` | `chb_thermal` | Invalid code while critical at exactly the critical set threshold |
| `c_limit_written_mid_epoch` | `chb_regs_files` | Power limit written outside the boundary cycle |
| `c_table_held_main_committed` | `chb_regs_settings` | Main bank committed while the table commit is held |
| `c_store_while_read` | `chb_regs_setfile` | Settings write stored while its unit reads the other slot of the word |
| `c_write_on_flip` | `chb_regs_setfile` | Settings write in the cycle its word flips, while its unit reads the word |
| `c_emergency_during_core_step` | `chb_top` | Emergency in a cluster while one of its core requests is high |
| `c_core_retry` | `chb_dvfs_seq` | Core step raised again after its first timeout and drain |
| `c_core_done_stuck` | `chb_dvfs_seq` | Core done still high when the drain after a core step expires |
| `c_commit_held_by_core_step` | `chb_dvfs_seq` | Table-bank commit pending while a core step holds it |
| `c_cap_during_core_step` | `chb_dvfs_seq` | Hot or critical cap on a cluster during its core step |

## Measured results

The figures below were measured on this tree. Each names the make target that printed it.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Emergency code in the input register to clock stretch and throttle 7, worst over 32 channels, also during release ramps with regulator requests pending | 2 cycles | 1 cycle | `make top-control` |
| sb, every input: maximum error, share correctly rounded | 1 ulp, 85% | 0.621 ulp, 96.77% | `make bench-lns` |
| db, every input: maximum error, share correctly rounded | 1 ulp, 85% | 0.680 ulp, 96.88% | `make bench-lns` |
| Log converter, all 2^24 inputs: maximum error, share correctly rounded | 1 ulp, 85% | 0.661 ulp, 96.21% | `make bench-conv` |
| Antilog converter, every LNS input: maximum error, share correctly rounded | 1 ulp, 85% | 0.771 ulp, 93.92% | `make bench-conv` |
| Function tables, all units | 8,192 bits | 4,326 bits | `make tables` |
| Power stage finish cycle | 200 | 198 | `make bench-epoch` |
| Limit stage finish cycle | before 319 | 303 | `make bench-epoch` |
| Long-window average within 2% of its limit after a 40% to 100% activity step, settings below | 200 epochs | 55 epochs | `make top-loop` |
| Longest run of epochs with the short window more than 5% over its limit, settings below | 20 epochs | 8 epochs | `make top-loop` |
| Short and long averages against the die power 200 epochs after a 40% power step, alpha 1/32 | 0.3% | -0.063%, -0.063% | `make top-epoch` |
| Model power against plant power at ratios 20 and 32 | | +0.00%, +0.05% | `make top-control` |
| Soak profile `SoakLight` at 600 epochs, every checker on, seed names `soak_light` and `soak_storm` (outside CI, which runs 300 epochs) | pass | pass, pass | `make top-soak-light SOAK_EPOCHS=600`, with `SOAK_SEED=soak_storm` |
| Release rule and emergency latency proofs, two clusters | unbounded | pass | `make formal` |
| Release rule and emergency latency, bounded run | | pass, 40 steps (20 cycles) | `make formal` |
| DVFS ordering with core rails, request and core-step bounds across timeout changes, and the table-bank hold (table, trims, dropout) during a rail lower, a frequency raise or a core step, two clusters of two cores, tick of two visits, 2-bit timer | unbounded | pass (k-induction over 8 cycles) | `make formal` |
| DVFS bound of every drain wait, after a core step too, same size | unbounded | pass (k-induction over 8 cycles) | `make formal` |
| RTL lines and branches covered, after the listed exclusions | 90% per file | 99.3%, 99.2% (lowest file 90.9%, 96.0%) | `make coverage` |
| Cover points hit | all | 16 of 16 | `make coverage` |
| Deliberate one-line faults of the mutant table (58 rows) killed, proved equivalent or waived | at most 2 waived | 52 killed, 4 proved equivalent, 2 waived, 10 of 10 baselines passed (rows M61 to M64 drawn on the changed lines of the limit law) | `make mutants` |
| Whole block, standard cells (flops) and register-file macros | | 41,307 (8,458) and 11 | `make synth` |
| Whole block, cells with macros | 40,000 | 41,318 (missed, known issues) | `make synth` |
| Per-core voltage domains, cells added to the release-1.0 features (35,782), on the tree before the limit-law fixes | 2,500 (estimate) | 5,014 | `make synth` |
| Whole block, area of standard cells and macros | | 7,451 um^2 | `make synth` |
| Worst setup slack at 320 MHz, slow and fast corner, before placement | 0 ps | 8.3 ps, 966.1 ps | `make synth` |
| Worst hold slack to flops and macros, slow and fast corner, before placement | 0 ps | 47.3 ps, -2.3 ps | `make synth` |
| Worst hold slack to outputs, slow and fast corner, before placement | 0 ps | -309.5 ps, -343.9 ps (left to the layout's hold repair, known issues) | `make synth` |
| Synthesized netlist started from X, reset settings, outputs with an unknown bit in the 2,560 cycles after reset (prdata in 1,024 reads) | none | none | `make gate` |
| Synthesized netlist started from X, programmed settings (243 writes) and traffic, outputs with an unknown bit in the 15,360 cycles after reset (prdata in 7,436 reads) | none | none | `make gate` |
| Synthesized netlist, top-level test `test_fast_path.EmergencyEveryChannel` | pass | pass | `make gate` |

### Closed-loop step

The two step figures come from `test_closed_loop.ClosedLoopStepTest` with the settings in the
following table. Its plant (`dv/model/plant.py`, default `PlantConfig`, thermal model running) has
32 cores whose event counts scale with the applied ratio, so cluster power follows the ratio and
the square of the rail voltage. Every core runs at 40% of its own activity scale (a fixed spread of
0.85 to 1.15 over the cores, 2% noise from epoch to epoch) for 100 epochs after the commit and at
100% after that. At 40% the block sits at its upper clamp drawing about 70 W, and at 100% the loop
must bring it from 162 W down to about ratio 28. Both figures are read from `AVERAGE_SHORT` and
`AVERAGE_LONG` over the 240 epochs after the step, so the long average must stay within 2% to the
end of that window.

| Setting | Value |
|---|---|
| `LIMIT_SHORT`, `LIMIT_LONG` | 84 W, 80 W |
| Alphas, short and long | 1/2, 1/32 |
| `LIMIT_GAIN` | 19/128 (coefficient 19, shift 7) |
| Weights, `CURRENT_MAX` | 1/8 each, 1000 A |
| Frequency clamps | ratio 10 to 40 (hot and external caps 40, safe ratio 10) |
| Operating points | ratio 10 + 2i at voltage code 26 + 4i for i = 0 to 15, V = (code + 64) x 2^-7 |
| Power model | calibrated to the plant |
| Core trims, dropout, slew | 0 |
| Seed | `SEED_CLOSED_LOOP` (0x5EED7301) |

`LOOP_LIMIT_SHORT` and `LOOP_LIMIT_LONG` (watts), `LOOP_ALPHA_SHORT` and `LOOP_ALPHA_LONG` (such as
1/4), and `LOOP_GAIN_COEF` and `LOOP_GAIN_SHIFT` run the same test at other settings, for example
`make top-loop TESTCASE=ClosedLoopStepTest LOOP_LIMIT_SHORT=100`. The test checks both targets at
any setting. The long limit must stay above about 72 W, because the plant is capped before the step
below that. With the long limit at 80 W, the short-window target held in all 21 runs measured (at
most 18 epochs). The settling target held as given in the following table, and its misses are
listed in the known issues.

| Alphas | Gain | Short limit over long limit for which settling held |
|---|---|---|
| 1/2, 1/32 | 19/128 | 1.04 to 1.25 (58 to 182 epochs) |
| 1/2, 1/32 | 1/4 | 1.05 and 1.083, not 1.125 or 1.25 |
| 1/2, 1/32 | 1/8, 1/16 | 1.25 (167 and 151 epochs) |
| 1/4, 1/32 | 19/128 | 1.04 to 1.125 (55 to 77 epochs), not 1.25 |
| 1/4, 1/32 | 1/8 | 1.083 (60 epochs), not 1.25 |
| 1/4, 1/32 | 1/16 | 1.25 (197 epochs, short window over for 18) |
| 1/4, 1/32 | 1/4 | none of 1.083, 1.125 and 1.25 |

The rerun in `make top-core-power` (`test_core_power.CoreClosedLoopStepTest`) uses the same
settings at `SEED_CORE_LOOP` (0x5EED7502), with the core trims of `dv/tests/cases/core_power.json`
and `DVFS_DROPOUT` 10. It measures the plant's rail power averaged by the testbench and gives 70 and
9 epochs.

### Synthesis and gate level

The slack figures of `make synth` come from the synthesized netlist before placement, with ideal
clocks, no wire load and the reset tree not yet built, so only data pins are timed. An output must
hold its value until 12% of the period after the clock edge at the `clk` port, which stands for the
receivers' clock tree and hold time (`syn/constraint.sdc`). With ideal clocks every output path is
short of that by roughly the period fraction less a clock-to-output delay, so only the clock tree
and hold buffers of the layout can meet it. The gate-level
figures come from the netlist of `make synth` with the project's model of the register-file macro.
This tree has no layout result (known issues).

The cells and flops per unit from the hierarchical run of `make synth-units` on this tree are
listed below against the unit guidance of the register-file plan, which does not yet include the
per-core voltage domains. This run keeps the unit boundaries, so it counts about 4,100 cells more
than the flat run of record. A register-file macro
counts as one cell.

| Unit | Cells | Flops | Guidance |
|---|---|---|---|
| Register block, APB4 slave | 5,589 | 1,981 | 3,000 |
| Margin aggregator | 2,474 | 417 | 2,400 |
| Droop response sequencer | 946 | 168 | 950 |
| Activity accumulator | 11,614 | 2,225 | 11,600 |
| Log and antilog converters | 2,312 | 147 | 2,300 |
| LNS arithmetic unit | 4,551 | 271 | 4,800 |
| Power model sequencer | 3,110 | 1,017 | 2,600 |
| Limit controller | 4,085 | 501 | 4,500 |
| DVFS sequencer | 6,362 | 1,129 | 2,900 |
| Thermal and external throttle | 1,668 | 252 | 1,500 |
| Telemetry | 1,734 | 169 | 2,100 |
| Top and glue | 803 | 187 | 600 |
| Total | 45,248 | 8,464 | 39,250 |

## Known issues

Each line below is a missed target or a known weakness.

- The block misses its cell limit. `make synth` gives 41,318 cells with macros against 40,000. The
  tree before the two limit-law fixes came to 40,796. The fix of the budget-empty flag alone, one
  multiplexer, gave 41,093, and both fixes, which add 8 flops, gave 41,318, so most of the rise is
  the spread of flat counts noted below rather than the logic added. The
  release-1.0 features came to 35,782, within the plan's 36,500, and the per-core voltage domains
  added 5,014 against their bottom-up estimate of 2,500. The DVFS sequencer grew from 2,691 to
  6,362 cells in `make synth-units` (1,129 flops), the power sequencer from 2,090 to 3,110 (the
  boundary samples of the 32 core codes are 256 flops), the register block from 4,857 to 5,589 and
  the top level from 623 to 803. A second round on the DVFS sequencer (status from the payloads,
  the old codes on the control ring, narrower sums) took the first figure of 41,785 down to
  41,069, and the final tree, with the restoring core step, synthesizes to 40,796. The largest remaining costs are the four parallel core target, bound and compare paths
  of the engine and the per-core registers, which a one-core-per-cycle engine or trims held in a
  register file would reduce.
- The layout misses its sign-off. `make pnr` has now run twice on the register-file tree before
  the per-core domains. The first run was stopped in detailed routing. The second, on that tree
  as it was before the per-core domains were added (41,672 cells after hold repair, 7,666 um^2 at
  45% utilization), completed floorplan, placement, clock tree and global routing with no overflow
  and a worst setup slack of +29.3 ps at the slow corner after repair, and reached 15,015 router
  violations after the first pass of detailed routing. It was then killed by the machine's memory
  limit (14.3 GB peak beside other jobs) after 2 hours 20 minutes. So no tree has a routed result
  with macros, no DRC-clean route and no routed gate-level run. The tree with the per-core domains
  and the output constraint of this tree, before its two limit-law fixes, has been taken through
  `make grt` (floorplan, placement, clock tree and global routing with the flow's repairs, 83
  minutes, 1.7 GB peak). After repair it misses setup at the slow corner by up to 167.6 ps at 654
  endpoints, every one a cluster pin or ring flop of the DVFS sequencer, so the layout of this tree
  would not close timing even if it routed.
- `make synth` reports a hold slack of -2.3 ps at the fast corner before placement, on the write
  address of the partial-sum register file. The macro's Liberty hold requirement there (50 ps) is
  longer than a flop's fastest clock-to-output. The second layout run above repaired hold after
  global routing, but no run has routed the result.
- Hold at the outputs is not met after the layout's hold repair. The minimum output delay of -12%
  of the period asks every output to hold for 375 ps after the edge at the `clk` port. In the
  `make grt` run above the clock tree delivers about 220 ps of that at the launching flops, and the
  hold repair after global routing added 1,511 hold buffers (47.8% utilization) but left 116
  outputs short at the fast corner, by up to 53.7 ps (`volt_slew[21]`). All 116 are rail, core
  request and PLL outputs driven by the DVFS sequencer's cluster pin flops, the same flops whose
  inputs miss setup, and why the repair stopped on them was not analysed further. One flop of the
  activity accumulator is also left at -2.8 ps.
- The register files save more cells than area. The eleven macros count as 11 cells in
  `make synth` but take 907 um^2, 14% of the 6,551 um^2 of the block.
- After the 40% to 100% activity step, the long-window average misses 2% of its 80 W limit within
  200 epochs when the short limit leaves the long window in control and the gain is high. The long
  average then keeps swinging about its limit with a period of 60 to 100 epochs (75 to 86 W up to
  epoch 340 with `LOOP_LIMIT_SHORT=100 LOOP_GAIN_COEF=32`). Each case below is
  `make top-loop TESTCASE=ClosedLoopStepTest` with the variables given. With the default alphas,
  `LOOP_LIMIT_SHORT=90 LOOP_GAIN_COEF=32` settles only in epoch 239 and
  `LOOP_LIMIT_SHORT=100 LOOP_GAIN_COEF=32` does not settle. With `LOOP_ALPHA_SHORT=1/4` added,
  `LOOP_LIMIT_SHORT=100` settles in epoch 231, and `LOOP_LIMIT_SHORT=100 LOOP_GAIN_COEF=16`,
  `LOOP_LIMIT_SHORT=90 LOOP_GAIN_COEF=32` and `LOOP_LIMIT_SHORT=100 LOOP_GAIN_COEF=32` do not
  settle, while `LOOP_LIMIT_SHORT=260/3 LOOP_GAIN_COEF=32` settles in epoch 235. Settling figures
  near the end of the 240-epoch window cannot show whether the average stays in its band later.
- The power sequencer cannot be stalled. Its schedule assumes the high-priority port of the LNS
  arbiter is always ready, which an assertion checks.
- The limit controller forms the read addresses of its banks and of its settings from its next
  state, which depends on the arbiter's ready, so a path runs from the power sequencer's request
  through the arbiter into the register files. `make synth` shows positive setup slack on it.
- `prdata` passes through the late-read multiplexer after the slave's read-data flop, so it is no
  longer driven by a flop alone.
- Under Verilator the register-file model gives random values where the macro gives X. The X rule
  itself is checked only in Icarus (`make bench-ram`) and in the gate-level runs of `make gate`.
- `syn/config.mk` leaves room for the hold buffers (`CORE_UTILIZATION` 40, `PLACE_DENSITY`
  0.55) and overfixes hold by 15 ps, because hold is repaired only after global routing (next
  item).
- Hold repair after clock tree synthesis aborts on the hand-placed full adder cells (OpenROAD
  ODB-1200 on the second output pin of a two-output cell), so `syn/config.mk` skips it and hold is
  repaired after global routing only.
- The minimum input delay of 10% of the period in `syn/constraint.sdc` stands for the insertion
  delay of the island clock tree at the launching flops, which is an estimate. This block's own
  tree reaches about 465 ps at the activity counters, so the hold repair pads about 1,000 input
  paths.
- The DVFS proofs run at two clusters of two cores, a tick of two visits and a 2-bit timer, with
  each operating-point table reduced to two steps, free trims and dropouts in two alternating table
  banks, timeouts of 0 to 3 visits and a slew of 0 or 1. The k-induction leans on helper
  invariants that read the ring, the schedule and the look-ahead registers inside the sequencer.
  The harness serves the trims through the trim port from its own table banks, and treats the
  restart of a drain wait after a table commit as a new wait. The proof lets the timeouts
  change in any cycle, more often than a commit can. The bound on how long an acknowledge can stay
  high at a pin while its cluster has no request, which PDR proved at one core per cluster, did
  not close within 15 minutes at this size and is no longer proved. The drain task proves the
  bound of every drain wait instead, which is the rule the specification states. The cause bits
  and the stuck rule after a core drain expires are checked by assertions and tests only.
- The power stage finishes its run in cycle 198 and the limit stage posts in cycle 303, so each
  has 2 and 15 cycles of margin to its target. The power requests go first, from cycle 14, because
  no order of the 151 requests found by search gives the limit stage more room with the power
  stage by cycle 200.
- A core or leakage current below 2^-16 underflows to zero, because the currents are formed before
  the multiplication by the rail voltage. Firmware must scale `VOLT_EXPONENT` so that `V'` stays
  near 1.
- A core can run below its need at the running ratio for up to one held transaction and one epoch
  when the frequency target of its cluster is above the running ratio. A table-bank commit that
  raises the need at the running ratio is followed by a rail raise and a core step to the need of
  the target, and only a step at the running ratio may start while a further table commit is
  pending, so a second commit written before that step holds the cores back until the boundary
  that makes it. Firmware must not commit the table bank again until the cores have followed.
  `test_core_rails.SecondCommitBeforeCoresFollow` fails on it in the plant's supply check and is
  listed in `dv/known_failures.txt`. The soak's firmware keeps the rule. After a table commit has
  been made (`CTRL.TABLE` reads 0) it writes no table-bank register until `DVFS_RATIO_LO/HI`,
  `DVFS_CORE_UNCERTAIN` and `DVFS_CORE_VCODEn` show every core of every cluster certain and at or
  above its need plus trim at the applied ratio. A faulted cluster is waited for only once its
  fault has been cleared. The wait cuts the table commits of `SoakStorm` from 115 to 48 in its
  300 epochs, because clusters that ride out silent or late regulators follow slowly.
- The plant's supply check does not check the need of a faulted cluster, which issues no voltage
  request and must only fall to `SAFE_RATIO` or below, until its ports have been quiet for 24
  cycles after the fault is cleared.
- The plant's supply check accepts the old table bank for a cluster until its ports have been
  quiet for 24 cycles after a commit that raises a need, and checks only the dropout while a test
  has switched the DVFS scoreboard off.
- Mutants M11, M19, M28 and M40 are not caught by any test. Each changes a constant-folded function
  or a loop bound with no effect on the product configuration (M40 breaks the fraction of the boot
  log frequency, which is zero for the product's boot ratio of 16), and eqy proves each equivalent
  to the RTL.
  M32 is waived: it counts the DVFS timebase phase down instead of up, which passes phase 0 at the
  same visits, and eqy cannot pair the two phase encodings. M43 is waived: it compares a five-bit
  core index with `<=` instead of `<` against 32, both always true, and `dv/mutants/eqy/M43.eqy`
  proves it equivalent, but the proof took 10 to 25 minutes here, too long for CI. Two waivers is
  the most the table allows. M41 and M51 are killed by assertions of the RTL, not by a model
  comparison of their benches.
- Coverage excludes 21 lines of constant functions that run only at elaboration
  (`dv/coverage_waivers.txt`). Verilator 5.052 never counts a case item that returns from a
  function. No RTL uses that form now, and a new one would show as unhit lines although it runs.
- The limit stage ends a run only when a step or antilog response is missing at the boundary. A
  lost response to an earlier item of the run would go unseen, and the run would post on time with
  a stale working word. The LNS unit has no drop path, so either needs a fault of that unit.
- The DVFS table invariants in simulation (`a_lower_sufficient`, `a_raise_supported`) skip a request
  during which the table changed, because the unit bench writes tables freely. At the top level
  the register block keeps the table under the hold, so they check every request there. The fall
  of a faulted cluster to the safe ratio under any committed table is tested, not proved.
- Where the returned pool nearly cancels the die budget, the 1 ulp allowed for every ADD and SUB
  result moves the split budget by tens of ulp or more, and so does an average whose extended sum
  lies within its error of 2^-12 of a rounding edge, because it moves `B` by one ulp. The float64
  limit model bounds neither except at a cluster's cap. The checkers skip `clamped[c]` of a
  cluster whose cap test lies in that range (5 of about 11,000 runs at the probe seeds). A
  `log_f` further from the model than its tolerance (2 plus 16 times the gain) is accepted only
  within the range of the run redone from the stored averages over every ADD and SUB error of
  items 28 to 51, and the words of such a run are logged. A variant of the storm soak with a
  different firmware stream, not kept in the suite, shows this at epoch 51. Its stored long
  average is 4 units of 2^-16 above the model's and rounds one ulp higher, and with `B'` at 0.9%
  of `B` the design's `log_f[0]` and `log_f[3]` are 86 units below the model (3669 against 3755,
  3852 against 3938). Redone from the stored averages, the model gives exactly the design's
  values, which lie within the allowed ranges of 3438 to 3863 and 3621 to 4047.
- Flat cell counts of logically identical RTL differ by up to a few hundred cells between
  synthesis runs, so unit savings below about 200 cells are within that spread.
- The interrupt scoreboard runs its own power and limit models from the increments on the ports,
  and its powers are within 9 ulp of the design's. An LNS flag or a window average that falls this
  close to its edge leaves its `IRQ_STATUS` or `LNS_STATUS` bit open, and an open bit is compared
  again only after a clear or a status read. The `irq` pin is not compared while an open bit is
  enabled. Since the stage model takes each core at its own code, its die power is within 2 units
  of 2^-10 of the design's over 600 epochs of `SoakLight`, so the band of a window average is far
  wider than its error and leaves 18 of 32 `LIMIT_EXCEEDED` rises of that run open.
- Some rules are checked in the unit benches only, because a top-level test cannot reach them in
  its time or at all: the 32-bit timestamp and 23-bit start-time wraps, `DVFS_TIMEOUT_COUNT`
  saturation, the energy counter wrap at 2^64, energy requests refused while the limit stage holds
  the antilog converter, and the overrun rules of the power stage. A limit run is aborted at the
  top level only by forcing the LNS handshake of the limit controller, which needs the Verilator
  control file `dv/tb/limit_abort.vlt` (`test_limit_law.LawFlagsAcrossAbort`, `make top-epoch`).
- The fast-path scoreboard takes the limit source of the external throttle output from the stage
  model of the interrupt scoreboard. Where that model leaves an `exceeded` flag open, and while the
  interrupt scoreboard is switched off, `ext_throttle_out` is compared only in cycles in which
  another selected source holds it high. The soak test still draws `EXT_OUT_SELECT` without the
  limit bit.
- `test_reset.TransferAcrossReset` checks the refused `ENERGY_LO` read only through PSLVERR and its
  timing, because every counter is still 0 just after reset.
- The programmed X check of `make gate` replays one write schedule with one traffic seed
  (`gate_traffic`), and it checks that the outputs are known, not that they are right. The
  testbench repeats the port widths because Icarus Verilog 13 cannot parse `rtl/chb_pkg.sv`.
