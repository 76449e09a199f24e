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
| `make mutants` | one-line RTL faults from `dv/mutants/mutants.tsv`, each against its own test (outside CI) |
| `make formal` | SymbiYosys proofs at the proof build (outside CI) |
| `make synth` | full default build through OpenROAD flow synthesis and slow-corner timing (outside CI) |
| `make synth UNIT=pyr_sched` | one unit alone at full default parameters, timed against the unit budgets of `syn/unit.sdc` (outside CI) |
| `make pnr` | reduced-size layout of the block through routing at both corners, with the gate-level checks (outside CI) |
| `make pnr UNIT=pyr_arb_fill` | one unit laid out at full default parameters with the unit budgets of `syn/unit.sdc` (outside CI) |

CI runs `bash .ci/run`, which checks the tools and runs `make lint`, then
`make test` with `make elab` beside it. The test command is `make test`.
The builds in `builds.mk` are the default, one thread on 4 banks of 1R1W
(t1b4), two threads on 8 banks of 2R2W with a 4-wide issue (t2b8), six threads
on 16 banks of 3R2W with long latencies (t6b16), eight threads on 32 banks of
2R1W (t8b32), and the default without bypass skip (noskip) or without read
sharing (noshare).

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
model), in 19 minutes. The three known failures are listed below.

The reference model checks every operand delivered, every completion and,
through a write monitor bound at the register file's write lanes, every write
against the one producer it expects on that lane and cycle. Every result mixes
in a per-dispatch serial number, so two producers never write equal values.

Timing at 384 MHz (2,604 ps, slow corner, before placement):

| Run | Cells | Worst setup slack | Note |
| --- | --- | --- | --- |
| `make synth`, full block with this scheduler | 944,572 | -598.3 ps | `s_flush_rob` through the flush compare of `pyr_repair` into the speculation bits of `pyr_sched_wake` |
| the netlist of the same run, register to register only | | +80.8 ps | `u_arb` ROB id through `pyr_repair` into the same speculation bits |
| the netlist of the same run, from inputs other than `s_flush_*` | | -206.5 ps | into the queue port counts (`u_iq/port_count`), and -166.7 ps from `s_disp_valid` into the thread bits of the age matrix |
| full block with the earlier scheduler (`syn/synth.sh`, which `make synth` now runs) | 961,000 | -1,374 ps | wakeup-select loop from `s_flush_rob` into the source ready bits |
| `make synth UNIT=pyr_sched`, this scheduler (age matrix 85,883, broadcast 51,443, wake 63,115) | 253,974 | -266 ps | dispatch port binding (`port_count`, `s_flush_rob` to `disp_port`) |
| the same run, every path but the binding | | +213 ps | source ready bits (+237 ps) and speculation bits (+213 ps) from `wake_withdraw` |
| `make synth UNIT=pyr_arb` | 28,590 | -208 ps | `ar_flush` (budgeted at 55% of the period) into the read-stage bank enables and conflict flags |
| `make synth UNIT=pyr_repair` | 1,933 | -793 ps | `s_flush_rob` through the kill logic to `bcast_cancel` and `wake_withdraw` |

The unit run takes the repair outputs (`wake_withdraw`, `spec_miss` and the
kill vectors) as arriving at 25% of the period, which `pyr_repair` does not
yet deliver. The full block run (TNS -1,837,964 ps) was made on the RTL of this
release (5e53a9b, with the fill destination budget of 04ee4b5 in its
constraints), and its register file takes 517,310 cells, the scheduler
253,188 and the queue 87,942. Outputs meet their budgets with 913 ps to spare.
`make elab` on the default build went from 858 s to 229 s with the per-entry
generate blocks of the scheduler (both on a loaded machine).

Layout at 384 MHz, routed, with parasitics extracted from the wires (commit
0815abd, whose RTL is that of this release):

| Run | Cells after synthesis, after routing | Cell area | WC setup, hold | BC setup, hold | DRC | Unrouted |
| --- | --- | --- | --- | --- | --- | --- |
| `make pnr UNIT=pyr_arb_fill` | 1,129, 1,294 | 170.9 um2 | +306.3 ps, +25.1 ps | +429.7 ps, +25.3 ps | 0 | 0 |
| `make pnr UNIT=pyr_repair` | 1,933, 3,139 | 353.4 um2 | -730.3 ps, +17.6 ps | -414.1 ps, +18.3 ps | 0 | 0 |

The worst path of `pyr_repair` runs from `s_flush_rob` to `bcast_cancel`, as
in its synthesis. `pyr_bank_ram` and `pyr_arb`, the other units under 40,000
cells at default size, have not been laid out.

The reduced build of `make pnr` (its parameters are listed under Layout in
Synthesis and layout) synthesizes to 39,620 cells (5,580 um2) on this
release, and its netlist passes both gate-level tests, `reset` from X and
`directed`.

`make formal` runs the SymbiYosys tasks of `formal/pyr.sby` at the proof build
(2 banks, 8-entry queue, `ROB_BITS` 3). In its last run, before this release,
all five passed (about 11 minutes). Bank read ports are proved by k-induction
(depth 10). Write ports (depth 15), completion once and completion by X+L+2
(depth 11) and the guard span (depth 19) are bounded checks, and a bounded task
proves nothing beyond its depth. It has not been run on this release.

`make mutants` ran the 30 one-line faults of `dv/mutants/mutants.tsv` (these
are deliberate test bugs, applied to copies only) on an earlier design. The
first run killed 24, and the outcome of each is in `dv/mutants/results.tsv`.
The table has not been run on this release, and many of its lines changed
with the scheduler.

## Known issues

Each line is a missed target, an open fault or a feature not built yet, with
its reason.

- Full-size timing is not closed. The scheduler's wakeup-select loop meets
  384 MHz alone with 213 ps of slack, short of the 10% margin aimed for, and
  only if `pyr_repair` delivers its kill vectors and withdrawals at 25% of the
  period. `pyr_repair` still derives them from the flush of the same cycle, so
  the path from `s_flush_rob` through the kill logic into the source ready
  bits remains in the block. The dispatch port binding misses by 266 ps in the
  `pyr_sched` unit run, `pyr_arb` misses by 208 ps from `ar_flush` into its
  read-stage registers, and `pyr_repair` by 793 ps from `s_flush_rob` into its
  kill and withdrawal outputs. `pyr_iq` (-248 ps in the last full run), the
  read stage, the write lane ranking and the fill path have not been timed
  after their changes. The whole block misses by 598 ps (`make synth`), from
  `s_flush_rob` into the speculation bits of the wakeup logic, by 207 ps from
  other inputs into the queue port counts, and by 167 ps from `s_disp_valid`
  into the age matrix.
- `make pnr` has not completed a layout of the block. The run on this
  release was still placing and routing when these results were written, so
  the block has no routed slack, DRC count or unrouted net count yet. An
  earlier run, on the earlier scheduler at 45% utilization, was left with
  about 2,000 violations after three detailed routing passes and was stopped.
- `pyr_repair` laid out alone at default size misses setup by 730 ps at the
  slow corner, on the same flush path as in its synthesis.
- `make coverage` does not exist, and `make formal` and `make mutants` are not
  part of CI. Neither has been run on this release, and the proof harness
  does not yet drive the new `s_fill_dest_valid` input. The formal proofs are
  bounded except for the bank read ports, and the progress bound lies beyond
  every proof depth.
- The mutant table still holds lines of the earlier scheduler, so rows whose
  lines are gone (m08 among them) have not been marked removed and replaced by
  new draws yet. On the earlier scheduler, m08 survived its listed test and was
  killed by `guard_unsettled_source default rowan`.
- The CI run took 19 minutes on 8 cores instead of the ten minutes aimed for,
  and its time on 2 cores has not been measured. Verilator needs several
  minutes to build each of the five 6- and 8-wide models, and the test runner
  builds two models at a time.
- A hit or miss that the load unit fails to present for a live load is dropped
  without an error. The consumers of such a load keep its speculation bit, and
  a later load that misses in the same slot clears their source for good, so
  they hang. The `missing_resolution` test shows the hang and fails. The port
  checker reports a missing resolution as a protocol error in every other test.
- `perf_kill_miss` saturates when a miss kills more than 2^C - 1 micro-ops in
  one cycle (C is `$clog2(ISSUE_WIDTH + 1)`). The `miss_kill_count` test kills
  2W micro-ops in one cycle on the default and t2b8 builds and fails on it.
- A review of the flush timing change found cases that the repair and queue
  logic must still handle: a broadcast due in the cycle after the flush from a
  dropped micro-op (a two-beat ALU micro-op or a latency-2 class), a release
  of a read-stage micro-op that the same cycle's flush removes once kills and
  releases stop looking at the flush, kills of dropped micro-ops, port counts,
  the speculation slot of a dropped load, and event counts. The
  `flush_drop_*`, `flush_release_count`, `flush_port_counts`,
  `flush_load_at_select` and `flush_perf_counts` tests cover them and pass.
  One case stays open, because kills and releases in `pyr_repair` still look
  at the flush of their own cycle: once they stop (to take the flush path off
  the loop), a read-stage micro-op that the same flush removes must not be
  released as well (`doc/design_review.rst`, Flush timing change).
- `PROGRESS_BOUND` (287 cycles on the default build) adds up the worst case of
  each step, and no test comes near it. The longest wait measured was 73
  cycles (`guard_flush default iris`, before this release). The bound relies on
  one idle cycle between guards, which the `guard_turns` unit test checks, and
  it is checked by the bound progress checker in simulation only.
