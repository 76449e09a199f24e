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
| `make pnr` | reduced-size layout through routing at both corners, with the gate-level checks (outside CI) |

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
| full block with the earlier scheduler (`syn/synth.sh`, which `make synth` now runs) | 961,000 | -1,374 ps | wakeup-select loop from `s_flush_rob` into the source ready bits |
| `make synth UNIT=pyr_sched`, this scheduler (age matrix 85,883, broadcast 51,443, wake 63,115) | 253,974 | -266 ps | dispatch port binding (`port_count`, `s_flush_rob` to `disp_port`) |
| the same run, every path but the binding | | +213 ps | source ready bits (+237 ps) and speculation bits (+213 ps) from `wake_withdraw` |
| `make synth UNIT=pyr_arb` | 28,590 | -208 ps | `ar_flush` (budgeted at 55% of the period) into the read-stage bank enables and conflict flags |
| `make synth UNIT=pyr_repair` | 1,933 | -793 ps | `s_flush_rob` through the kill logic to `bcast_cancel` and `wake_withdraw` |

The unit run takes the repair outputs (`wake_withdraw`, `spec_miss` and the
kill vectors) as arriving at 25% of the period, which `pyr_repair` does not
yet deliver. The full block has not been synthesized with this scheduler.
`make elab` on the default build went from 858 s to 229 s with the per-entry
generate blocks of the scheduler (both on a loaded machine).

The first reduced-size layout (`make pnr`, 2 threads, 128 registers, 4 banks
of 1R1W, 2-wide issue, 32-bit data, 8-entry queue, 40,299 cells after
synthesis, scheduler before this release) reached global routing with a worst
setup slack of -1.34 ps at the slow corner. Its detailed routing was stopped
at 60% and has no result.

`make formal` runs the SymbiYosys tasks of `formal/pyr.sby` at the proof build
(2 banks, 8-entry queue, `ROB_BITS` 3). In its last run, before this release,
all five passed (about 11 minutes). Bank read ports are proved by k-induction
(depth 10). Write ports (depth 15), completion once and completion by X+L+2
(depth 11) and the guard span (depth 19) are bounded checks, and a bounded task
proves nothing beyond its depth. It has not been run on this release.

`make mutants` runs the one-line faults of `dv/mutants/mutants.tsv` (these are
deliberate test bugs, applied to copies only), each against its own test on
the smallest build that reaches its line. With `MUTANT_JOBS=2` on commit
4517245, the 30 live rows ended with 27 killed, 2 shown equivalent and 1
waived. The run took 35 minutes of wall time and 29 minutes of CPU time on a
loaded machine. The one row that needed the default build (m36) took 8 minutes
for that build and 13 for its mutant. Ten rows lost to a full disk in that run
were run again and killed. The outcome of each row is in
`dv/mutants/results.tsv`. The `skip_chain` test was added for mutant m35,
which makes a consumer of a read-stage ALU producer take a bank read port and
passed every other test, because nothing else checked that an operand served
by the bypass takes no port.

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
  after their changes, and the whole block has not been synthesized with this
  scheduler.
- `make pnr` has not completed a layout. The only run, on the earlier
  scheduler, reached global routing at -1.34 ps of setup slack and was
  stopped in detailed routing. No hold slack, DRC count or gate-level result
  exists for it.
- `make coverage` does not exist, and `make formal` and `make mutants` are not
  part of CI. `make formal` has not been run on this release, and the proof
  harness does not yet drive the new `s_fill_dest_valid` input. The formal
  proofs are bounded except for the bank read ports, and the progress bound
  lies beyond every proof depth.
- A mutant build recompiles only the C++ files that the fault changes, except
  when the fault changes which signals Verilator keeps (m37 among them). The
  model header then changes and the whole model is compiled again, which took
  over three minutes per mutant on the loaded machine instead of seconds.
- The CI run took 19 minutes on 8 cores instead of the ten minutes aimed for,
  and its time on 2 cores has not been measured. Verilator needs several
  minutes to build each of the five 6- and 8-wide models, and the test runner
  builds two models at a time.
- `PROGRESS_BOUND` (287 cycles on the default build) adds up the worst case of
  each step, and no test comes near it. The longest wait measured was 73
  cycles (`guard_flush default iris`, before this release). The bound relies on
  one idle cycle between guards, which the `guard_turns` unit test checks, and
  it is checked by the bound progress checker in simulation only.
