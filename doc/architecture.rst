Pyracantha-RF architecture
==========================

The block replaces a 16-read, 8-write register file with 16 banks of four read
and two write ports. Micro-ops are selected by an ordinary wakeup-select loop
as if every operand had a port of its own. One added stage then counts the
reads and writes each bank must serve, steers operand addresses onto free bank
ports and kills the micro-ops that do not fit. The repair logic puts killed
micro-ops back in the queue and withdraws the wakeups they caused. The scheme
is the one of "Banked Register File for SMT Processors" (Tseng and Asanović),
sections "Pipeline Structure" and "Pipeline Repair Operation".

The ports and their timing are specified in :doc:`interface`.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
     - Work
   * - D
     - dispatch
     - up to W micro-ops written into free queue entries
   * - 0
     - select (IS)
     - wakeup, oldest-first select per port, tags of one-cycle micro-ops
       broadcast
   * - 1
     - arbitrate (AR)
     - bypass skip, read sharing, bank port assignment, write-slot check,
       conflict kill vector
   * - 2
     - read (RD)
     - kills applied, bank read, crossbar, read-stage bypass, entry released
       if not killed
   * - 3
     - issue port (X)
     - operands on the issue port, issue-stage bypass
   * - X+L
     - result
     - result written into its bank at the end of the cycle

A micro-op of latency L broadcasts its tag at select + L - 1, so its earliest
dependent is selected at select + L and reaches its issue port in the cycle the
producer's result arrives. A load broadcasts at select + 3 on the assumption
that it hits. A two-beat read (one read port per bank, two distinct sources in
one bank) spends two cycles in RD and shifts its issue, broadcast and write one
cycle later.

A result arriving in a consumer's read cycle reaches it through the read-stage
bypass, one arriving in its issue cycle through the issue-stage bypass, and a
value waiting in a write hold register is taken from there. Anything older is
read from the file.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Contents
   * - ``pyr_iq``
     - entry allocation, payload storage, per-thread occupancy and caps,
       per-port queued counts, registered dispatch ready, entry states, with
       these submodules:

       * ``pyr_iq_free``, ranking of the free entries
       * ``pyr_iq_slot``, placement of the dispatch slots in free entries and
         their flush compare
   * - ``pyr_sched``
     - request, select, issue-group register with the flush drop of its
       members, with these submodules:

       * ``pyr_sched_bind``, dispatch port binding and two-beat decision
       * ``pyr_sched_wake``, source ready bits and wake records
       * ``pyr_sched_bcast``, broadcast lanes, delayed broadcasts, readiness
         scoreboard and dispatch match
       * ``pyr_sched_age``, age matrix
       * ``pyr_sched_guard``, progress guard
   * - ``pyr_arb``
     - bank read demand after skip and sharing, conflict kill vector and
       read-stage registers, with these submodules:

       * ``pyr_arb_read``, bank read port assignment
       * ``pyr_arb_write``, write-slot reservation table and hold decision
       * ``pyr_arb_fill``, fill buffer and fill claims
   * - ``pyr_repair``
     - kill vectors of the read and arbitration stages, withdrawal and
       cancel sets for broadcasts, entry return and release, load resolution
       pipeline and speculation bit resolution, kill event counts
   * - ``pyr_prf``
     - the banks, write steering from the write lanes to bank write ports,
       the crossbar from bank read ports to operand slots
   * - ``pyr_bank_ram``
     - flop RAM of one bank with R read and W write ports
   * - ``pyr_byp``
     - skip information, write lanes and completions, with these submodules:

       * ``pyr_byp_port``, in-flight producers, write hold register,
         issue-port and completion registers of one port
       * ``pyr_byp_fill``, fill delay line
       * ``pyr_byp_operand``, read-stage and issue-stage bypass of one
         operand slot
   * - ``pyr_flush``
     - the ROB-age compare of a flush against a set of held micro-ops, one
       instance per structure that holds micro-ops
   * - ``pyr_top``
     - parameter checks and wiring

Shared encodings and derived widths are in ``rtl/pyr_defs.vh``. Every module
except ``pyr_bank_ram`` takes the full parameter set of ``pyr_top`` and
includes that file after its parameter list. ``pyr_bank_ram`` takes only its
rows, width and port counts.

Unit interfaces
---------------

Vectors hold one field per issue port, port p at ``[p*F +: F]``, or one per
queue entry in the same way. Operand slot ``2p + s`` is source s of port p.
Bank read port ``b*READ_PORTS + k`` is port k of bank b. Widths are the names
of ``pyr_defs.vh``.

Queue (``pyr_iq`` and ``pyr_sched``)
   Dispatch, entry contents and select between the queue and the scheduler.
   ``disp_port``, ``disp_two_beat`` and ``sel_grant`` go to ``pyr_iq``, and
   the other signals come from it.

   .. list-table::
      :header-rows: 1

      * - Signal
        - Width
        - Meaning
      * - ``disp_port``, ``disp_two_beat``
        - W*PORT_BITS, W
        - issue port bound to each dispatch slot, and whether the slot's
          micro-op is a two-beat read
      * - ``disp_write``, ``disp_entry``
        - W, W*ENTRY_BITS
        - the slot is written into the queue this cycle, and its entry
      * - ``sel_grant``
        - IQ_ENTRIES
        - entries selected this cycle
      * - ``entry_valid``, ``entry_waiting``
        - IQ_ENTRIES
        - the entry is allocated, and its micro-op waits for select rather
          than being between select and the end of its read stage
      * - ``entry_flush``
        - IQ_ENTRIES
        - the entry is removed by the flush of this cycle
      * - ``entry_thread``, ``entry_rob``, ``entry_opcode``, ``entry_class``
        - payload
        - as dispatched
      * - ``entry_src0_valid``, ``entry_src0_tag``, ``entry_src1_valid``,
          ``entry_src1_tag``, ``entry_dest_valid``, ``entry_dest_tag``
        - IQ_ENTRIES, IQ_ENTRIES*TAG_BITS
        - sources and destination
      * - ``entry_port``, ``entry_two_beat``
        - IQ_ENTRIES*PORT_BITS, IQ_ENTRIES
        - bound issue port and two-beat flag
      * - ``port_count``
        - W*OCCUPANCY_BITS
        - queued micro-ops bound to each port, from a register

Issue group (``pyr_sched`` to ``pyr_arb``, ``pyr_repair``, ``pyr_byp``)
   The issue-group register, valid in the arbitration cycle. A micro-op that
   the flush of its select cycle removes is still in it, ``pyr_sched`` marks
   it in ``ar_dropped``, and ``pyr_repair`` drops it with ``ar_flush``.

   .. list-table::
      :header-rows: 1

      * - Signal
        - Width
        - Meaning
      * - ``ar_valid``
        - W
        - a micro-op from port p is in arbitration
      * - ``ar_entry``
        - W*ENTRY_BITS
        - its queue entry
      * - ``ar_thread``, ``ar_rob``, ``ar_opcode``, ``ar_class``
        - payload
        - as dispatched
      * - ``ar_src0_valid``, ``ar_src0_tag``, ``ar_src1_valid``, ``ar_src1_tag``
        - W, W*TAG_BITS
        - sources
      * - ``ar_dest_valid``, ``ar_dest_tag``
        - W, W*TAG_BITS
        - destination
      * - ``ar_two_beat``
        - W
        - two-beat read
      * - ``ar_spec``
        - W*SPEC_BITS
        - load speculation bits the micro-op depends on, as of select
      * - ``ar_spec_self``
        - W*SPEC_BITS
        - a load's own speculation slot, one-hot, zero for other classes
      * - ``ar_older``
        - W*W
        - bit ``i*W+j`` is set when the micro-op of port i is older than that
          of port j
      * - ``ar_dropped``
        - W
        - the micro-op was removed by the flush of its select cycle (to
          ``pyr_repair`` only)

Read stage (``pyr_arb`` to ``pyr_repair``, ``pyr_byp``, ``pyr_prf``)
   Registers of the read stage, valid in the read cycle. A two-beat read is
   held for two cycles, with ``rd_last`` low in the first.

   .. list-table::
      :header-rows: 1

      * - Signal
        - Width
        - Meaning
      * - ``rd_valid``, ``rd_last``
        - W
        - a micro-op is in the read stage, and this is its last read cycle
      * - ``rd_entry``, ``rd_thread``, ``rd_rob``, ``rd_opcode``, ``rd_class``
        - payload
        - as in arbitration
      * - ``rd_src0_valid``, ``rd_src0_tag``, ``rd_src1_valid``, ``rd_src1_tag``
        - W, W*TAG_BITS
        - sources, for the read-stage bypass compare
      * - ``rd_dest_valid``, ``rd_dest_tag``
        - W, W*TAG_BITS
        - destination
      * - ``rd_two_beat``, ``rd_hold``
        - W
        - two-beat read, and the write waits one cycle in the hold register
      * - ``rd_spec_self``
        - W*SPEC_BITS
        - a load's own speculation slot, as in arbitration
      * - ``rd_conflict_read``, ``rd_conflict_write``
        - W
        - killed in arbitration for a read port or a write slot
      * - ``rd_conflict_any``
        - 1
        - the OR of both conflict vectors, registered for the following-group
          kill
      * - ``rd_bank_read_en``, ``rd_bank_read_row``
        - BANK_PORTS, BANK_PORTS*ROW_BITS
        - bank read ports used this cycle and their rows
      * - ``rd_slot_read``, ``rd_slot_port``
        - OPERANDS, OPERANDS*BANK_PORT_BITS
        - the operand slot takes a bank read port this cycle, and which

Repair (``pyr_repair`` to the others)
   Computed in the cycle they apply. Only ``ar_flush`` and ``rd_flush`` look
   at the flush of this cycle. The other signals come from registered state
   through a few gates and ignore that flush, so a micro-op it removes can
   also be killed or passed in the same cycle. The flush then wins in every
   unit.

   .. list-table::
      :header-rows: 1

      * - Signal
        - Width
        - Meaning
      * - ``ar_kill``
        - W
        - the arbitration-stage micro-op is killed (following group or miss),
          or was removed by the flush of its select cycle
      * - ``ar_flush``
        - W
        - the arbitration-stage micro-op is removed by the flush of this cycle
          or of its select cycle
      * - ``rd_kill``, ``rd_flush``
        - W
        - the same for the read stage (conflict or miss, and this cycle's
          flush)
      * - ``rd_pass``
        - W
        - the read-stage micro-op leaves for its issue port and its entry is
          released, even when ``rd_flush`` is also set
      * - ``wake_withdraw``
        - W*WAKE_AGES
        - bit ``p*WAKE_AGES + a - 1`` clears every source, and every recent
          broadcast, woken by lane p a cycles ago
      * - ``bcast_cancel``
        - W*CANCEL_SLOTS
        - bit ``p*CANCEL_SLOTS + d`` stops the broadcast on lane p due in d
          cycles (d = 0 gates this cycle's broadcast)
      * - ``spec_hit``, ``spec_miss``
        - SPEC_BITS
        - resolutions applied this cycle

Bypass (``pyr_byp`` to the others)
   .. list-table::
      :header-rows: 1

      * - Signal
        - Width
        - Meaning
      * - ``ar_skip``
        - OPERANDS
        - the operand will come off the bypass, combinational in arbitration
      * - ``fill_bcast_valid``, ``fill_bcast_tag``, ``fill_bcast_thread``,
          ``fill_bcast_rob``
        - 1, TAG_BITS, THREAD_BITS, ROB_BITS
        - the fill lane broadcast, ``FILL_LEAD`` cycles before its write, from
          registers only, so a fill removed by the flush of the same cycle is
          still broadcast (like a select-cycle broadcast) and ``pyr_sched``
          keeps it out of its records
      * - ``wr_valid``, ``wr_tag``, ``wr_data``
        - COMPLETION_LANES, COMPLETION_LANES*TAG_BITS,
          COMPLETION_LANES*DATA_BITS
        - writes at the end of this cycle, on the direct lanes, the hold lanes
          and the fill lane
      * - ``wr_due``
        - COMPLETION_LANES
        - the lane has its write slot this cycle, from registers, and only the
          flush or a missing result can clear its ``wr_valid``

Other signals
   ``fill_claim_valid``, ``fill_claim_thread``, ``fill_claim_rob``,
   ``fill_claim_tag``, ``fill_claim_data`` and ``fill_claim_dest_valid`` pass
   a claimed fill from ``pyr_arb`` to the delay line in ``pyr_byp``, in the
   claim cycle. The fill is written ``FILL_OFFSET`` cycles later. The fill
   buffer keeps each fill's destination valid bit with its data. A fill
   without a destination is neither broadcast, nor a
   bypass producer, nor written, and still completes. ``guard_fill_pause`` from
   ``pyr_sched`` stops fill claims. ``slot_data`` (OPERANDS*DATA_BITS) carries
   the crossbar output from ``pyr_prf`` to ``pyr_byp`` in the read cycle.
   ``sel_spec`` and ``rd_spec_next`` (W*SPEC_BITS each) carry to
   ``pyr_repair`` the speculation bits that the arbitration and read stages
   take at the end of this cycle. ``sel_spec`` comes from this cycle's
   selection in ``pyr_sched``. ``rd_spec_next`` comes from ``pyr_arb`` and
   holds, for each port, the bits of the arbitration-stage micro-op or of a
   two-beat read held for its second cycle, with this cycle's hits cleared.
   It is the next state of the read-stage register and has no meaning for a
   port that will be empty. ``pyr_repair`` matches both with this cycle's
   resolutions, which it applies as ``spec_miss`` in the next cycle, and
   registers the misses of each stage. A miss kill in either stage is then a
   gate or two from a register.

Wakeup and withdrawal
---------------------

Every broadcast lane carries a tag, the speculation bits of its producer and,
for a load, the load's own bit. A waking source records the lane and counts
the cycles since. ``wake_withdraw`` clears a source whose record matches, with
an AND against registered state rather than a second tag compare. A broadcast
made in a dispatch cycle is caught by the new entry from a registered copy in
its first cycle. The last ``RECENT_AGES`` broadcasts of each lane are kept for
the dispatch match, and withdrawals and misses apply to them in the same cycle
as to the queue.

A load's speculation slot is its load port and the broadcast cycle modulo
``SPEC_DEPTH``. The resolution is applied three cycles after the broadcast, so
the slot is free again before the next load of that port can take it. It is
sampled a cycle earlier and applied from a register. A resolution of a load
that the flush of the applying cycle removes still applies, because every
micro-op it touches is removed by the same flush.

Flushes at dispatch
-------------------

``pyr_iq`` compares every dispatch slot with the flush of its cycle and keeps
``disp_write`` low for a slot it removes. The removed slot keeps its place in
the free-entry ranking, so the entries of the other slots do not wait for the
compare. Port binding in ``pyr_sched_bind`` does not look at the flush, which
keeps the flush compare off ``disp_port``. A removed slot still counts in the
rank of the higher slots of its class, and the port counts drop the entries
that the flush removes only at the end of its cycle. This is the binding rule
of :doc:`interface`, section Issue and results.

Flushes in arbitration
----------------------

A micro-op of a flushed thread can meet the flush in arbitration in two ways.
One selected in the flush cycle enters the issue-group register and is dropped
in the next cycle. The select picks each entry's ``entry_flush``, the queue's
compare of that entry with the flush of the cycle, along with its other fields,
and the issue-group register keeps it. ``pyr_sched`` passes it to
``pyr_repair`` as ``ar_dropped`` through one AND with the group's valid bits,
so the signal starts at the clock edge. ``pyr_repair`` sets both
``ar_flush`` and ``ar_kill`` for a dropped micro-op, so it takes no read port
or write slot and causes no kill. One that is already in arbitration when the
flush arrives is removed in that cycle, but it still counts in that cycle's
read port and write slot ranking, which keeps the flush compare off the
ranking paths. Its write claim is not kept and it never enters the read stage.

A micro-op in its last read cycle can pass (``rd_pass``) in the cycle a flush
removes it, because ``rd_pass`` ignores that flush. ``pyr_iq`` frees the entry
once and counts it as a release only. The flushed entries whose release is
made in the same cycle are left out of the flushed counts of the queue, the
thread and the port, so the late flush compare stays off the release counts.

Select cycle
------------

Wakeup, request, select and the broadcast of the selected one-cycle
micro-ops (every class of latency 1, which is ALU by default) form one loop
that must close in a cycle. It is built as follows.

* A source is cleared by ANDing its registered wake record and speculation
  bits with ``wake_withdraw`` and ``spec_miss``. No tag is compared again.
  For the request, the records and speculation bits of both sources of an
  entry are ORed ahead of time, so one AND-OR clears the pair.
* A request is the entry's registered state ANDed with both registered ready
  bits and the inverted pair clear. The port limits (a second read beat, a
  result cycle already taken on a port with several classes) come from
  registers.
* The age matrix keeps, per pair of entries, which is older and whether they
  share a port and a thread. A grant is one AND-OR of the requests against a
  registered column.
* The selected micro-op's fields are read with an AND-OR over the one-hot
  grant. The tag and speculation bits of the one-cycle lanes in the select
  cycle are read straight from the grant instead, from columns gathered per port
  before select (entries that broadcast in their select cycle). They are
  ORed with the held pending broadcast, which is zero unless one is held,
  because a held pending broadcast and a new one-cycle broadcast never meet
  on one port.
* Each source takes its next state from one of the dispatch match, its held
  state, a lane wakeup or the late catch. The lane fields are zero unless
  their lane hits, so they are taken without waiting for the OR of all hits.

Wakeup, request and select do not look at the flush of their own cycle. A
micro-op that this flush removes can be selected, enters the issue-group
register and is dropped in arbitration, where it takes no read port or write
slot, causes no kill and releases no entry. Its broadcast in the select cycle
can wake only younger micro-ops of its own thread, which the same flush
removes. In the next cycle ``pyr_sched`` compares its pending broadcasts, its
recent broadcasts, its load records and the issue group with a registered copy
of the flush. It removes the records and gives back the result cycle and the
second read beat that a dropped micro-op held on its port, so the port can
select again at once.

Progress guard
--------------

A micro-op can lose its read ports or write slot to other threads again and
again. The guard in ``pyr_sched`` gives it one clean pass through the pipeline.

For every thread, ``pyr_sched`` watches the oldest queued micro-op whose
sources are all settled: ready, free of speculation bits and with no wakeup
that can still be withdrawn. A micro-op waiting on an unresolved load is never
watched, so the guard cannot wait on a fill. The watched entry is registered,
and you can see it on ``guard_watch_valid`` and ``guard_watch_entry``. Each
thread counts the kills of its watched micro-op and the cycles it has waited.
Both counts restart whenever the watched entry changes, and every count stops
while a guard is active. A thread asks for the guard when its watched
micro-op has been killed ``GUARD_KILLS`` times or has waited ``GUARD_WAIT``
cycles. Requests are served one at a time in round-robin order.

An active guard (``guard_active``) first drains the pipeline. For ``DRAIN``
cycles select takes nothing and ``guard_fill_pause`` stops fill claims, so no
read, write claim or fill claim made before the guard can meet the guarded
micro-op. Select then takes that micro-op alone. The guard drops, and the turn
passes to the next thread, when the micro-op leaves the read stage or is
removed by a flush.

``DRAIN``, ``SPAN`` and the progress bound they give are specified in
:doc:`interface`, section Progress. ``DRAIN`` covers the latest write claim of
the last group selected before the guard, including a two-beat read and the
write hold, and the fills claimed up to that cycle.
