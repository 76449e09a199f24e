# Pyracantha-RF

Pyracantha-RF holds two IP blocks for the integer cluster of an 8-wide,
four-thread SMT core on ASAP7 at 384 MHz. The register file block (`pyr_top`)
is a 512-entry, 64-bit physical register file in 16 banks of four read and two
write ports, together with the 8-wide, four-thread issue queue,
wakeup-select, bank arbitration, repair, bypass and flush pipeline that lets it
stand in for a 16-read, 8-write array. The rename engine (`pyr_rename`) renames
the micro-ops of up to eight threads onto physical tags with checkpoints and
free-list recovery, and its output is the register file block's dispatch port.
Each block has its own top, file list, builds, testbench and documents, and
either can be used alone. The RTL is Verilog-2005 and the testbenches are
class-based SystemVerilog for Verilator 5.052.

## Register file

Release 1.0 of this block passed `make pnr` at commit 81dcbb0 and CI at commit
f595050. Since then, timing work has changed the RTL of `pyr_arb`,
`pyr_repair`, `pyr_flush` and `pyr_iq`, and the dispatch port binding and the
issue group's flush drop of `pyr_sched`, and two new signals between units got
their budgets in `syn/unit.sdc`. The ports behave as in the release except in
a flush cycle, where the port binding now counts the dispatch slots that the
flush removes. The present RTL passes CI (Continuous integration below). The
reduced layout passed `make pnr` at 6d83618 with the port loads, slews and
uncertainty of `syn/constraint.sdc` (Layout below), and the later changes of
`pyr_iq` (db0af7b, 76ec57b, cce045c) and `pyr_sched` (57db2d1) have not been
laid out. It is not yet named a release, because its present RTL has no
finished layout and the unit layouts of the present constraints are not
complete (Known issues). The figures under Measured results are from the
release runs unless they name another commit.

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

### Features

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
  Kills, withdrawals and resolutions come from registered state, never from
  the flush of their own cycle.
- A live load whose hit or miss never arrives is taken as a hit, so it
  completes, frees its speculation slot and never hangs its thread. The port
  checker flags the omission as a protocol error.
- Per-cycle event counts (`perf_*`) sized for their worst case, 2W for
  `perf_kill_miss`.
- Per-thread flush by ROB age. It takes effect in its own cycle everywhere
  except select, the dispatch port binding and the dispatch ready, and a
  micro-op selected in the flush cycle is dropped in arbitration in the next
  cycle.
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

## Rename engine

The rename engine is new in this repository and is not yet part of a release,
because its present RTL has not been laid out (Layout below).
Every unit is in its final form, wired to its top and tested there, and its
figures below name the make target and commit that measured them.

```
 rename group (W slots, one thread)                         dispatch (W slots)
      |                                                            ^
      v                                                            |
 +-------------+   +--------------+   +--------------------------------------+
 | pyr_ren_dep |-->| pyr_ren_map  |-->| pyr_ren_out                          |
 | dependences |   | maps, old    |   | ready stage, written-tag compare,    |<-- written
 +-------------+   | tags         |   | output queue of three groups         |    tags
      |            +--------------+   +--------------------------------------+
      v               ^      ^           ^       |
 +--------------+     |      |           |       v
 | pyr_ren_free |-----+      |        +----------------+
 | free list    |<--+        |        | pyr_ren_ready  |<--- written tags
 +--------------+   |        |        | ready table    |
                    |        |        +----------------+
                    |   +---------------+     +---------------+
      commit ------>+---| pyr_ren_log   |<--->| pyr_ren_ckpt  |
      flush ----------->| log, recovery |     | checkpoints   |
                        +---------------+     +---------------+
```

### Features

- Up to W micro-ops of one thread renamed per cycle, back to back from one
  thread or from alternating threads, with dependences, old tags and repeated
  destinations resolved inside the group.
- A registered rename ready bit per thread that counts log room, free tags,
  recovery and room in a three-group output queue, so a taken group is never
  lost when the consumer stops.
- Source ready bits that follow the written-tag lanes from the next cycle, in
  the source-ready stage and in the output queue alike. With the lanes driven
  by the ROB from the register file block's completions, the bits keep that
  block's dispatch rule.
- Per-thread checkpoints of the map, taken for groups that ask for one,
  released in order as commit passes them and at a flush.
- Per-thread flush by ROB id with restore from a checkpoint or the committed
  map, a redo walk and a release walk, nested flushes, and recovery within
  F + 2 + max(k, 1) cycles for k redo steps.
- A free list in interleaved banks with W pops, W commit releases and 2W
  recovery releases a cycle, and tag conservation checked in every cycle.
- Parameters for 1 to 8 threads, 8 to 64 architectural registers, 128 to 512
  physical registers, width 2 to 8, ROB ids of 4 to 9 bits, 1 to 16
  checkpoints per thread and 1 to 17 written-tag lanes. An illegal combination
  stops elaboration.

The ports, timing and rules are in
[doc/rename_interface.rst](doc/rename_interface.rst), the units and recovery
timing in [doc/rename_architecture.rst](doc/rename_architecture.rst), the
design review in [doc/rename_design_review.rst](doc/rename_design_review.rst),
the testbench in [dv/rename/README.rst](dv/rename/README.rst), and its
synthesis in [syn/README.rst](syn/README.rst).

## Using it

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every build of `builds.mk` and the proof build of each block |
| `make elab` | Yosys reads every build and fails on a latch, loop, undriven or multiply driven net |
| `make test` | unit and top-level tests of both blocks and the integrated test (`dv/run_tests.sh`), ending with `N passed, N failed` |
| `make coverage` | `make test` with line, branch and user coverage, then the coverage report of each block |
| `make mutants` | one-line RTL faults of both blocks from `dv/mutants/mutants.tsv`, each against its own test |
| `make formal` | SymbiYosys proofs at the proof build of each block |
| `make synth` | full default build through OpenROAD flow synthesis and slow-corner timing (outside CI) |
| `make synth UNIT=pyr_sched` | one unit alone at full default parameters, timed against the unit budgets of `syn/unit.sdc` (outside CI) |
| `make pnr` | reduced-size layout of the block through routing at both corners, with the gate-level checks (outside CI) |
| `make pnr UNIT=pyr_arb_fill` | one unit laid out at full default parameters with the unit budgets of `syn/unit.sdc` (outside CI) |
| `make synth BLOCK=rename` | the rename engine's full default build through synthesis and slow-corner timing against `syn/rename.sdc` (outside CI) |
| `make synth UNIT=pyr_ren_map` | one rename unit alone, timed against the budgets of `syn/rename_unit.sdc` (outside CI) |
| `make pnr BLOCK=rename` | reduced-size layout of the rename engine through routing at both corners, with its gate-level checks (outside CI) |

The test command is `make test` (CI runs it as `make test COVERAGE=1`). The builds in `builds.mk` are the default, one thread on 4 banks of 1R1W
(t1b4), two threads on 8 banks of 2R2W with a 4-wide issue (t2b8), six threads
on 16 banks of 3R2W with long latencies (t6b16), eight threads on 32 banks of
2R1W (t8b32), the default without bypass skip (noskip), and the default
without read sharing and with a one-cycle multiply on its own port
(noshare). The rename engine's builds, named `ren_*`, are the default
(ren_default), one thread at width 2 with 128 registers (ren_t1w2), eight
threads of 16 registers at width 4 with 16 checkpoints (ren_t8a16), two
threads of 64 registers at width 6 with one checkpoint and 9-bit ROB ids
(ren_c1), and six threads of 12 registers at width 3 with 4-bit ROB ids and
one written lane (ren_t6w3). The build int_default runs the integrated test,
in which the rename engine's default build drives the register file block's
default build. A test list line may end with plusargs for its run, and the
runner picks the testbench from the build name (`ren_` and `int_`). The
testbench families, their sources and the seed hash are kept in
`dv/families.sh`, which both the test runner and the mutant runner read.

## Continuous integration

CI runs `bash .ci/run` on a clean clone. Run as root, it installs any missing
Debian package it uses (make, g++, perl, python3, git, coreutils, gawk and
ccache), and it stops at once if Verilator 5.052, slang, Yosys, SymbiYosys or
the solvers are not on PATH, because the Debian packages of those are other
versions or do not exist. It needs nothing in `HOME`. The six stages then run
side by side and share one pool of jobs, `nproc` by default
(`bash .ci/run --jobs 2` limits it to two). Every stage covers both blocks.

| Stage | Command | Summary line |
| --- | --- | --- |
| lint | `make lint` | `lint: all builds clean` |
| elab | `make elab` | `elab: all builds clean` |
| test | `make test COVERAGE=1` | `N passed, N failed` |
| coverage | `make coverage-report`, after test | `coverage: PASS register file (...), rename engine (...)` |
| formal | `make formal` | `N passed, N failed` |
| mutants | `make mutants` | `N killed, N survived, N not run` |

The test stage is `make test` with coverage collected on the way, so that the
tests run once. Each stage writes `build/ci/STAGE.log`. A stage fails when it
exits with an error, prints no summary line, or runs past its time limit
(`CI_STAGE_TIMEOUT`, 7,200 s by default), and CI fails when any stage fails. At
the end CI prints the wall and processor time and the summary line of every
stage, an estimate of the time on two cores, and the tail of each failing log.
Every Verilator model of the run is compiled through ccache, so that a mutant
build can reuse the objects of its baseline build.

`make test` verilates each build of `builds.mk` once, compiles it at `-Og` in
split files, and starts the tests of a build as soon as that build is ready,
so that builds, tests and unit testbenches run side by side. It uses the jobs
of the calling make (`make -j8 test`) or, without `-j`, two jobs.
`dv/run_tests.sh --jobs N` and `PYR_JOBS` set the number when you call the
runners directly. With `PYR_ONE_VERILATOR=1` only one model is verilated at a
time, which you should set on a machine short of memory. A test listed in `dv/tests/known_failures.txt` that fails is
counted as known and does not fail the run, and one that passes prints a note.
Unit tests are listed there as `unit UNIT BUILD TEST SEED REASON`.

A clean-clone `bash .ci/run` at commit eeaf019, with an empty HOME and 8
jobs on an idle 8-core machine, passed every stage in 1,108 s (18.5 minutes)
and 6,933 processor seconds. The later commits change documents only.
A second clean-clone run at 2e5a19f, started with `taskset -c 0,1` so that
it had two cores of that machine and `nproc` gave 2 jobs, passed every stage
in 3,447 s (57.5 minutes) and 6,874 processor seconds, within the two-hour
limit of CI. A machine with two cores and less memory than this one's 24 GiB
has not been tried.

| Stage | Seconds on 8 cores | Processor seconds on 8 cores | Seconds on 2 cores | Result of both runs |
| --- | --- | --- | --- | --- |
| lint | 403 | 451 | 511 | every build of both blocks clean |
| elab | 142 | 258 | 242 | every build of both blocks clean |
| test | 828 | 3,831 | 3,201 | `163 passed, 0 failed` (113 of the register file, 47 of the rename engine and 3 integrated) |
| coverage | 5 | 5 | 4 | register file lines 99.2%, branches 97.5%, 51 of 51 cover points, rename engine lines 100.0%, branches 100.0%, 13 of 13 cover points |
| formal | 548 | 502 | 470 | `10 passed, 0 failed` (7 of the register file, 3 of the rename engine) |
| mutants | 1,108 | 1,886 | 1,545 | 55 killed, 0 survived, 4 equivalent, 1 waived (30 live rows of each block) |

The cache served 123 of 1,458 compiles on 8 cores and 125 on 2 cores.

## Coverage

`make coverage` runs `make test COVERAGE=1` and then `make coverage-report`,
which reports each block against its own file list, builds, cover module and
exclusions, and fails when either report fails. The rename engine's report
takes the builds of `REN_COVERAGE_BUILDS` (ren_default and ren_t1w2), its
cover points in `dv/rename/coverage/pyr_ren_cover.sv` and its exclusions in
`dv/rename/coverage/exclusions.tsv`, and it is written to
`build/tests/ren-coverage-report/`. The rest of this section describes the
register file's report, and the rename engine's works the same way.

For the register file, line, branch and user coverage are collected on the builds named in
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

In the CI run of this release (see Tests), the report counted 611 lines and
202 branches in 20 files of `rtl/` over 40 default and 9 t1b4 runs, and hit
604 lines (98.9%), 199 branches (98.5%) and all 51 cover points. A
combinational always block runs in every cycle, so its line points are hit by
any test, and the branch figure tells more. The lines and branches missed are
listed in the report.

The cover points are covergroups in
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

## Measured results of the register file

Throughput is measured by the `throughput` and `throughput_random_dest` tests
of `make test` on the default build, over 10,000 cycles after warm-up. The
workload is four threads of independent ALU, multiply and load micro-ops in the
5:1:2 ratio of the ports, every source drawn uniformly from registers holding
committed values, 90% load hits, and destinations from a free list that
rotates over the banks in dispatch order (or uniformly random destinations for
comparison). Only the `throughput` test asserts the three targets. A micro-op
counts as issued when the scheduler selects it, so the kill share is of the
micro-ops selected (`perf_selected`). The figures below are from the CI run
named under Tests.

| Figure | Target | Rotating destinations | Random destinations |
| --- | --- | --- | --- |
| completed micro-ops per cycle | at least 7.0 | 7.640 | 7.630 |
| bank-conflict kills (read, write and following group) | at most 4% of issued micro-ops | 1.66% | 2.23% |
| of which read, write, following group | | 0.21%, 0.00%, 1.45% | 0.21%, 0.06%, 1.95% |
| gap to the unlimited-port model | within 3% | 1.42% (model 7.750) | 1.59% (model 7.753) |

### Tests

A clean-clone `bash .ci/run --jobs 6` at commit f595050 (the RTL, tests and
constraints of this release), with an empty HOME on an 8-core machine whose
layout run (`make pnr`) was routing beside it, passed every stage in 1,708 s
(28.5 minutes) and 7,121 processor seconds. A second run at bced301, which
adds documents only, took 900 s (15 minutes) and 7,039 processor seconds with
all 8 jobs on the idle machine, with the same results.

| Stage | Seconds | Processor seconds | Result |
| --- | --- | --- | --- |
| lint | 543 | 400 | every build clean |
| elab | 196 | 264 | every build clean |
| test | 1,704 | 4,812 | `113 passed, 0 failed` (62 top-level tests over the seven builds, and 51 unit tests of `pyr_arb`, `pyr_sched` and the reference model) |
| coverage | 4 | 3 | lines 98.9%, branches 98.5%, 51 of 51 cover points hit |
| formal | 739 | 529 | `7 passed, 0 failed` |
| mutants | 917 | 1,113 | 27 killed, 0 survived, 2 equivalent, 1 waived |

No test is listed as a known failure. On a 2-core machine the run would take
at least the processor seconds over two, about an hour. That is an estimate
and has not been measured.

The reference model checks every operand delivered, every completion and,
through a write monitor bound at the register file's write lanes, every write
against the one producer it expects on that lane and cycle. Every result mixes
in a per-dispatch serial number, so two producers never write equal values.

### Timing before placement

Timing is at 384 MHz (2,604 ps) at the slow corner before placement, with the
port loads, input slews and clock uncertainty of `syn/constraint.sdc`. A unit
run (`make synth UNIT=...`) takes the budgets of `syn/unit.sdc` for the
signals between units, and the aim is a slack of at least 10% of the period
(260 ps) on every path. The first column was measured before the port loads,
slews and uncertainty were added, on the commit it names, and the second with
them.

| Unit (`make synth UNIT=`) | Without load, slew and uncertainty | Now | Worst path now |
| --- | --- | --- | --- |
| `pyr_sched`, wakeup-select loop | +1.9 ps (256,632 cells, 5cbcb1c) | +14.0 ps (255,307 cells, 57db2d1) | `port_count` through the rank pick of `pyr_sched_bind` to `disp_port` |
| `pyr_sched_bind`, dispatch port binding | +76.0 ps (4,361 cells, 5cbcb1c) | +52.5 ps (4,153 cells, 3bf80c9) | `port_count` through the rank pick to `disp_port` |
| `pyr_repair` | +78.7 ps (1,441 cells, af229b9) | +77.5 ps (1,405 cells, 6d83618) | `rd_conflict_any` to `wake_withdraw` |
| `pyr_iq` | +12.0 ps (54,082 cells, da25f3b) | +77.6 ps (56,543 cells, 76ec57b) | an entry valid register through the free ranking and the slot placement to `disp_write` |
| `pyr_arb` | +282.6 ps (26,177 cells, af229b9) | +232.4 ps (26,837 cells, 6d83618) | `rd_conflict_read` register to its port |
| `pyr_byp` | +258.8 ps (52,437 cells, d432633) | +208.8 ps (52,597 cells, 1d8cba4) | a flight destination register to `wr_due` |
| `pyr_prf` | +295.2 ps (449,122 cells, 4e8ae36) | +246.8 ps (447,823 cells, 1d8cba4) | `wr_valid` to a bank row register |
| `pyr_bank_ram` | +319.1 ps (22,352 cells, d432633) | +269.1 ps (22,352 cells, 6d83618, `read_addr` at 0.20) | `read_addr` to `read_data` |
| `pyr_arb_fill` | +372.7 ps (804 cells, d432633) | +297.3 ps (804 cells, 6d83618) | `s_flush_rob` to `fill_claim_valid` |

With the uncertainty, `pyr_sched_bind` missed its budgets by 32.1 ps at
6d83618, on `s_disp_class` through the class select of the rank to
`disp_port`. Each slot is now ranked among the lower slots of every class, and
its own class picks among those ports last (3bf80c9). `pyr_iq` missed by 80.1
ps at 6d83618, on `s_flush_rob` through the flush compare of the dispatch
slots to `disp_write`. Synthesis takes every input to arrive at the start of
the cycle, so in the flattened queue it built the compare of the late flush as
a ripple chain beside the deeper ranking of the registered valid bits. The
ranking and the slot placement are now kept modules of their own
(`pyr_iq_free`, `pyr_iq_slot`, db0af7b and 76ec57b). `pyr_sched` missed by
80.4 ps at 1d8cba4, from `last_flush_rob_reg` through the compare with the
issue group's ROB ids to `ar_dropped`, which synthesis also built as a ripple
chain. The select now picks each entry's flush match from the queue along with
its other fields, and the issue-group register keeps it, so `ar_dropped`
leaves a register through one AND (57db2d1). The bound checker `pyr_drop_chk`
compares `ar_dropped` in every test with the registered flush and the group's
thread and ROB id, and it passed with the earlier RTL too (9 tests of the
t1b4, t2b8 and default builds).

`make synth` of the full default build at commit 6d83618 gives 852,213 cells
and a worst setup slack of +133.0 ps at the slow corner before placement, with
no negative slack on any path (+176.7 ps at d432633 without the port loads,
slews and uncertainty). The aim of 260 ps is missed on the ten worst paths
(+133.0 ps to +203.0 ps), which all run from `s_flush_rob` (an input at 0.30
of the period) through the flush compare of the queue entries and the count of
flushed entries of each port into the per-port counts of `pyr_iq`. The
register file takes 449,504 of the cells, the scheduler 254,231, the bypass
65,424, the queue 55,123, arbitration 26,573 and repair 1,358. Commits 3bf80c9
(dispatch port binding), 57db2d1 (the registered flush drop of the issue
group) and db0af7b, 76ec57b and cce045c (the kept submodules of `pyr_iq`) came
later, and the block has not been synthesized again since. The unit figures
are tighter than the block figure because a unit run fixes every signal
between units at its budget in `syn/unit.sdc`, and the paths of the block need
not use those budgets in full.

### Layout

`make pnr` lays out the whole block at a reduced size through the stock flow
at both corners, with 2 threads, 128 registers of 32 bits, 4 banks of 1R1W, a
2-wide issue and an 8-entry queue. These are the smallest legal sizes that
keep every feature and the two-thread gate-level program. The multiply has
port 0 to itself at latency 1, and ALU and loads share port 1. The full build
is over 800,000 cells, far past the 40,000 that the flow lays out in
reasonable time.

At commit 6d83618, with the port loads, slews and uncertainty of
`syn/constraint.sdc`, `make pnr` passed. The RTL of the register file has
changed since in the port binding of builds without a shared issue port
(3bf80c9), which the reduced build does not elaborate, in the kept submodules
of `pyr_iq` (db0af7b, 76ec57b, cce045c) and in the registered flush drop of
`pyr_sched` (57db2d1). None of these has been laid out. A layout at 4206626,
which holds all but cce045c (a function moved into `rtl/pyr_defs.vh`),
passed both gate-level checks on its netlist and was stopped in detailed
routing to free the machine for CI. The route step of the 6d83618
run was stopped once for memory, during the first pass of detailed routing, while
the engine's layout shared the machine, and it was started again from the
saved global route with the same flow settings. The detailed router then took
109 minutes on 3 cores, with five passes (11,641 violations after the first),
and peaked at 13.7 GB. The figures of release 1.0 (81dcbb0, without the port
loads, slews and uncertainty) are given beside them.

| Figure | Target | 6d83618 | Release 1.0 |
| --- | --- | --- | --- |
| cells after synthesis | under 40,000 | 39,889 | 39,345 |
| cells after routing, fill and tap cells apart | | 37,845 (83,855 fill and tap) | 37,141 (83,476 fill and tap) |
| cell area | | 5,600.8 um2 in a core of 15,844.3 um2 (35.3%) | 5,594.4 um2 in a core of 15,837.5 um2 (35.3%) |
| worst setup slack, slow corner (WC) | 0 ps or more | +222.7 ps | +336.4 ps |
| worst hold slack, slow corner (WC) | 0 ps or more | +43.2 ps | +62.8 ps |
| worst setup slack, fast corner (BC) | 0 ps or more | +352.4 ps | +439.6 ps |
| worst hold slack, fast corner (BC) | 0 ps or more | +10.2 ps | +29.4 ps |
| setup TNS at both corners | 0 ps | 0 ps | 0 ps |
| DRC violations after detailed routing | 0 | 0 | 0 |
| unrouted nets | 0 | 0 | 0 |

The slack is from OpenSTA on parasitics extracted from the routed wires. The
synthesized netlist of 6d83618 passed both gate-level tests in Icarus with the
ASAP7 cell models: `reset`, which starts from X and checks that every ready,
valid and completion output is known after reset, and `directed`, a top-level
program of 13 micro-ops on two threads with a load hit and miss, a fill and a
flush. The directed program now keeps at most 2^(R-1) - 1 micro-ops of a
thread in flight, and it passed again on the netlist of 6d83618
(`syn/gate/run_gate.sh` run alone).

`make pnr UNIT=<module>` lays out one unit at default size. Three units were
laid out with the port loads, slews and uncertainty, `pyr_arb_fill` and
`pyr_repair` at commit 6d83618 and `pyr_bank_ram` at 5f33368, and all three
passed with no DRC violation and no unrouted net. The second column gives the
figures with the earlier constraints, on the commit named there.

| Unit (`make pnr UNIT=`) | Earlier constraints: setup, hold at WC and BC | Cells after routing | Cell area in core | Setup, hold at WC | Setup, hold at BC |
| --- | --- | --- | --- | --- | --- |
| `pyr_bank_ram` | +18.1, +35.8, +295.4, +14.5 ps (060119d) | 21,421 | 2,753.6 um2 in 7,752.3 um2 | +57.6 ps, +38.5 ps | +358.2 ps, +7.6 ps |
| `pyr_arb_fill` | +318.4, +50.1, +460.6, +43.2 ps (060119d) | 879 | 139.0 um2 in 371.6 um2 | +236.5 ps, +55.3 ps | +387.4 ps, +24.8 ps |
| `pyr_repair` | +65.5, +12.3, +169.5, +9.6 ps (af229b9) | 1,970 | 237.6 um2 in 532.9 um2 | +28.5 ps, +39.5 ps | +126.9 ps, +6.8 ps |

The first finished layout of `pyr_bank_ram` with the present constraints, at
1d8cba4, missed setup at the slow corner by 8.0 ps (TNS -14.5 ps) on
`read_addr` through the row decode and the read mux to `read_data`, with
`read_addr` held to the default arrival of 0.20. That address is a bank's
slice of `rd_bank_read_row`, which leaves the read-stage register at 0.15, so
`syn/unit.sdc` now gives it that arrival (5f33368), and the layout above
passed with it. Its route step took 121 minutes on 3 cores, and the detailed
router needed eight passes (9,918 violations after the first) and peaked at
8.3 GB. One bank takes 2,753.6 um2 of cells, so the sixteen banks of the
default build take about 44,000 um2 before their wiring is counted. The logic of
the three units has not changed since 6d83618. `pyr_arb` (26,837 cells) has not been
laid out. The flow, its constraints and reports
are in [syn/README.rst](syn/README.rst).

### Formal proofs

`make formal` runs the seven SymbiYosys tasks of `formal/pyr.sby` at the proof
build (2 threads, 2 banks of 1R1W, 8-entry queue, `GUARD_WAIT` 16,
`GUARD_KILLS` 9, `ROB_BITS` 3). Six prove their properties for all time by
k-induction, with helper invariants where needed: no bank read or write port
is granted twice in a cycle, each micro-op completes once and in time or is
flushed, no killed micro-op writes, the progress guard facts, and the progress
bound, which is 47 cycles at the proof build (depth 47, induction closing at
46). The seventh covers events to show that the runs are not empty. Every
property also runs as a concurrent assertion in the bound checkers of every
`make test` build, `formal/check_twins.sh` fires one of them on a faulty copy
of the RTL, and `formal/run_faults.sh` shows with 13 planted bugs that each
task can fail. In the CI run of this release (f595050) all seven tasks passed
in 739 s. The tasks, depths and faults are in
[formal/README.rst](formal/README.rst).

### Mutants

`make mutants` runs the one-line faults of `dv/mutants/mutants.tsv` (these are
deliberate test bugs, applied to copies only), each against its own test on
the smallest build that reaches its line. In the CI run of this release
(f595050) the 30 live rows ended with 27 killed, 2 shown equivalent with eqy
and 1 waived, in 15 minutes of wall time and 19 minutes of processor time at
two jobs. Rows m08, m31, m35 and m36 are marked removed because their lines are
gone, and m42 to m44 were drawn in their place. The `skip_chain` test was
added for m35, which made a consumer of a read-stage ALU producer take a bank
read port, and the `load_write_kill` test for the cover point of a load
killed for its write slot. Since then m44 (its line moved into `pyr_iq_free`),
m83 (it does not build) and m84 (its line moved into `rtl/pyr_defs.vh`) were
removed, and m86 is the row drawn in their place at b1b14a8. m84 had survived
its drawn test and was killed by the scheduler unit test `sched t2b8 random
elm`, which checks every port binding. m86 (the start value of each part of
the flushed-entry count) is shown equivalent on every build, because
`IQ_ENTRIES` must be a power of two, so the wrong start values add up to a
multiple of the count's range. The CI run under Continuous integration gives
the outcome of every present row, and `dv/mutants/results.tsv` of each row.

## Measured results of the rename engine

Each figure below names the make target that measured it and the commit of the
RTL it was measured on. The CI run that adds this engine is reported under
Continuous integration above.

### Throughput and recovery

`make test` runs the `throughput` test on ren_default and ren_t1w2, with the
consumer always ready and commits keeping pace, first one thread back to back
and then threads in turn. It asserts at least 0.99 W renamed and shown per
cycle over 1,000 cycles after warm-up, and in the CI run at eeaf019 it
measured 8.000 on ren_default and 2.000 on ren_t1w2 in both patterns.
`recover_bound`, `flush_ckpt_edges`, `flush_nested` and `flush_all_threads`
assert the recovery bound of the interface (the ready bit low in F + 1 and
high again by F + 2 + max(k, 1)), and every recovery in them met it with no
cycle to spare. The bound recovery checker asserts the same bound in every
rename test, with the restore point and k worked out from the ports by the
rule of the interface, and it fails a restore from an older point than that
rule allows (`recover_old`).

### Tests

The rename engine has 47 top-level tests on its five builds (random, flush,
reset, and directed tests of every corner case of its architecture and every
finding of its design review), and three integrated tests on int_default, in
which its default build drives the register file block's default build for
20,000 cycles: `integration` on two seeds, and `integration_reset`, which
resets both blocks twice in mid-traffic and offers a flush, results and a
fill in the first cycle after each reset. In these tests the engine's
written-tag lanes are taken from the register file's 17 internal write lanes,
which are not ports of `pyr_top`. Every operand value is checked against a
value model of program order, both blocks' bound checkers run, and every
thread wraps its ROB ids and fills its window of 127 micro-ops several times.
`protocol_errors` breaks every rule of the
interface's protocol-error list on purpose, among them a flush naming a
micro-op still inside the engine (`flush_unshown`) and a commit of a
micro-op not yet shown (`cmt_unshown`), and expects exactly those rules to
fire. The reference model checks every shown micro-op's ROB
id, source tags, source ready bits and destination tag, and the bound checkers
check tag conservation, every pop and push of the free list, the recovery
bound and the environment's rules in every cycle.

### Coverage

In the CI run at eeaf019, the coverage report of the engine counted 206
lines and 106 branches in 14 files over 20 ren_default and 6 ren_t1w2 runs,
and hit every one of them and all 13 cover points. The constant functions of
`rtl/pyr_rename.v` and `rtl/pyr_ren_defs.vh`, which run only at elaboration,
are excluded with their reasons (6 lines and 2 branches).

### Formal proofs

`make formal` runs three tasks of `formal/rename.sby` at the proof build (2
threads, 8 architectural registers, 32 physical registers, width 2, 2
checkpoints, ROB ids of 4 bits). The recovery bound (`recover_start`,
`recover_late`) is proved for all time by k-induction, closing at depth 3.
Tag conservation, no pop of a live tag and no double release (`tag_conserved`,
`tag_taken`, `tag_push_free`, `tag_push_twice`) are proved to depth 9 only,
and the cover task reaches all seven of its events. Five planted bugs
(`formal/run_faults.sh`) each fail their task. A fourth task, `ren_maps`,
holds the helper invariants that an induction of the tag properties needs
(the maps, checkpoints and old tags of the log tied to the committed map),
but it is not decided within 15 minutes, so `make formal` does not run it.
The tasks, depths and gaps are in [formal/README.rst](formal/README.rst).

### Mutants

`make mutants` runs 30 rows drawn across the engine's units from commit
4a0bcd1 (m45 to m74), with m75 drawn at 8d9eae1 in place of m61, which does
not build, m76 to m78 drawn at f4bef9b in place of m58, m62 and m66, whose
lines the timing work removed, and m79 drawn at 25e1852 in place of m77,
which does not build. m80 and m81 were drawn at aceb91e in place of m46 and
m74, whose lines moved into `pyr_ren_dep_rank`, and m82 at f7a37cc in place
of m67, whose line the free list's push count replaced, and m85 at 217f314 in
place of m60, whose line moved into `pyr_ren_log_pick`. These are deliberate test
bugs, applied to copies only. m81 (the urgency compare of the release-lane
grant) survived its drawn test, which has one thread and so no grant, and
`flush_all_threads` on the default build kills it.
m78 (the range check of a source register) first survived, because
`protocol_errors` named registers past the first one out of range. The test
now names `AREGS` itself, and kills it. m52 (the reset value of the output
stage's watch bits) is shown equivalent from reset on every rename build by a
SymbiYosys miter. None is waived. The CI run under Continuous integration
gives the outcome of every row.

### Synthesis

Timing is at the slow corner before placement, with the port loads, input
slews and clock uncertainty of `syn/rename.sdc`. `make synth BLOCK=rename` of
the full default build at commit 535776b gives 302,097 cells and a worst setup
slack of +88.9 ps, against the aim of 260 ps. The worst paths are the one path
from an input to an output, from `m_disp_ready` through the head group's
AND-OR to `m_disp_valid`, which the port budgets give 260 ps less the setup
uncertainty, so its slack can never reach the aim. Every other path has at
least +368.5 ps, the worst of them from `s_flush_rob` into the count of the
free list, which c688304 rewrote after that run. At 6d83618, before the head
group of `pyr_ren_out` was registered for each thread, the same run gave
306,311 cells and +5.2 ps on that path (+110.0 ps at f4bef9b without the port
loads, slews and uncertainty). Every other path had at least +400.9 ps, the
worst of them from a release walk register of `pyr_ren_log` into the free
list's slot tags.

Unit runs (`make synth UNIT=...`) against the budgets of
`syn/rename_unit.sdc` give the figures below. The first column was measured
before the port loads, slews and uncertainty were added, and the second with
them, each on the commit it names.

| Unit | Without load, slew and uncertainty | Now | Worst path now |
| --- | --- | --- | --- |
| `pyr_ren_dep` | +3.0 ps (1,215 cells, d1a4d8b) | +10.6 ps (1,274 cells, ffd31ba) | `s_ren_dest_areg` through the register search to `dest_prev` |
| `pyr_ren_free` | +31.9 ps (33,604 cells, 1814c50) | +71.5 ps (32,401 cells, c688304) | `dest_rank` through the rank select to `new_tag` |
| `pyr_ren_map` | +53.0 ps (40,934 cells, 286249f) | +3.0 ps (40,934 cells, 6d83618) | `ren_thread` through the thread select to `snapshot` |
| `pyr_ren_ckpt` | +292.6 ps (42,867 cells, 1814c50) | +242.6 ps (42,867 cells, 6d83618) | restore registers to their ports |
| `pyr_ren_ready` | +468.5 ps (28,861 cells, db08e32) | +418.8 ps (28,861 cells, 6d83618) | `stage_src*_tag` through the table read to `stage_src*_table` |
| `pyr_ren_out` | +110.0 ps (21,928 cells, db08e32) | +49.0 ps (21,630 cells, 84706f2) | `m_disp_ready` through the head group's AND-OR to `m_disp_valid` |
| `pyr_ren_log` | -146.6 ps (133,518 cells, dfaf59b) | +54.6 ps (130,867 cells, 217f314) | `s_ren_thread` through the thread select of `pyr_ren_log_pick` to `ren_rob` |

With the uncertainty, `pyr_ren_dep` missed its budgets by 72.1 ps and
`pyr_ren_free` by 18.1 ps at 6d83618. The register searches and destination
ranks of `pyr_ren_dep` are now modules of their own that synthesis keeps
apart from the slot prefix (`pyr_ren_dep_search`, `pyr_ren_dep_rank`), the
free list counts its recovery pushes in a prefix tree and compares the room
against counts found ahead of them, and `pyr_ren_out` registers the slots of
the head group for each thread, so `m_disp_ready` meets one AND-OR on its way
to `m_disp_valid`. `pyr_ren_log` missed by 222.5 ps at 1d8cba4 on the same
path as before, and by 189.6 ps from `s_flush_rob` to `flush_take`. The decode
of `s_ren_thread` drove a chain of five buffers into the bank decode of the log
writes with `ren_rob` at its far end, and the flush test ran through a ripple
subtract. The thread select is now a kept module of its own
(`pyr_ren_log_pick`), and the flush and keep decisions take their ports
straight into another (`pyr_ren_log_flush`), where `s_flush_rob` meets only
compares with bounds found from registers (217f314).

### Layout

`make pnr BLOCK=rename` lays the engine out at a reduced size, because the
full build is about 300,000 cells (302,097 at 535776b): 2 threads of 16
registers, 128 physical registers, width 4, ROB ids of 5 bits, 2 checkpoints,
4 written lanes and 4 opcode bits. These keep the per-thread flush,
alternating groups, the wait for the recovery push lanes, both restore sources
and the dependence logic of a wide group. Its synthesized netlist goes through
the gate-level checks of `syn/gate/pyr_ren_gate_tb.v` in Icarus from X:
`reset`, which checks every control output known and idle after reset, and
`directed`, 38 groups on two threads with in-group dependences, checkpoint
requests and a checkpoint miss, a stalled consumer, a flush with recovery and
ROB id wrap, checked against a model of the interface in the testbench.

At commit 39cdb8b, with the port loads, slews and uncertainty of
`syn/rename.sdc`, `make pnr BLOCK=rename` passed. The RTL is that of c05a5f9,
with the restructured `pyr_ren_dep`, `pyr_ren_free` and `pyr_ren_out`. The
layout keeps `rst`, `m_disp_ready` and `m_disp_valid` side by side on one edge
(`syn/rename_pins.tcl`). Its route step took 115 minutes on 4 cores of a
machine shared with another layout, and the detailed router needed six passes
(14,717 violations after the first) and peaked at 11.1 GB. The figures of the
first finished layout (6d83618, pins placed by the flow alone) are given
beside them.

| Figure | Target | 39cdb8b | 6d83618 |
| --- | --- | --- | --- |
| cells after synthesis | under 40,000 | 32,757 | 33,504 |
| cells after routing, fill and tap cells apart | | 30,500 (66,173 fill and tap) | 30,920 (67,229 fill and tap) |
| cell area | | 4,145.3 um2 in a core of 12,022.5 um2 (34.5%) | 4,171.6 um2 in a core of 12,141.2 um2 (34.4%) |
| worst setup slack, slow corner (WC) | 0 ps or more | +23.8 ps | -20.6 ps (TNS -76.2 ps) |
| worst hold slack, slow corner (WC) | 0 ps or more | +67.5 ps | +74.4 ps |
| worst setup slack, fast corner (BC) | 0 ps or more | +117.1 ps | +66.8 ps |
| worst hold slack, fast corner (BC) | 0 ps or more | +18.1 ps | +24.2 ps |
| setup TNS at both corners | 0 ps | 0 ps | -76.2 ps at WC |
| DRC violations after detailed routing | 0 | 0 | 0 |
| unrouted nets | 0 | 0 | 0 |

The worst path at 39cdb8b runs from `m_disp_ready` through the head group's
AND-OR to `m_disp_valid`, and the path from `rst` through the reset gate to
`m_disp_valid` has +39.2 ps (OpenSTA on the routed parasitics). Both inputs
arrive at 0.20 of the period and `m_disp_valid` is due at 0.30, so each path
has 260 ps less the setup uncertainty. At 6d83618 the flow placed `rst` away
from the dispatch pins. Its wires and a buffer of the reset tree then took
about 85 ps of the path, and the layout missed on the four bits of
`m_disp_valid`. Both gate-level checks passed on the netlist of the 39cdb8b
run. The later change of `pyr_ren_log` (217f314) has not been laid out. Its
layout passed the gate-level checks but was stopped in the second pass of
detailed routing to free the machine for CI.

## Known issues

Each line is a missed target, an open fault or a weakness, with its reason.

### Register file

- The RTL changes after 6d83618 (3bf80c9, db0af7b, 76ec57b, cce045c,
  57db2d1) have been neither laid out nor synthesized at full size, so the
  `make pnr` and `make synth` figures are those of 6d83618. The layout
  started at 4206626 was stopped in detailed routing to free the machine for
  CI.
- Full-size timing met the clock (`make synth`, +133.0 ps before placement
  at 6d83618) but not the aim of a 10% margin (260 ps). The ten worst paths
  run from `s_flush_rob` through the flush compare of the queue entries and
  the count of flushed entries of each port into the per-port counts of
  `pyr_iq`. In the unit run of `pyr_iq` these paths had +207.5 ps without the
  port loads, slews and uncertainty (OpenSTA on the netlist of `make synth
  UNIT=pyr_iq` at da25f3b), about 970 ps of it in
  the 64-entry count and its subtraction. Counting the flushed entries in two
  halves and subtracting them after the allocation sums came out worse
  (+147.8 ps) and was not kept. After the tree compare of the flush ages and
  that attempt, the miss stands. Keeping the port counts in carry-save form,
  or comparing the flush id as decoded halves against masks built from the
  registered entry ids, has not been tried.
- `pyr_sched` meets its unit budgets by only +14.0 ps (`make synth
  UNIT=pyr_sched` at 57db2d1), on `port_count` through the rank pick of
  `pyr_sched_bind` to `disp_port`, which has +52.5 ps when that submodule is
  synthesized alone (3bf80c9).
- The full block has not been placed and routed at full size. It is laid out
  at a reduced size only (Layout above), because the full build is over
  800,000 cells. Of the units, `pyr_arb_fill`, `pyr_repair` and
  `pyr_bank_ram` have been laid out at default size with the present
  constraints, and `pyr_arb` (26,837 cells) has never been laid out.
- In a flush cycle the dispatch port binding still counts the lower slots and
  queue entries that the flush removes, so a surviving slot can be bound to a
  busier port than it needs. The binding does not wait for the flush compare,
  to keep that compare off `disp_port`. The scheduler unit testbench reports
  how many bindings a removed slot changed.
- The budget of `rd_spec_next` (0.70 of the period) is set by the second beat
  of a two-beat read, which only builds with one read port per bank have. The
  unit runs and layouts are of the default build, with four read ports, so
  that path has never been timed.
- The formal proofs hold at the proof build only, and they check control,
  never data values. No planted bug makes `cmpl_issued` or `cmpl_distinct`
  fail on its own, `write_tag_once` cannot fail first at the proof build, and
  `guard_oldest_thread` cannot fail there at all, because with two threads
  every thread number is legal.
- A mutant build recompiles only the C++ files that the fault changes, except
  when the fault changes which signals Verilator keeps (m37 among them). The
  model header then changes and the whole model is compiled again, which takes
  one to two minutes instead of seconds. `dv/mutants/run.sh` reads its tables
  from the working tree, so an uncommitted edit enters a run.
- The interface gives W as the limit of `perf_kill_read` and
  `perf_kill_write`, but its own rules keep both lower on some builds. The
  oldest micro-op of a group always gets its read ports, and with four read
  ports the second one does too, so `perf_kill_read` reaches W - 1, or W - 2
  with four read ports (6 on the default build). With two write ports, a
  micro-op of the longest latency finds at most one earlier claim in its hold
  cycle, so `perf_kill_write` reaches W - 1 when a port carries only that
  class (7 on the default build). The `perf_wide_counts` test asserts these
  values and shows `perf_selected` and `perf_kill_group` at W. It runs on the
  default, t1b4 and t2b8 builds only, because its write scenario is planned
  for each of them. `miss_kill_count` shows `perf_kill_miss` at 2W on the
  default and t2b8 builds.
- The skip compare of `pyr_byp` merges each port's read-stage and in-flight
  producer into one tag, because a port delivers at most one result per cycle.
  The bound bypass checker asserts that the two never meet, in the issue-port
  cycle (`skip_issue_one_producer`) and in the later cycle of a two-beat read
  (`skip_late_one_producer`). Only a port that carries classes of different
  latencies can break the rule, so the checks can fail on t1b4, t2b8 and the
  proof build only, and `skip_late_one_producer` also needs a class of latency
  2 on such a port, which no shipped build has. Both were seen to fire only on
  a faulty copy of the RTL.
- With one read port per bank, a micro-op whose two sources share a bank is a
  two-beat read even when the bypass serves one of them, because the beat is
  decided at dispatch from the tags. It then issues one cycle later than it
  could, as `skip_chain` on t1b4 shows and checks.
- `PROGRESS_BOUND` (287 cycles on the default build) adds up the worst case of
  each step, and no test comes near it. The longest wait measured was 73
  cycles (`guard_flush default iris`, on an earlier design). The bound relies
  on one idle cycle between guards, which the `guard_turns` unit test checks,
  and it is checked in simulation by the bound progress checker and proved at
  the proof build.
- Both progress checks start counting from the watch outputs of
  `pyr_sched_guard` (`guard_watch_valid`, `guard_watch_entry`). A fault that
  never marks a micro-op as the oldest settled one of its thread would escape
  both, and only `progress_collide` measures a wait on its own, for its one
  target. The checker's restart on a flush of the watched micro-op matches the
  formal property, but no test flushes that micro-op in the last cycle of the
  bound.
- The `test` and `coverage` recipes of the Makefile start with `+` so that
  they share the jobs of the calling make, so `make -n test` runs the tests
  instead of printing them.

### Rename engine

- The present RTL (217f314) has not been laid out, and the engine has not
  been synthesized at full size since c688304 and 217f314, so the `make pnr
  BLOCK=rename` figures are those of 39cdb8b and the `make synth
  BLOCK=rename` figures those of 535776b. The layout of 217f314 was stopped in
  detailed routing to free the machine for CI.
- Full-size timing met the clock (`make synth BLOCK=rename`, +88.9 ps
  before placement at 535776b) but not the aim of a 10% margin
  (260 ps). The miss is on the one path from an input to an output, from
  `m_disp_ready` through the head group's AND-OR to `m_disp_valid`, which the
  port budgets of `syn/rename.sdc` give 260 ps less the setup uncertainty in
  all, so no RTL can reach the aim there.
- Two unit syntheses of earlier `pyr_ren_log` logic gave `ren_rob` figures
  over 150 ps apart (one of them -146.6 ps at dfaf59b, the commit of the other
  not recorded), because synthesis sees only the period and hangs the short
  paths to the unit's ports at the far end of buffer chains. Its thread select
  is now a kept module of its own (+54.6 ps at 217f314), and that figure comes
  from one run.
- `pyr_ren_dep` (+10.6 ps at ffd31ba) and `pyr_ren_map` (+3.0 ps at 6d83618)
  meet their unit budgets with little margin. The group decode of
  `pyr_ren_dep` has 260 ps in all between the group's arrival and `dest_use`,
  so it cannot reach the aim, and its margin depends on synthesis keeping
  `pyr_ren_dep_search` and `pyr_ren_dep_rank` apart from the slot prefix.
- `syn/rename.sdc` takes `m_disp_ready` at 0.20 of the period, but the register
  file block's constraints promise its `s_disp_ready` only by 0.40, and the
  path from `m_disp_ready` through `m_disp_valid` to the register file's
  `s_disp_valid` (due at 0.30) cannot meet both. The two blocks have not been
  synthesized together.
- The reduced layout of the engine passed with only +23.8 ps of setup slack
  at the slow corner (`make pnr BLOCK=rename` at 39cdb8b), on the two paths
  from an input to `m_disp_valid`, which have 0.10 of the period less the
  setup uncertainty. The first layout, with `rst` placed by the flow, missed
  by 20.6 ps on the reset path, so the margin rests on the pin group of
  `syn/rename_pins.tcl`. The flow's repair stops at 10 ps of slack and leaves
  the smallest output buffer (about 57 ps into the 10 fF load) on each bit.
- The formal tag properties (`tag_conserved`, `tag_taken`, `tag_push_free`,
  `tag_push_twice`) are proved to depth 9 only, which reaches the first
  release-walk and commit pushes but no wrap of the free list or the ROB ids.
  The helper invariants of the `ren_maps` task tie the log's old tags, the
  maps and the checkpoints to the committed map, but with them and the counts
  of tags in each place the induction was not decided in 15 minutes by Yices,
  Bitwuzla, Boolector or ABC PDR. `recover_late` takes k from the restore
  point the engine chose, so in the proof a checkpoint search that picked too
  old a point would not fail it, and only the simulation checker's
  `recover_old` catches that. Both the proof and the checker excuse the cycles
  in which the engine's own `free_room_next` or `out_room_next` is low.
- The ports cannot show old tags or the cycle of a release. The tests check old
  tags through the tags the engine gives out again and the tag checker, and
  `free_empty_refill` arranges commit and walk releases for one cycle without
  seeing at the ports that they met.
- The reference model, the directed tests and the recovery checker accept
  the release of a checkpoint up to one cycle later than the interface gives,
  so a release one cycle late is not caught. The model and the checker also
  let a flush two cycles after the commit of the group's first micro-op
  restore from that checkpoint.
- The integrated tests break neither block's rules, and they reset both
  blocks together, because neither interface specifies a reset of one block
  alone.
- The integrated tests take each written tag in the cycle of its write, a
  cycle before the completion from which the ROB drives it in the rename
  interface, so the engine and the register file block have not been run
  together as that interface connects them.
- The gate-level directed test of the engine cannot tell the ready-bit rule
  of a source written inside its own group from the rule of written tags,
  because in legal traffic such a tag is never written before it is shown. It
  checks a tag freed by a commit as free only from c + 2 and a flushed one
  from F + 3, so a later release passes, and it checks a checkpoint miss only
  while the number of free checkpoints is certain.
- `perf_ckpt_miss` and the other `perf_` outputs show their power-up values in
  the first cycle of reset, which the interface allows.
