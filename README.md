# Pyracantha-RF

Pyracantha-RF is a 512-entry, 64-bit physical register file in 16 banks of four
read and two write ports, together with the 8-wide, four-thread issue queue,
wakeup-select, bank arbitration, repair, bypass and flush pipeline that lets it
stand in for a 16-read, 8-write array. It targets ASAP7 at 384 MHz. The RTL is
Verilog-2005 and the testbench is class-based SystemVerilog for Verilator
5.052.

```
 dispatch (W slots)                                        flush
      |                                                      |
      v                                                      v
 +---------+   +-----------------+   +---------+   +-------------+
 | pyr_iq  |-->| pyr_sched       |-->| pyr_arb |-->| pyr_repair  |  kills, withdrawals,
 | queue   |<->| wakeup, select, |   | bank    |   | load        |  resolutions
 |         |   | broadcasts,     |<--| ports,  |<--| resolution  |<--- load hit/miss
 +---------+   | guard           |   | write   |   +-------------+
                +-----------------+   | slots,  |<------------------- fill
                       ^              | fills   |
                       |              +---------+
                       |                  |  read-stage control
                       |                  v
                       |   +-------------------------+   +-------------+
                       +---| pyr_byp                 |<->| pyr_prf     |
           fill broadcast  | producers, hold, bypass,|   | 16 banks of |
                           | issue ports, completion |   | pyr_bank_ram|
                           +-------------------------+   +-------------+
                              |            ^      |
                  issue ports v    results |      v completions
```

## Features

- 64-entry queue shared by up to eight threads, with per-thread caps and a
  registered per-thread dispatch ready.
- Wakeup from eight result lanes and a fill lane, with speculative load-hit
  wakeup and age-matrix oldest-first select onto typed issue ports. Each source
  takes its next state from a one-hot choice of dispatch match, held state,
  lane wakeup and late catch, and wakeup and select do not see the flush of
  their own cycle.
- Arbitration stage with bypass skip, read sharing, age-ordered bank port
  assignment, a write-slot reservation table with a one-cycle write hold, and a
  two-entry fill buffer.
- Repair that kills the conflicting micro-ops and the following group, withdraws
  their wakeups in the same cycle and replays load misses by speculation bit.
- Per-thread flush by ROB age. It takes effect in its own cycle everywhere
  except select, and a micro-op selected in the flush cycle is dropped in
  arbitration in the next cycle.
- A fill of a load without a destination (`s_fill_dest_valid` low) is neither
  broadcast nor written and only completes.
- Progress guard with a bound derived term by term in the interface
  specification.
- Parameters for 1 to 8 threads, 128 to 512 registers, 4 to 32 banks, 1 to 4
  read and 1 or 2 write ports per bank, issue width 2 to 8, and 32 or 64-bit
  data. An illegal combination stops elaboration.

The ports, timing and rules are in [doc/interface.rst](doc/interface.rst), the
pipeline and units in [doc/architecture.rst](doc/architecture.rst), the design
review in [doc/design_review.rst](doc/design_review.rst), and synthesis and
layout in [syn/README.rst](syn/README.rst).

## Using it

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every build of `builds.mk` and the proof build |
| `make elab` | Yosys reads every build and fails on a latch, loop, undriven or multiply driven net |
| `make test` | unit and top-level tests (`dv/run_tests.sh`), ending with `N passed, N failed` |
| `make coverage` | `make test` with line, branch and user coverage, then the coverage report |
| `make mutants` | one-line RTL faults from `dv/mutants/mutants.tsv`, each against its own test |
| `make formal` | SymbiYosys proofs at the proof build |
| `make synth` | full default build through OpenROAD flow synthesis and slow-corner timing (outside CI) |
| `make synth UNIT=pyr_sched` | one unit alone at full default parameters, timed against the unit budgets of `syn/unit.sdc` (outside CI) |
| `make pnr` | reduced-size layout of the block through routing at both corners, with the gate-level checks (outside CI) |
| `make pnr UNIT=pyr_arb_fill` | one unit laid out at full default parameters with the unit budgets of `syn/unit.sdc` (outside CI) |

The test command is `make test`. The builds in `builds.mk` are the default, one thread on 4 banks of 1R1W
(t1b4), two threads on 8 banks of 2R2W with a 4-wide issue (t2b8), six threads
on 16 banks of 3R2W with long latencies (t6b16), eight threads on 32 banks of
2R1W (t8b32), and the default without bypass skip (noskip) or without read
sharing (noshare).

## Continuous integration

CI runs `bash .ci/run` on a clean clone. Run as root, it installs any missing
Debian package it uses (make, g++, perl, python3, git, coreutils, gawk and
ccache), and it stops at once if Verilator 5.052, slang, Yosys, SymbiYosys or
the solvers are not on PATH, because the Debian packages of those are other
versions or do not exist. It needs nothing in `HOME`. The six stages then run
side by side and share one pool of jobs, `nproc` by default
(`bash .ci/run --jobs 2` limits it to two).

| Stage | Command | Summary line |
| --- | --- | --- |
| lint | `make lint` | `lint: all builds clean` |
| elab | `make elab` | `elab: all builds clean` |
| test | `make test COVERAGE=1` | `N passed, N failed` |
| coverage | `make coverage-report`, after test | `coverage: PASS lines ..., branches ..., N of N cover points hit` |
| formal | `make formal` | `N passed, N failed` |
| mutants | `make mutants` | `N killed, N survived, N not run` |

The test stage is `make test` with coverage collected on the way, so that the
tests run once. Each stage writes `build/ci/STAGE.log`. A stage fails when it
exits with an error, prints no summary line, or runs past its time limit
(`CI_STAGE_TIMEOUT`, 7,200 s by default), and CI fails when any stage fails. At
the end CI prints the wall and processor time and the summary line of every
stage, an estimate of the time on two cores, and the tail of each failing log.
Every Verilator model of the run is compiled through ccache, so a mutant build
reuses the objects of its baseline build.

`make test` verilates each build of `builds.mk` once, compiles it at `-Og` in
split files, and starts the tests of a build as soon as that build is ready,
so that builds, tests and unit testbenches run side by side. It uses the jobs
of the calling make (`make -j8 test`) or, without `-j`, two jobs.
`dv/run_tests.sh --jobs N` and `PYR_JOBS` set the number when you call the
runners directly. With `PYR_ONE_VERILATOR=1` only one model is verilated at a
time, which you should set on a machine short of memory. A test listed in `dv/tests/known_failures.txt` that fails is
counted as known and does not fail the run, and one that passes prints a note.
Unit tests are listed there as `unit UNIT BUILD TEST SEED REASON`.

## Coverage

`make coverage` runs `make test COVERAGE=1` and then `make coverage-report`.
Line, branch and user coverage are collected on the builds named in
`COVERAGE_BUILDS` of `builds.mk` (default and t1b4), and the other builds run
without it. The report merges the data of those runs with
`verilator_coverage`, sums each line and branch of `rtl/` over both builds, and
writes `build/tests/coverage-report/report.txt` and an lcov file
(`merged.info`) that you can open with `genhtml`.

Only points whose module is defined in `rtl/` are counted, so the testbench,
the checkers and the cover module never enter the figures. Verilator counts a
line once per statement block and a branch once per arm of an `if` or `case`,
and continuous assignments carry no point. `pyr_top.v` therefore has no
counted point, and the report lists it. A file of `rtl/` that holds an always
block but no point fails the report, because its build was not instrumented.

The report fails when fewer than 90% of the lines or of the branches are hit,
when a cover point is never hit, when a build of `COVERAGE_BUILDS` has no data,
when `verilator_coverage` is missing, or when a line of a data file cannot be
parsed. Lines left out of the count are listed with their reasons in
`dv/coverage/exclusions.tsv`, and the report prints every exclusion.

Before the repair and arbitration changes of this release, `make coverage`
counted 597 lines and 228 branches in 20 files of `rtl/` over 35 default and 6
t1b4 runs, and hit every line, 226 branches (99.1%) and all 51 cover points. A combinational always block runs in
every cycle, so its line points are hit by any test, and the branch figure
tells more. The two branches missed are in `pyr_byp.v` and
`pyr_sched_guard.v`, and are listed in the report.

The cover points of the test plan are covergroups in
`dv/coverage/pyr_cover.sv`, bound to `pyr_top`. Read their counts in the
report, because `get_coverage()` returns 0 under Verilator 5.052.

| Cover point | Bins |
| --- | --- |
| `kill_cg` | kill cause (read, write, following group, load miss) crossed with the class of the micro-op |
| `load_cg` | hit and miss on each load port |
| `skip_cg` | bypass skip served by a result in the read or issue-port cycle, a hold register, or a fill in either cycle |
| `flush_cg` | flush of a micro-op at dispatch, in the queue, arbitration, read stage or in flight |
| `cap_cg` | each thread holding more than `IQ_THREAD_CAP` - W entries |
| `queue_full`, `fill_buffer_full` | more than `IQ_ENTRIES` - W entries held, a fill offered to a full fill buffer |
| `read_share`, `two_beat_read` | one bank read shared by two micro-ops, a two-beat read |
| `fill_contention` | a fill and two fixed-latency writes for one bank in one cycle |
| `write_hold`, `write_kill` | a write held one cycle, a write-slot kill |
| `guard_entry`, `guard_exit` | the progress guard starts and ends |
| `flush_with_kill` | a flush in the cycle of a kill in the flushed thread |

## Measured results

Throughput is measured by the `throughput` and `throughput_random_dest` tests
of `make test` on the default build, over 10,000 cycles after warm-up. The
workload is four threads of independent ALU, multiply and load micro-ops in the
5:1:2 ratio of the ports, every source drawn uniformly from registers holding
committed values, 90% load hits, and destinations from a free list that
rotates over the banks in dispatch order (or uniformly random destinations for
comparison). Only the `throughput` test asserts the three targets.

| Figure | Target | Rotating destinations | Random destinations |
| --- | --- | --- | --- |
| completed micro-ops per cycle | at least 7.0 | 7.640 | 7.630 |
| bank-conflict kills (read, write and following group) | at most 4% of selected | 1.66% | 2.23% |
| of which read, write, following group | | 0.21%, 0.00%, 1.45% | 0.21%, 0.06%, 1.95% |
| gap to the unlimited-port model | within 3% | 1.42% (model 7.750) | 1.59% (model 7.753) |

A clean-clone `bash .ci/run` of this release, with an empty HOME on an
8-core machine, ended with lint and elaboration clean on every build and
`105 passed, 0 failed, 3 known` in `make test` (55 top-level tests over the
seven builds, and the unit tests of `pyr_arb`, `pyr_sched` and the reference
model), in 19 minutes. Its three known failures (`missing_resolution` on the
default build and `miss_kill_count` on the default and t2b8 builds) have
since been fixed and pass.

The reference model checks every operand delivered, every completion and,
through a write monitor bound at the register file's write lanes, every write
against the one producer it expects on that lane and cycle. Every result mixes
in a per-dispatch serial number, so two producers never write equal values.

Timing at 384 MHz (2,604 ps, slow corner, before placement):

| Run | Cells | Worst setup slack | Note |
| --- | --- | --- | --- |
| `make synth`, full block, RTL of 04ee4b5 | 944,572 | -598.3 ps | `s_flush_rob` through the flush compare of `pyr_repair` into the speculation bits of `pyr_sched_wake` |
| the netlist of the same run, register to register only | | +80.8 ps | `u_arb` ROB id through `pyr_repair` into the same speculation bits |
| the netlist of the same run, from inputs other than `s_flush_*` | | -206.5 ps | into the queue port counts (`u_iq/port_count`), and -166.7 ps from `s_disp_valid` into the thread bits of the age matrix |
| full block with the earlier scheduler (`syn/synth.sh`, which `make synth` now runs) | 961,000 | -1,374 ps | wakeup-select loop from `s_flush_rob` into the source ready bits |
| `make synth UNIT=pyr_sched`, this scheduler (age matrix 85,883, broadcast 51,443, wake 63,115) | 253,974 | -266 ps | dispatch port binding (`port_count`, `s_flush_rob` to `disp_port`) |
| the same run, every path but the binding | | +213 ps | source ready bits (+237 ps) and speculation bits (+213 ps) from `wake_withdraw` |
| `make synth UNIT=pyr_arb` | 28,590 | -208 ps | `ar_flush` (budgeted at 55% of the period) into the read-stage bank enables and conflict flags |
| `make synth UNIT=pyr_repair` | 1,325 | -178 ps | `rd_conflict_read` (from the read-stage register of `pyr_arb`, budgeted at 20% of the period) through the following-group kill to `wake_withdraw` and `bcast_cancel` (due at 25%) |
| `make synth UNIT=pyr_iq` | 54,784 | -33 ps | `s_flush_rob` through the flush compare of the dispatch slots to `disp_write` |
| `make synth UNIT=pyr_sched_bind` | 6,209 | -89 ps | `s_flush_rob` through the flush compare of the dispatch slots to `disp_port` of the top slot |

The unit run takes the repair outputs (`wake_withdraw`, `spec_miss` and the
kill vectors) as arriving at 25% of the period. `pyr_repair` no longer looks
at the flush for them, but its inputs from the issue-group and read-stage
registers arrive at 20%, so every path through it has at most 130 ps. The
full-block run (TNS -1,837,964 ps) was made on the RTL of 04ee4b5, before the
repair and datapath changes of this release, and its register file takes
517,310 cells, the scheduler 253,188 and the queue 87,942. Outputs meet their
budgets with 913 ps to spare. The full block has not been synthesized with
the repair and datapath changes.
`make elab` on the default build went from 858 s to 229 s with the per-entry
generate blocks of the scheduler (both on a loaded machine).

Layout at 384 MHz, routed, with parasitics extracted from the wires (commit
0815abd, whose RTL is that of 04ee4b5, before the repair and datapath changes
of this release):

| Run | Cells after synthesis, after routing | Cell area | WC setup, hold | BC setup, hold | DRC | Unrouted |
| --- | --- | --- | --- | --- | --- | --- |
| `make pnr UNIT=pyr_arb_fill` | 1,129, 1,294 | 170.9 um2 | +306.3 ps, +25.1 ps | +429.7 ps, +25.3 ps | 0 | 0 |
| `make pnr UNIT=pyr_repair` | 1,933, 3,139 | 353.4 um2 | -730.3 ps, +17.6 ps | -414.1 ps, +18.3 ps | 0 | 0 |

With the present block constraints and the frozen RTL (commit e1ffd29),
`make pnr UNIT=pyr_arb_fill` gives 810 cells after synthesis and 890 after
routing (142.1 um2), +35.3 ps setup and +67.1 ps hold at WC, +219.6 ps setup
and -5.1 ps hold at BC, no DRC violation and no unrouted net. The hold miss is
on `s_fill_ready`, a block port that the unit's own short tree (53 ps) drives
against the block tree's 280 ps.

The worst path of `pyr_repair` runs from `s_flush_rob` to `bcast_cancel`, as
in its synthesis. `pyr_bank_ram` and `pyr_arb`, the other units under 40,000
cells at default size, have not been laid out.

The reduced build of `make pnr` (its parameters are listed under Layout in
Synthesis and layout) synthesizes to 39,620 cells (5,580 um2) at 0815abd, and
its netlist passes both gate-level tests, `reset` from X and `directed`. No
layout of the block completed. The run at 0815abd reached global routing with
42,638 instances including tap cells (5,874.5 um2, 37.2% of the core), no
violating endpoint, a worst setup slack of +8.86 ps (WC) and a worst hold
slack of +11.32 ps (BC). Its
first detailed routing pass left 12,460 violations (13,992 in the earlier run
at 45% utilization without padding), mostly end-of-line keep-outs on M2. The
second pass was at 4,499 after 90% of the die when the kernel stopped the
router for lack of memory (14.7 GB resident with four threads, beside the
final CI run). Those figures are against the constraints of 0815abd, which
count port delays from the clock port. A second run with the present
constraints on the frozen RTL (commit e1ffd29) passed synthesis and both
gate-level tests and was stopped in clock tree synthesis, because it could not
finish in the time left. On the frozen RTL (7b47f11) the synthesis step of
`make pnr`, run alone, gives 40,109 cells, and both gate-level tests pass on
that netlist.

`make formal` runs the seven SymbiYosys tasks of `formal/pyr.sby` at the proof
build (2 threads, 2 banks of 1R1W, 8-entry queue, `GUARD_WAIT` 16,
`GUARD_KILLS` 9, `ROB_BITS` 3). Six of them prove their properties for all
time by k-induction, with helper invariants where needed: no bank read or
write port is granted twice in a cycle, each micro-op completes once and in
time or is flushed, no killed micro-op writes, the progress guard facts, and
the progress bound, which is 47 cycles at the proof build. The seventh covers
events to show that the runs are not empty. In the last `make formal` run, at
commit 795284b, all seven passed in 893 s on a loaded machine. Every property
also runs as a concurrent assertion in the bound checkers of every
`make test` build, and `formal/check_twins.sh` checks that they are there and
fires one of them on a faulty copy of the RTL. `formal/run_faults.sh` shows
with planted bugs that each task can fail. The tasks, their depths, times and faults are described
in [formal/README.rst](formal/README.rst).

`make mutants` runs the one-line faults of `dv/mutants/mutants.tsv` (these are
deliberate test bugs, applied to copies only), each against its own test on
the smallest build that reaches its line. On the RTL frozen at 7b47f11, with
two mutants at a time on a loaded machine, the 30 live rows ended with 27
killed, 2 shown equivalent and 1 waived, in 15 minutes of wall time and 22
minutes of CPU time. Rows m31, m35 and m36 were removed because the repair and
bypass changes removed their lines, and m42 to m44 were drawn in their place.
The outcome of each row is in `dv/mutants/results.tsv`. The `skip_chain` test
was added for mutant m35, which made a consumer of a read-stage ALU producer
take a bank read port and passed every other test, because nothing else
checked that an operand served by the bypass takes no port.

## Known issues

Each line is a missed target, an open fault or a feature not built yet, with
its reason.

- Full-size timing is not closed. The scheduler's wakeup-select loop meets
  384 MHz alone with 213 ps of slack, short of the 10% margin aimed for, and
  only if `pyr_repair` delivers its kill vectors and withdrawals at 25% of the
  period. They no longer depend on the flush, but the following-group kill
  reduces the read-stage conflict bits of `pyr_arb`, which arrive at 20%, and
  misses that budget by 178 ps. The 10% margin cannot be met on any path from
  another unit's register through `pyr_repair` to the loop under the present
  budgets. `pyr_iq` misses by 33 ps and the dispatch port binding by 89 ps,
  both from `s_flush_rob` through the flush compare of the dispatch slots, and
  `pyr_arb` misses by 208 ps from `ar_flush` into its read-stage registers.
  The read stage, the write lane ranking and the fill path have not been timed
  after their changes. The whole block on the RTL of 04ee4b5 misses by 598 ps
  (`make synth`), from `s_flush_rob` into the speculation bits of the wakeup
  logic, by 207 ps from other inputs into the queue port counts, and by 167 ps
  from `s_disp_valid` into the age matrix.
- `make pnr` has not completed a layout of the block, so the block has no
  routed slack, DRC count or unrouted net count. The run on the RTL of 04ee4b5
  ran out of memory in its second detailed routing pass with 4,499 violations
  left, and the run on the frozen RTL was stopped for lack of time. The
  detailed router needs about 15 GB with four threads.
- A unit laid out alone misses hold on block outputs whose clock tree is much
  shorter than the block's, because the block constraints place the outside
  registers at the block tree's 280 ps. `make pnr UNIT=pyr_arb_fill` misses by
  5.1 ps at BC on `s_fill_ready`.
- The reduced build is 109 cells over the 40,000 aimed for on the frozen RTL
  (40,109 cells), after the repair and datapath changes. No legal size left
  brings it under while keeping every feature and the two threads of the
  gate-level program.
- A timing check of that run's clock-tree database under the present block
  constraints found the flush inputs short of setup at the slow corner. Most
  of the shortfall is hold buffers that the earlier constraints put on
  `s_flush_rob`, and without them the path is close to zero slack. It is the
  path from `s_flush_rob` through the flush compare into the wakeup
  speculation bits that misses by 598 ps at full size.
- `pyr_repair` of 04ee4b5 laid out alone at default size misses setup by
  730 ps at the slow corner, on the same flush path as in its synthesis.
- The formal proofs hold at the proof build only, and they check control,
  never data values.
- A mutant build recompiles only the C++ files that the fault changes, except
  when the fault changes which signals Verilator keeps (m37 among them). The
  model header then changes and the whole model is compiled again, which took
  up to two minutes per mutant on the loaded machine instead of seconds.
- `make coverage` fails after the repair and arbitration changes of this
  release, because no test kills a load for its write slot any more
  (`kill_cg` bin `write_x_load`, hit in earlier runs by the tests on
  t1b4). Lines (98.9%) and branches (98.5%) stay above their limits, and the
  other 50 cover points are hit. Whether the arbitration can still kill a load
  for its write slot has not been checked, so neither a directed case nor an
  exclusion has been added. This run covered the default and t1b4 tests only,
  on the design before the scheduler changes merged last.
- CI with all six stages aims at half an hour and has not been timed on an
  idle machine. The last full `bash .ci/run --jobs 2`, before this release and
  with coverage on all seven builds, took 5,176 s and 6,841 processor seconds
  under a load of 12 to 23 on 8 cores, and two of its stages failed. Before
  the repair and arbitration changes of this release, under a load of 11 to
  29, `make lint` alone took 1,750 s and 405 processor seconds, and
  `make -j2 coverage` took 1,199 s and 1,429 processor seconds with the
  top-level models' objects already in the compiler cache. Elaboration,
  formal and mutants were not timed on this release. Verilator
  itself spends 487 processor seconds on the seven top-level models (120 on
  the default build with coverage), and a model's C++ compile without the
  cache takes longer still (the whole build of the default model with
  coverage took 862 processor seconds and t1b4 324, with almost nothing cached).
  From the processor seconds, two cores would need about an hour for the whole
  run. This is an estimate, not a measurement.
- `PROGRESS_BOUND` (287 cycles on the default build) adds up the worst case of
  each step, and no test comes near it. The longest wait measured was 73
  cycles (`guard_flush default iris`, before this release). The bound relies on
  one idle cycle between guards, which the `guard_turns` unit test checks, and
  it is checked by the bound progress checker in simulation only.
