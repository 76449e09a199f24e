Pyracantha-RF interface
=======================

Pyracantha-RF is a banked physical register file together with the issue
queue, wakeup-select, bank arbitration, repair, bypass and flush pipeline that
feeds it. You dispatch renamed micro-ops into it, it issues them on typed issue
ports with their operands, your execution units return results at fixed
latencies, and it reports each micro-op as complete once its value is written.
This page specifies everything seen at the ports of ``pyr_top``. Internal
structure is described in :doc:`architecture`.

The block has one clock (``clk``) and one synchronous, active-high reset
(``rst``). Every output is driven from a register, except the issue-port
operands, which pass through the issue-stage bypass mux from the result ports
of the same cycle, and the two ready outputs, which are gated by ``rst``. The
block has no software-visible registers, so no register header is supplied.

Parameters
----------

An illegal combination stops elaboration, lint and synthesis.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Legal values
     - Meaning
   * - ``THREADS``
     - 4
     - 1 to 8
     - hardware threads
   * - ``PREGS``
     - 512
     - 128 to 512, power of two
     - physical registers
   * - ``BANKS``
     - 16
     - 4 to 32, power of two (2 is accepted for reduced builds such as the
       proof build)
     - register file banks
   * - ``READ_PORTS``
     - 4
     - 1 to 4
     - read ports per bank
   * - ``WRITE_PORTS``
     - 2
     - 1 or 2
     - write ports per bank
   * - ``ISSUE_WIDTH``
     - 8
     - 2 to 8
     - dispatch slots, issue ports and result ports
   * - ``DATA_BITS``
     - 64
     - 32 or 64
     - register width
   * - ``IQ_ENTRIES``
     - 64
     - 8 to 64, power of two
     - issue queue entries
   * - ``IQ_THREAD_CAP``
     - 32
     - ``ISSUE_WIDTH`` to ``IQ_ENTRIES``
     - queue entries one thread may hold
   * - ``LAT_ALU``, ``LAT_MUL``, ``LAT_LOAD``
     - 1, 3, 4
     - 1 to 6 each, ``LAT_LOAD`` at least 3
     - fixed latency of each class, issue port to result port
   * - ``BYPASS_SKIP``
     - 1
     - 0 or 1
     - operands served by the bypass take no bank read port
   * - ``READ_SHARE``
     - 1
     - 0 or 1
     - operands naming one tag share one bank read
   * - ``PORT_CLASSES``
     - ``24'o44211111``
     - one octal digit per issue port, port 0 in the lowest digit
     - class mask of each issue port: bit 0 ALU, bit 1 multiply, bit 2 load
   * - ``ROB_BITS``
     - 8
     - 2 to 16
     - ROB id width, the top bit being the wrap bit
   * - ``OP_BITS``
     - 8
     - 1 to 32
     - opcode width, carried through unchanged
   * - ``GUARD_KILLS``
     - 4
     - 1 to 15
     - kills of a thread's oldest ready micro-op that call the progress guard
   * - ``GUARD_WAIT``
     - 64
     - 16 to 255
     - cycles that micro-op may wait before calling the guard

Every class must be carried by at least one issue port, and every port mask
must be nonzero. The default build has ALU on ports 0 to 4, multiply on port 5
and load on ports 6 and 7. A port whose mask holds several classes takes one
micro-op of any of them per cycle. The issue ports whose mask contains the load
bit are the load ports. They are numbered 0 upwards in ascending issue port
order, and this numbering indexes the load resolution port.

In the tables below, W is ``ISSUE_WIDTH``, T is ``THREADS``, D is
``DATA_BITS``, G is ``$clog2(PREGS)``, R is ``ROB_BITS``, O is ``OP_BITS``,
H is ``$clog2(THREADS)`` (1 when ``THREADS`` is 1) and N is the number of
load ports. A field of slot or port *p* occupies bits
``[p*F +: F]`` of its vector, where F is the field width.

Ports
-----

.. list-table:: Clock and reset
   :header-rows: 1

   * - Signal
     - Direction
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - clock, every register on its rising edge
   * - ``rst``
     - in
     - 1
     - synchronous reset, active high

.. list-table:: Dispatch
   :header-rows: 1

   * - Signal
     - Direction
     - Width
     - Meaning
   * - ``s_disp_valid``
     - in
     - W
     - slot holds a micro-op
   * - ``s_disp_ready``
     - out
     - T
     - registered, one bit per thread
   * - ``s_disp_thread``
     - in
     - W*H
     - thread of each slot
   * - ``s_disp_rob``
     - in
     - W*R
     - ROB id with wrap bit
   * - ``s_disp_opcode``
     - in
     - W*O
     - carried to the issue port unchanged
   * - ``s_disp_class``
     - in
     - W*2
     - 0 ALU, 1 multiply, 2 load
   * - ``s_disp_src0_valid``, ``s_disp_src1_valid``
     - in
     - W each
     - the source exists
   * - ``s_disp_src0_tag``, ``s_disp_src1_tag``
     - in
     - W*G each
     - physical source tags
   * - ``s_disp_src0_ready``, ``s_disp_src1_ready``
     - in
     - W each
     - the renamer knows the value is written
   * - ``s_disp_dest_valid``
     - in
     - W
     - the micro-op writes a register
   * - ``s_disp_dest_tag``
     - in
     - W*G
     - physical destination tag

.. list-table:: Issue ports
   :header-rows: 1

   * - Signal
     - Direction
     - Width
     - Meaning
   * - ``m_issue_valid``
     - out
     - W
     - a micro-op is on the port this cycle
   * - ``m_issue_thread``, ``m_issue_rob``, ``m_issue_opcode``
     - out
     - W*H, W*R, W*O
     - as dispatched
   * - ``m_issue_class``
     - out
     - W*2
     - as dispatched
   * - ``m_issue_dest_valid``, ``m_issue_dest_tag``
     - out
     - W, W*G
     - as dispatched
   * - ``m_issue_operand0``, ``m_issue_operand1``
     - out
     - W*D each
     - source values, undefined for a source that is not valid

.. list-table:: Results, load resolution and fills
   :header-rows: 1

   * - Signal
     - Direction
     - Width
     - Meaning
   * - ``s_result_valid``
     - in
     - W
     - result of the micro-op issued on this port L cycles ago
   * - ``s_result_data``
     - in
     - W*D
     - its value
   * - ``s_ldres_valid``
     - in
     - N
     - hit or miss of the load issued on this load port ``LAT_LOAD - 2``
       cycles ago
   * - ``s_ldres_hit``
     - in
     - N
     - 1 hit, 0 miss
   * - ``s_fill_valid``
     - in
     - 1
     - a missed load's value is offered
   * - ``s_fill_ready``
     - out
     - 1
     - registered, and the fill is taken in a cycle with valid and ready
   * - ``s_fill_thread``, ``s_fill_rob``
     - in
     - H, R
     - the missed load
   * - ``s_fill_dest_valid``
     - in
     - 1
     - the missed load has a destination
   * - ``s_fill_tag``, ``s_fill_data``
     - in
     - G, D
     - its destination and value

.. list-table:: Flush, completion and events
   :header-rows: 1

   * - Signal
     - Direction
     - Width
     - Meaning
   * - ``s_flush_valid``
     - in
     - 1
     - remove micro-ops of one thread
   * - ``s_flush_thread``, ``s_flush_rob``
     - in
     - H, R
     - the thread and the youngest ROB id that stays
   * - ``m_cmpl_valid``
     - out
     - 2W+1
     - a micro-op completed in the previous cycle
   * - ``m_cmpl_thread``, ``m_cmpl_rob``
     - out
     - (2W+1)*H, (2W+1)*R
     - which micro-op
   * - ``perf_selected``
     - out
     - ``$clog2(W+1)``
     - micro-ops selected, including those the flush of the same cycle
       removes, at most W
   * - ``perf_kill_read``
     - out
     - ``$clog2(W+1)``
     - killed for a read port conflict, at most W
   * - ``perf_kill_write``
     - out
     - ``$clog2(W+1)``
     - killed for a write slot conflict, at most W
   * - ``perf_kill_group``
     - out
     - ``$clog2(W+1)``
     - killed as the group following a conflict, at most W
   * - ``perf_kill_miss``
     - out
     - ``$clog2(2*W+1)``
     - killed for a load miss, at most 2W (a whole group in arbitration and
       another in the read stage)
   * - ``perf_guard``
     - out
     - 1
     - a progress guard was active, from its start until it drops

Every ``perf_`` output counts the events of the previous cycle, and each is
wide enough for the largest count one cycle can give, so none saturates. A
micro-op killed for several reasons in one cycle is counted once, under the
first of read, write, group and miss that applies. Kills are counted in the
cycle they are applied, which is the read cycle of a conflicting micro-op, the
arbitration cycle of a following group, and either cycle for a micro-op that
carries a missed load's bit. The counts appear on the outputs one cycle later.
No kill is counted for a micro-op that the flush of the same or an earlier
cycle removes. A read or write conflict still kills the following group when
a flush removes the conflicting micro-op in its read cycle, and those kills are
counted.

Timing
------

Cycles are counted from the cycle in which a micro-op is selected.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
     - Seen at the ports
   * - D
     - dispatch
     - slot taken at the rising edge that ends the cycle
   * - 0
     - select
     - none
   * - 1
     - arbitrate
     - none
   * - 2
     - read
     - none
   * - 3 (X)
     - issue port
     - ``m_issue_*`` valid
   * - X+L-2
     - load resolution
     - ``s_ldres_*`` for a load
   * - X+L
     - result
     - ``s_result_*`` valid, and the value is written at the end of this
       cycle, or of the next one when its write slot was taken
   * - write + 1
     - completion
     - ``m_cmpl_*`` valid

L is the latency of the micro-op's class. A micro-op selected in cycle 1 that
depends on an ALU micro-op selected in cycle 0 reaches its issue port in the
cycle the producer's result arrives, so dependent ALU micro-ops issue back to
back. The earliest select of a dependent is L cycles after its producer's.

When ``READ_PORTS`` is 1, a micro-op whose two valid, distinct sources lie in
one bank is a two-beat read. It reaches its issue port in cycle 4 instead of 3,
its result arrives one cycle later accordingly, and its issue port shows no
micro-op in the cycle before it. The rule looks at the source tags only, so a
micro-op that takes one of those sources from the bypass is still a two-beat
read.

A register's bank is the low ``$clog2(BANKS)`` bits of its tag.

Dispatch
--------

Dispatch is ready-before-valid. From the second cycle after ``rst`` falls,
``s_disp_ready[t]`` is high in cycle n + 1 exactly when, at the end of cycle n,
the queue has at least W free entries and thread t holds at most
``IQ_THREAD_CAP - W``. Entries that a flush frees in cycle n still count as
held then, so after a flush the bit can rise one cycle late. A slot may be
valid only for a thread whose ready bit is high in that cycle, and every valid
slot is then taken. Slots may carry different threads. Slot order is age
order. A lower slot is older than a higher one, and a group is younger than
every earlier group.

A source is ready at dispatch when the renamer says so, when its value has
been written or is sure to be written, or when its producer has already woken
dependents in the queue. A source that names the destination of a lower slot in
the same group is never ready at dispatch, whatever its ready bit. A source
with its valid bit low needs no value.

The renamer must keep these rules, which the block relies on:

* Every valid source names a tag that holds a written value or is the
  destination of an earlier micro-op of the same thread that has not been
  removed by a flush. Threads never read each other's tags.
* A tag is not given to a new destination while an earlier writer of it is
  still in the block, except after that writer is removed by a flush.
* ROB ids of one thread in the block are distinct, and a thread never has more
  than 2^(R-1) - 1 micro-ops between dispatch and their commit in the ROB, so
  a flush naming its last committed micro-op removes them all.
* A source ready bit may be set from the cycle in which the producer's
  completion is reported.

Issue and results
-----------------

Each micro-op is bound at dispatch to the issue port of its class that has the
fewest queued micro-ops, counting the lower slots of its own group, with the
lowest port index winning a tie. The count includes the queue entries and
lower slots that the flush of the same cycle removes. A queued micro-op is one
whose queue entry is allocated, which lasts from dispatch to the end of its
read stage without a kill. A micro-op appears on its issue port exactly once,
unless a flush removes it first. Its operands are the values its source
tags hold once their producers have written them. Both operands of a micro-op
that names one tag twice carry that tag's value.

The execution unit on each port must present ``s_result_valid`` with the
result at X+L for every micro-op issued on that port, except a load that
missed. A result for a micro-op without a destination is ignored. No two
micro-ops on one port have their results in the same cycle. The block writes
the value to the destination tag, and the value reaches later readers of that
tag through the bypass or the file. The exact cycle of an issue depends on
bank conflicts and is not part of this specification, but order within a
thread is not guaranteed either. Only data dependences are.

Loads and fills
---------------

For every load issued on load port n, the load unit presents
``s_ldres_valid[n]`` at X + ``LAT_LOAD`` - 2 with ``s_ldres_hit[n]``. On a hit
the value follows on the issue port's result lane at X + ``LAT_LOAD``. On a
miss no result follows, and the load unit instead offers a fill on the fill
port with the load's thread, ROB id, destination valid bit and tag (as shown on
``m_issue_dest_valid`` and ``m_issue_dest_tag``) and value, no earlier than
X + ``LAT_LOAD``. A missed load completes when its fill is written, on the fill
completion lane. A hit or miss presented for a load that the block has removed
is ignored.

A load unit that leaves out the resolution of a live load
(``s_ldres_valid[n]`` low at X + ``LAT_LOAD`` - 2) breaks this rule, and the
block recovers as if the load had hit. Its dependents are not killed, its
speculation slot is freed in the cycle a resolution would have been applied,
and it completes from its result lane at X + ``LAT_LOAD`` like any hit, unless
a flush removes it first. It never leaves a consumer waiting on a speculation
bit and never keeps its slot, so later loads on that port resolve normally.
The load unit must then present the value on the result lane and must not
offer a fill for that load.

A fill is taken in a cycle where ``s_fill_valid`` and ``s_fill_ready`` are both
high. The block takes at most one fill per cycle and keeps up to two, oldest
first. From the second cycle after ``rst`` falls, ``s_fill_ready`` is low
exactly in a cycle that follows one ending with two fills held (taken, and
neither claimed nor removed). The oldest held fill claims a write slot in the
cycle after it is taken or after the fill ahead of it claimed, unless the
progress guard is draining the pipeline, and is written ``4 + LAT_MAX + TB``
cycles after its claim, where ``LAT_MAX`` is the largest class latency and TB
is 1 when ``READ_PORTS`` is 1 and 0 otherwise. Its tag is broadcast to
waiting micro-ops four cycles before the write, and the fill completes in the
cycle after the write.

A load without a destination that misses still gets a fill, presented with
``s_fill_dest_valid`` low. Its tag and value are ignored. The fill is held and
claimed like any other, but it wakes no micro-op and nothing is written, and
the load completes on the fill completion lane in the cycle after the one in
which its write would have been made.

Flush
-----

A flush removes every micro-op of ``s_flush_thread`` whose ROB id is younger
than ``s_flush_rob``. The named micro-op stays. ROB ids compare with their wrap
bit. Id a is younger than id b when their wrap bits are equal and the index of
a is greater, or when their wrap bits differ and the index of a is smaller. The
removal takes effect in the cycle the flush is presented, on the dispatch slots
of that cycle, on every micro-op held in the block and on every fill held for a
removed load. A removed micro-op never appears on an issue port after the flush
cycle, is never written and never completes. A micro-op on its issue port in
the flush cycle may be removed by it, and its result is then ignored.

Select does not see the flush of its own cycle. It can pick a micro-op that
this flush removes, which is counted in ``perf_selected`` and then dropped, so
its port issues nothing in the issue cycle of that selection.

After a flush the load unit must present no fill for a removed load. A fill
presented in the flush cycle for a removed load is taken and dropped. The
renamer may reuse the destination tags of removed micro-ops in the next cycle.

Completion
----------

A micro-op completes once, in the cycle after its value is written, or in the
cycle after its result cycle when it has no destination. Lane p reports a
write from result port p and the result of a micro-op without a destination
on that port, lane W+p a write that waited one cycle in the hold register of
port p, and lane 2W a fill. Several lanes can report in one cycle.
A completion is reported for a write made in the cycle before a flush even if
that flush names the micro-op.

Where requests meet
-------------------

The outcome below is seen at the ports only as timing and as ``perf_`` counts,
but the tests depend on it.

.. list-table::
   :header-rows: 1

   * - Resource
     - Requests
     - Outcome
   * - queue entry
     - dispatch against release of an entry in the same cycle
     - the released entry is free from the next cycle
   * - issue port
     - several ready micro-ops bound to one port
     - the oldest is selected
   * - bank read port
     - more operands of one group in a bank than it has read ports
     - the first ``READ_PORTS`` operands in age order of their micro-ops, the
       first source before the second, get the ports, and each micro-op with
       an operand left over is killed and selected again later. With
       ``READ_PORTS`` 1, the second source of a two-beat read takes its bank's
       port in the next cycle, ahead of the group selected then. Of two
       two-beat reads of one group whose second sources are read from one
       bank, the younger is killed for a read conflict.
   * - bank read port
     - operands served by the bypass (with ``BYPASS_SKIP``) or naming a tag
       already counted (with ``READ_SHARE``)
     - no port is taken. The two operands of a micro-op that names one tag
       twice need at most one read between them, even without
       ``READ_SHARE``.
   * - bank write port
     - a write slot already claimed and the group's writes to the same bank
       and cycle
     - earlier claims win, then the group in age order. A loser is held to
       the same bank's slot one cycle later if one is left there after the
       earlier claims, after every micro-op of the group that writes that bank
       in that cycle without a hold (older or younger), and after the older
       losers held before it. Otherwise it is killed. A micro-op killed for a
       read conflict still ranks in its own group, and a claim it wins counts
       against the group selected in the next cycle and no later one.
   * - bank write port
     - a fill
     - claims a cycle no micro-op can claim yet, so it always gets a slot
   * - pipeline
     - a conflict kill
     - the whole group selected in the next cycle is killed too, and every
       queue source woken by a killed micro-op is cleared
   * - pipeline
     - a load miss
     - every micro-op woken by the load, directly or through other micro-ops,
       is cleared or killed, but other micro-ops are not
   * - any micro-op
     - a kill and a flush in the same cycle
     - the micro-op is removed by the flush
   * - dispatch slot or select
     - a flush in the same cycle
     - a removed micro-op is neither queued nor issued

Progress
--------

Let *U* be the oldest micro-op of a thread whose sources are all ready and
whose readiness does not depend on an unresolved load or on a producer still
inside its kill window. *U* reaches its issue port within ``PROGRESS_BOUND``
cycles of becoming that micro-op, however the other threads collide with it,
unless a flush removes it or an older micro-op of its thread takes its place.

The bound comes from the progress guard, which is described in
:doc:`architecture`, section Progress guard. It adds up the longest time each
step can take between *U* becoming that micro-op and its issue port, using
the quantities below. ``LAT_MIN`` is the smallest class latency, ``LAT_MAX``
and TB are as in the section Loads and fills, and every division rounds down.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Formula
     - Default
     - Meaning
   * - ``DRAIN``
     - ``LAT_MAX - LAT_MIN + TB + 1``
     - 4
     - cycles an active guard keeps select empty
   * - ``SPAN``
     - ``max(DRAIN, 2) + 3 + TB``
     - 7
     - cycles one guard is active at most
   * - ``GAP``
     - ``min(GUARD_WAIT, 2*GUARD_KILLS - 1)``
     - 7
     - counting cycles a thread needs before it asks for a guard again
   * - ``TURNS``
     - ``min((GUARD_WAIT + T) / GAP + 1, GUARD_WAIT / GAP + 2)``
     - 10
     - guards one other thread can have before *U*'s own

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
     - Default
   * - *U* enters the guard's watch register and starts to count
     - 2
     - 2
   * - *U* counts cycles until it asks for a guard
     - ``GUARD_WAIT``
     - 64
   * - idle cycles before the guards that start after *U* asks
     - T
     - 4
   * - guards of the other threads
     - ``(T - 1) * TURNS * SPAN``
     - 210
   * - *U*'s own guard, from its start to *U*'s issue port
     - ``SPAN``
     - 7
   * - ``PROGRESS_BOUND``, the sum
     - ``2 + GUARD_WAIT + T + SPAN + (T - 1) * TURNS * SPAN``
     - 287

A counting cycle is one in which no guard is active, because every count of
the guard stops while a guard is active. *U* asks for its guard once it has
counted ``GUARD_WAIT`` cycles, or earlier when it has been killed
``GUARD_KILLS`` times. A guard keeps select empty for ``DRAIN`` cycles, so
that nothing selected before it can meet the guarded micro-op, and then
selects that micro-op alone. It selects it at most ``max(DRAIN, 2)`` cycles
after it starts, because a micro-op still in its kill window at the start is
back in the queue by then, and it drops once the micro-op leaves the read
stage, which is at most ``SPAN`` cycles after the start. ``SPAN`` is therefore
both the length of another thread's guard and the time from the start of
*U*'s own guard to *U*'s issue port.

Guards are served one at a time in round-robin order. When a request waits as
a guard drops, the next guard starts in the second cycle after, so one idle
cycle lies between them. Such idle cycles are counting cycles. Before *U*
asks they are part of its ``GUARD_WAIT``. After it asks, at most T guards
start, one for each other thread and *U*'s own, so at most T idle cycles are
added.

A thread asks again only after its next watched micro-op has counted ``GAP``
cycles, because the counts restart when the watched micro-op changes and a
micro-op can be killed at most every second cycle. Every guard of another
thread that delays *U* starts from a request made by the time *U*'s guard
starts, which is at most ``GUARD_WAIT + T`` counting cycles after *U* starts
to count, so one other thread can have at most ``(GUARD_WAIT + T) / GAP + 1``
of them. The first of these can be a guard already active when *U* starts to
count. Round-robin order gives a second limit. At most ``GUARD_WAIT / GAP +
1`` guards of one thread fall within *U*'s ``GUARD_WAIT`` counting cycles,
and once *U* has asked, that thread is served at most once more. ``TURNS`` is
the smaller of the two limits.

The bound on each shipped build is given below. The bound progress checker
asserts it in every top-level test and in the ``pyr_sched`` unit tests, and it
prints the longest wait of the run.

.. list-table::
   :header-rows: 1

   * - Build
     - ``PROGRESS_BOUND``
   * - default, noskip, noshare
     - 287
   * - t1b4
     - 76
   * - t2b8
     - 156
   * - t6b16
     - 520
   * - t8b32
     - 620

Reset
-----

Reset removes every micro-op and every fill. While ``rst`` is high the block
accepts no dispatch and no fill, and drives no issue, completion or event after
the first reset cycle. ``s_disp_ready`` and ``s_fill_ready`` are registered and
also gated by ``rst``, so they are low in every cycle in which ``rst`` is high,
including the first. This gate is the only path from ``rst`` to an output.
Both ready outputs rise in the second cycle after ``rst`` falls. No issue,
completion or nonzero event count is reported in the first cycle after reset.
After reset the queue is empty and every tag is treated as ready. The register
values themselves are not reset, so the renamer must write a tag before any
micro-op reads it.

The load unit must discard every load issued before a reset, and present no
resolution or fill for one afterwards. A flush or result presented in the first
cycle after reset has no effect.
