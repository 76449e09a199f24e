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
  wakeup and age-matrix oldest-first select onto typed issue ports.
- Arbitration stage with bypass skip, read sharing, age-ordered bank port
  assignment, a write-slot reservation table with a one-cycle write hold, and a
  two-entry fill buffer.
- Repair that kills the conflicting micro-ops and the following group, withdraws
  their wakeups in the same cycle and replays load misses by speculation bit.
- Per-thread flush by ROB age, applied in one cycle across the pipeline.
- Progress guard with a stated bound.
- Parameters for 1 to 8 threads, 128 to 512 registers, 4 to 32 banks, 1 to 4
  read and 1 or 2 write ports per bank, issue width 2 to 8, and 32 or 64-bit
  data. An illegal combination stops elaboration.

The ports, timing and rules are in [doc/interface.rst](doc/interface.rst), the
pipeline and units in [doc/architecture.rst](doc/architecture.rst), and the
design review in [doc/design_review.rst](doc/design_review.rst).

## Using it

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every build of `builds.mk` and the proof build |
| `make elab` | Yosys reads every build and fails on a latch, loop, undriven or multiply driven net |
| `make test` | unit and top-level tests (`dv/run_tests.sh`), ending with `N passed, N failed` |
| `make mutants` | one-line RTL faults from `dv/mutants/mutants.tsv`, each against its own test (outside CI) |
| `make formal` | SymbiYosys proofs at the proof build (outside CI) |
| `syn/synth.sh` | full default build through OpenROAD flow synthesis and slow-corner timing on ASAP7 (outside CI) |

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
comparison).

| Figure | Target | Rotating destinations | Random destinations |
| --- | --- | --- | --- |
| completed micro-ops per cycle | at least 7.0 | 7.672 | 7.639 |
| bank-conflict kills (read, write and following group) | at most 4% of selected | 1.59% | 2.20% |
| of which read, write, following group | | 0.19%, 0.00%, 1.40% | 0.21%, 0.06%, 1.93% |
| gap to the unlimited-port model | within 3% | 1.00% (model 7.750) | 1.47% (model 7.753) |

A full `make test` run made just before the `pyr_sched` unit testbench was
added (41 top-level tests over the seven builds and 28 unit tests, with the
bound checkers in) ended `69 passed, 0 failed`. It took 37 minutes on a
machine loaded by other jobs. Only the `throughput`
test asserts the three targets. With random destinations the figures are
reported for comparison and not asserted.

`make mutants` ran the 30 one-line faults of `dv/mutants/mutants.tsv` (these
are deliberate test bugs, applied to copies only). The first run killed 24.
Of the six survivors, two were killed by another test, two are shown
equivalent in `dv/mutants/equivalent.tsv`, one is waived with its reason in
`dv/mutants/waivers.tsv`, and the outcome of each is in
`dv/mutants/results.tsv`. One more survivor (m08) also passed its second
test and is a known issue.

`make formal` runs the SymbiYosys tasks of `formal/pyr.sby` at the proof build
(2 banks, 8-entry queue, `ROB_BITS` 3), and all five passed in the last run
(about 11 minutes). Bank read ports are proved by k-induction (depth 10). Write
ports (depth 15), completion once and completion by X+L+2 (depth 11) and the
guard span (depth 19) are bounded checks, and a bounded task proves nothing
beyond its depth. A cover task reaches eight events by cycle 26. Five one-line
faults applied to copies are each caught by their property
(`formal/run_faults.sh`). Details are in `formal/README.rst`.

Full-size synthesis (`syn/synth.sh`) has not produced a netlist yet, so no
cell count or slack is reported. See the known issues.

## Known issues

Each line is a missed target, an open fault or a feature not built yet, with
its reason.

- The CI run takes about half an hour instead of the ten minutes aimed for.
  Verilator needs several minutes to compile each of the five 6- and 8-wide
  builds, and Yosys takes up to 17 minutes to elaborate one of them, mostly on
  the 512-tag scoreboard loop in `pyr_sched_bcast.v` and the 64 x 64 age
  matrix loop in `pyr_sched_age.v`. Rewriting those loops as generate blocks
  is the expected fix.
- Full-size synthesis has not completed. The first attempt stopped at a
  90-minute limit in ABC technology mapping (after `pyr_iq`), on a machine
  heavily loaded by simulation, and the second was still in Yosys when this
  release was cut. No cell count or slack at 384 MHz is known for the whole
  block.
- Timing of several paths is unconfirmed or estimated to fail. An isolated
  pre-placement estimate of `pyr_arb` misses 2.604 ns by 299 ps on the read
  port ranking. The parallel port binding at dispatch is untimed, and builds
  in which one port carries two classes still bind through a chain across the
  slots. The flush compare feeds the fill broadcast and the arbitration-stage
  kill, and so the wakeup-select loop, in the same cycle.
- `make pnr` and the gate-level run from X in Icarus have not been set up.
- `make coverage` does not exist yet, and `make mutants` and `make formal` are
  not part of CI, because one mutant needs its own Verilator build of several
  minutes and the CI run is already past its aim.
- A load without a destination that misses has its fill broadcast and written
  under whatever tag the fill carries. The interface says that tag is ignored,
  which the design does not yet do. The `fill_no_dest` test gives such fills
  the tags of live registers and fails on it.
- `perf_kill_miss` saturates when a miss kills more than 2^C - 1 micro-ops in
  one cycle (C is `$clog2(ISSUE_WIDTH + 1)`). The `miss_kill_count` test kills
  2W micro-ops in one cycle on the default and t2b8 builds and fails on it.
- A hit or miss that the load unit fails to present for a live load is dropped
  without an error. The consumers of such a load keep its speculation bit, and
  a later load that misses in the same slot clears their source for good, so
  they hang. The `missing_resolution` test shows the hang and fails. The port
  checker reports a missing resolution as a protocol error in every other test.
- The reference model checks writes through later readers and completions
  only, so a write to a wrong tag that is never read goes unseen. Two
  micro-ops without sources that share class, opcode, thread and ROB id write
  equal values.
- `PROGRESS_BOUND` (287 cycles on the default build) adds up the worst case of
  each step, and no test comes near it. The longest wait that `make test`
  measured was 73 cycles (`guard_flush default iris`). The bound relies on one
  idle cycle between guards, which the `guard_turns` unit test checks, and it
  is checked by the bound progress checker in simulation only.
- Mutant m08 of `dv/mutants/mutants.tsv` is killed by the
  `guard_unsettled_source default rowan` test, but its row still names
  `random t2b8 dune`, which it survives.
- Formal proofs are bounded except for the bank read ports. The progress
  bound (174 cycles at the proof build) lies beyond every proof depth, so it is
  checked only in simulation, and fill completions (first at cycle 22) are
  beyond the completion proof's depth.
- On the t1b4 build, where a port carries two classes, select sometimes
  leaves a port idle for one cycle, one or two cycles after a flush, while a
  ready micro-op waits on it. The `pyr_sched` unit testbench reports it with
  the seeds `random ivy` and `random_heavy gneiss` of the t1b4 build. No wrong
  value or hang has been seen with it.
- Select in the flush cycle still leaves out the entries that flush removes,
  while the `pyr_sched` unit testbench expects it to take the oldest ready
  micro-op of each port among all waiting entries, removed ones included. The
  random tests of that testbench fail on it.
- The port binding rank of a dispatch group leaves out the slots of the
  flushed thread that the flush keeps, so a later slot of the group can be
  bound to a port other than the one with the fewest queued micro-ops. The
  `pyr_sched` unit tests `random amber` and `random_heavy basalt` (default)
  and `random_heavy dune` and `random ivy` (t1b4) fail on it.
- The `flush_perf_counts` test fails. It expects `perf_selected` to count the
  micro-ops that the flush of their select cycle removes, and the design leaves
  them out.
