Design review
=============

Each row below is a case that broke the architecture as first written,
worked through cycle by cycle, with the fix now in the design and the test or
run that covers it. The architecture was reviewed before any design work and
again later. Cycles count from the producer's select unless stated. Tests are
top-level tests of ``dv/tests/cases/tests.txt`` on the default build unless a
build is named.

.. list-table::
   :header-rows: 1
   :widths: 40 12 30 18

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A load selected at 0 misses (applied at 6) and its fill is written much
       later. Marking the scoreboard when speculation resolved let a consumer
       dispatched at 10 read the stale value. Marking it on a hit only left the
       tag never ready after the fill.
     - data corruption or hang
     - A hit sets the scoreboard when applied, a miss leaves it clear and the
       fill's broadcast sets it. Until then dispatch matches the load's
       broadcast, including in the cycle of the resolution.
     - ``load_consumer_sweep``
   * - A fill broadcast at c+3 and written at c+7 had no producer entry in the
       bypass, so a dependent selected at c+4 or c+5 read the old value.
     - data corruption
     - The fill delay line is a producer lane of the bypass, for skip and for
       both bypass muxes.
     - ``fill_dependents_early``, ``killed_producer_load_miss``
   * - A multiply selected at 0 broadcasts at 2, the cycle its conflict kill
       is applied, so it was neither withdrawn nor cancelled. The same holds
       for a multiply that depends on a missing load.
     - data corruption
     - A kill or miss applied in a cycle gates every broadcast due in that
       cycle (``bcast_cancel`` with d = 0).
     - ``mul_kill_bcast``, ``mul_on_missing_load``
   * - An entry dispatched in a hit's cycle kept the load's speculation bit
       and was killed later by an unrelated load that reused the slot.
     - minor (throughput)
     - A resolution also applies to the entries being written.
     - ``load_consumer_sweep``
   * - Following-group kills were counted apart from conflict kills.
     - target
     - The 4% figure counts conflicting micro-ops and their following groups
       together.
     - ``throughput``
   * - A load removed by a flush missed after its tag was reallocated, and an
       unwake by tag cleared an innocent consumer that was never woken again.
     - hang
     - Resolutions of removed loads are ignored, and a miss withdraws by
       speculation bit, never by tag.
     - ``flush_before_resolution``
   * - A micro-op of the flushed thread selected in the flush cycle entered
       arbitration, its entry was reused, and its later release freed another
       thread's entry.
     - lost micro-op
     - The flush also applies to the select output.
     - ``flush_at_select``
   * - With 1R1W banks a two-beat load claimed the fill's write column.
     - double write grant
     - Fills claim one cycle beyond the latest column any micro-op can claim,
       counting two-beat reads and the write hold.
     - ``two_beat_fill`` (t1b4)
   * - The guarded micro-op was woken by a load that then missed, and the
       guard held fill claims until speculation drained.
     - hang of the block
     - The guard serves only a micro-op whose readiness is not speculative,
       drops when none remains or the thread is flushed, and pauses fills only
       while it drains.
     - ``guard_missing_load``, ``guard_flush``
   * - A result arriving between a two-beat read's first beat and its issue
       port was missed by both bypasses, and a killed two-beat ALU's broadcast
       one cycle after select was neither withdrawn nor cancelled.
     - data corruption (1R builds)
     - Both operands take the read-stage bypass on both beats, skip covers
       either read cycle, and every killed micro-op's pending broadcast is
       cancelled whatever its class.
     - ``two_beat_bypass`` (t1b4)
   * - Writes of one cycle come from three select cycles plus fills. A write
       triple was estimated to occur in about 4% of cycles with a
       bank-rotating free list and 16% with random destinations, putting
       kills at 6 to 20%.
     - target
     - A write whose slot is full takes the bank's next slot through a
       per-port hold register, and is killed only if both are full.
     - ``write_triple_hold``, ``write_triple_kill``, ``load_write_kill``,
       ``throughput``, ``throughput_random_dest``
   * - A tag compare of 17 unwake tags in front of select made the
       wakeup-select loop an estimated 32 gate levels.
     - timing
     - Each source records the lane and age of its wakeup, and withdrawal is
       an AND against registered kill state. A broadcast in a dispatch cycle
       is caught from a registered copy a cycle later.
     - ``alu_chain_kill`` for the withdrawal by lane and age,
       ``kill_dispatch_match`` for the registered copy. The loop path itself is
       timed by ``make synth UNIT=pyr_sched`` and ``make synth``, outside CI
       (Pyracantha-RF, section Timing before placement).
   * - Guard counters kept running during other threads' guards, and a cycle
       count alone fired on ordinary port queueing.
     - target
     - Counters stop during a guard, the trigger counts kills of the oldest
       ready micro-op or a long wait, and the guard holds select only while the
       lone micro-op needs it.
     - ``progress_collide`` and the progress checker
   * - Layout never sees the critical paths of the full build.
     - minor
     - Units under 40,000 cells can be laid out at default size and the block
       at a reduced size, and full-size synthesis is timed against an aim of
       10% slack, which it misses (Pyracantha-RF, section Known issues).
     - No test, because this is a rule of the flow. ``make synth`` times
       the full build and ``make pnr`` lays out the reduced block, both
       outside CI (Pyracantha-RF, sections Timing before placement and
       Layout). ``make pnr UNIT=`` has laid out ``pyr_arb_fill`` and
       ``pyr_repair`` at 6d83618 and ``pyr_bank_ram`` at 5f33368, and
       ``pyr_arb`` has not been laid out.
   * - A non-load class of latency 5 or 6 would set the scoreboard before its
       own broadcast.
     - data corruption
     - The scoreboard is set no earlier than the producer's broadcast.
     - ``load_consumer_sweep`` (t2b8, t6b16)
   * - A held write on port 0 and the next result on port 0 are written in the
       same cycle, but port 0 had one completion lane, so one completion was
       lost and commit waited forever.
     - hang
     - Each hold register has its own completion lane, 2W + 1 lanes in all.
     - ``hold_completion``
   * - A consumer dispatched in the cycle its producer's conflict kill is
       applied was written as ready, because the clearing acted only on
       sources already in the queue. The registered copy of the previous
       cycle's broadcast had the same gap.
     - data corruption
     - Every kill and miss applies in its own cycle to the dispatch match, the
       entries being written and the registered copy.
     - ``kill_dispatch_match``
   * - After a reset in mid-traffic, the fill of a load that missed before the
       reset arrives after its tag was reallocated, overwriting and waking it.
     - data corruption
     - Reset removes every micro-op and fill. The load unit must discard every
       earlier load and present no fill for one after a reset, and no fill is
       taken during reset. The block keeps no record that could filter such a
       fill, so this is a rule of the interface.
     - ``reset_first_cycle``, ``reset_traffic``

Flush timing change
-------------------

To take the flush off the wakeup-select loop, select no longer sees the flush
of its own cycle, and a micro-op of the flushed thread selected in that cycle
is dropped in arbitration one cycle later. Kills and withdrawals come from
registered state only. The change was reviewed in the same way, and each row
gives the fix now in the design.

.. list-table::
   :header-rows: 1
   :widths: 40 12 30 18

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A dropped micro-op has a broadcast due in the cycle after the flush (a
       two-beat ALU micro-op, or a class of latency 2). Its tag is reused in
       that cycle, and the late broadcast wakes the new consumer, which reads
       the old value.
     - data corruption
     - The scheduler compares its pending broadcasts with a registered copy
       of the flush and cancels those of dropped micro-ops.
     - ``flush_drop_late_bcast`` (t1b4, t6b16)
   * - A dropped micro-op that reaches the read stage is still killed there
       by a miss while its freed entry holds a new micro-op, which then issues
       twice.
     - duplicated micro-op
     - ``ar_flush`` drops the micro-op in arbitration, so it has no read
       stage.
     - ``flush_drop_reuse_entry``
   * - Once releases stop looking at the flush, a read-stage micro-op that the
       same cycle's flush removes is both freed and released, and the
       occupancy counts drift until dispatch ready stays low.
     - hang
     - ``pyr_iq`` frees the entry of a micro-op with both ``rd_pass`` and
       ``rd_flush`` once, counts it as a release and leaves it out of the
       flushed counts.
     - ``flush_release_count``
   * - A dropped micro-op in arbitration is killed there as following group or
       by a miss, while its entry is reallocated.
     - event count
     - ``ar_flush`` takes the dropped micro-op out of the live group before
       kills are decided.
     - ``flush_drop_kill``
   * - Per-port queued counts drift when a micro-op is both selected and
       flushed, and binding stops using a port.
     - throughput
     - Flushed entries are credited to the port counts at the end of the
       flush cycle, so the next group is bound without them.
     - ``flush_port_counts`` (default, t1b4)
   * - A load selected in the flush cycle holds a speculation slot that is
       never freed.
     - hang
     - The slot is the load port and the broadcast cycle modulo four, so it
       is taken again without being freed.
     - ``flush_load_at_select``
   * - Event counts include micro-ops selected in the flush cycle and dropped.
     - event count
     - The interface states that ``perf_selected`` includes micro-ops that
       the flush of their select cycle removes, and the test checks every
       count against its own bookkeeping.
     - ``flush_perf_counts``
