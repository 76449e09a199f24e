Pyracantha-RF rename engine interface
=====================================

The rename engine (``pyr_rename``) renames the integer micro-ops of up to
eight hardware threads onto physical register tags. You offer it groups of
micro-ops in program order, each naming architectural registers, and it shows
them on its dispatch port with physical tags, ROB ids and source ready bits.
The dispatch port is the dispatch port of the register file block
(``pyr_top``), field for field, but the engine can be used with any consumer
that keeps the rules below. Your ROB commits micro-ops back to the engine,
which returns their old tags to the free list, and a flush puts a thread's map
back to its state just after a named micro-op and returns the tags of the
removed micro-ops. This page specifies everything seen at the ports of
``pyr_rename``. Internal structure is described in :doc:`rename_architecture`.

The engine has one clock (``clk``) and one synchronous, active-high reset
(``rst``). Every output is driven from a register, except ``m_disp_valid``,
which is the held group gated by ``m_disp_ready`` of its thread and by
``rst``, and ``s_ren_ready``, which is gated by ``rst``. The engine has no
software-visible registers, so no register header is supplied.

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
   * - ``AREGS``
     - 32
     - 8 to 64
     - architectural registers per thread
   * - ``PREGS``
     - 512
     - 128 to 512, power of two, at least ``THREADS`` x ``AREGS`` + 2 x
       ``WIDTH`` (32 and 64 are accepted for reduced builds such as the proof
       build)
     - physical registers
   * - ``WIDTH``
     - 8
     - 2 to 8
     - micro-ops renamed, shown and committed per cycle
   * - ``ROB_BITS``
     - 8
     - 4 to 9, with 2^(``ROB_BITS`` - 1) - 1 at least 2 x ``WIDTH``
     - ROB id width, the top bit being the wrap bit
   * - ``CKPTS``
     - 8
     - 1 to 16
     - checkpoints per thread
   * - ``WR_LANES``
     - 17
     - 1 to 17
     - written-tag lanes
   * - ``OP_BITS``
     - 8
     - 1 to 32
     - opcode width, carried through unchanged

To drive the register file block, set ``THREADS``, ``PREGS``, ``ROB_BITS`` and
``OP_BITS`` to its values, ``WIDTH`` to its ``ISSUE_WIDTH`` and ``WR_LANES`` to
2 x ``ISSUE_WIDTH`` + 1, the number of its completion lanes (see Ready bits).

In the tables below, W is ``WIDTH``, T is ``THREADS``, A is
``$clog2(AREGS)``, G is ``$clog2(PREGS)``, R is ``ROB_BITS``, O is
``OP_BITS``, L is ``WR_LANES`` and H is ``$clog2(THREADS)`` (1 when
``THREADS`` is 1). A field of slot or lane *k* occupies bits
[*k* x width +: width] of its port. The in-flight limit of a thread is
2^(R - 1) - 1 micro-ops.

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

.. list-table:: Rename input
   :header-rows: 1

   * - Signal
     - Direction
     - Width
     - Meaning
   * - ``s_ren_valid``
     - in
     - W
     - slot holds a micro-op, filled from slot 0
   * - ``s_ren_ready``
     - out
     - T
     - registered, one bit per thread
   * - ``s_ren_thread``
     - in
     - H
     - thread of the whole group
   * - ``s_ren_opcode``
     - in
     - W*O
     - carried to the dispatch port unchanged
   * - ``s_ren_class``
     - in
     - W*2
     - carried to the dispatch port unchanged
   * - ``s_ren_ckpt``
     - in
     - W
     - the micro-op can redirect its thread (a branch) and asks for a
       checkpoint
   * - ``s_ren_src0_valid``, ``s_ren_src1_valid``
     - in
     - W each
     - the source exists
   * - ``s_ren_src0_areg``, ``s_ren_src1_areg``
     - in
     - W*A each
     - architectural source register
   * - ``s_ren_dest_valid``
     - in
     - W
     - the micro-op writes a register
   * - ``s_ren_dest_areg``
     - in
     - W*A
     - architectural destination register

.. list-table:: Dispatch
   :header-rows: 1

   * - Signal
     - Direction
     - Width
     - Meaning
   * - ``m_disp_valid``
     - out
     - W
     - slot shows a micro-op, taken in this cycle
   * - ``m_disp_ready``
     - in
     - T
     - the consumer takes a group of that thread in this cycle
   * - ``m_disp_thread``
     - out
     - W*H
     - thread, equal in every slot of a group
   * - ``m_disp_rob``
     - out
     - W*R
     - ROB id with wrap bit
   * - ``m_disp_opcode``, ``m_disp_class``
     - out
     - W*O, W*2
     - as offered
   * - ``m_disp_src0_valid``, ``m_disp_src1_valid``
     - out
     - W each
     - the source exists
   * - ``m_disp_src0_tag``, ``m_disp_src1_tag``
     - out
     - W*G each
     - physical source tag
   * - ``m_disp_src0_ready``, ``m_disp_src1_ready``
     - out
     - W each
     - the source tag has been written (see Ready bits)
   * - ``m_disp_dest_valid``
     - out
     - W
     - the micro-op writes a register
   * - ``m_disp_dest_tag``
     - out
     - W*G
     - new physical destination tag

.. list-table:: Written tags, commit and flush
   :header-rows: 1

   * - Signal
     - Direction
     - Width
     - Meaning
   * - ``s_wr_valid``
     - in
     - L
     - the lane's tag has been written into the register file, in this cycle
       or an earlier one
   * - ``s_wr_tag``
     - in
     - L*G
     - tag written
   * - ``s_cmt_valid``
     - in
     - W
     - slot commits a micro-op, filled from slot 0
   * - ``s_cmt_thread``
     - in
     - H
     - thread of every committing slot
   * - ``s_cmt_rob``
     - in
     - W*R
     - ROB id of each committing micro-op, for the protocol checker only
   * - ``s_flush_valid``
     - in
     - 1
     - a flush is presented
   * - ``s_flush_thread``
     - in
     - H
     - thread flushed
   * - ``s_flush_rob``
     - in
     - R
     - the youngest micro-op that stays

.. list-table:: Performance events
   :header-rows: 1

   * - Signal
     - Direction
     - Width
     - Meaning
   * - ``perf_renamed``
     - out
     - ``$clog2(W+1)``
     - micro-ops renamed, not counting a group dropped by the flush of its
       cycle
   * - ``perf_stall_free``
     - out
     - T
     - the thread's ready bit was low for want of free tags
   * - ``perf_stall_log``
     - out
     - T
     - the thread's ready bit was low for want of log room
   * - ``perf_stall_recover``
     - out
     - T
     - the thread's ready bit was low because it was recovering from a flush
       or its release walk was fewer than W entries ahead of its next ROB id
   * - ``perf_stall_down``
     - out
     - T
     - the thread's ready bit was low for want of output queue room
   * - ``perf_ckpt_miss``
     - out
     - 1
     - a renamed group asked for a checkpoint and its thread had none free
   * - ``perf_walk``
     - out
     - T
     - the thread's recovery walked its log (a redo or a release step)

Every ``perf_`` output reports the previous cycle. A stall bit is set for each
term of the ready rule (Rename) that was false while the thread's ready bit was
low, so several can be set together, and none is set in a cycle where the
ready bit was high or ``rst`` was high.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
     - Seen at the ports
   * - R
     - rename
     - group taken at the rising edge that ends the cycle
   * - R+1
     - source ready
     - none
   * - R+2 or later
     - dispatch
     - group shown, when ``m_disp_ready`` of its thread is high

A group is shown no earlier than two cycles after it is taken. Groups are
shown in the order they were taken, whatever their threads, so a group that
waits for its thread's ``m_disp_ready`` holds back every later group.

Rename
------

Rename is ready-before-valid. A group is the micro-ops of one thread in slots 0
upwards, with ``s_ren_valid`` high in each. The group is taken whole in a cycle
where ``s_ren_valid[0]`` is high and ``s_ren_ready`` of ``s_ren_thread`` is
high. Slot order is program order.

``s_ren_ready[t]`` is registered. It is high in cycle n + 1 when, after the
events of cycle n:

* thread t is not restoring its map (Flush),
* the log of thread t has room for W more micro-ops within the in-flight
  limit, counting micro-ops renamed and committed in cycle n,
* the free list holds at least W tags, counting the tags taken in cycle n,
* the release walk of thread t, if one is running, is at least W log entries
  ahead of the thread's next ROB id, counting the releases of cycle n,
* the output queue, which holds three groups behind the source-ready stage,
  has room for every group already inside the engine and one more.

For each micro-op of a taken group, the engine gives:

* a ROB id, the thread's next ROB id plus the slot number. A thread's ids
  start at 0 after reset and count up with a wrap bit (modulo 2^R).
* for each valid source, the tag that the nearest earlier slot of the group
  writing the same register takes as its destination, or, if no earlier slot
  writes it, the tag that the thread's map holds for the register. A source
  naming its own slot's destination register gets the mapping from before
  that slot.
* for a valid destination, a tag from the free list. The destinations of a
  group take distinct tags. Which free tag is given is not specified.

The map of the thread then holds, for each register written by the group, the
tag of its youngest writer. The mapping a destination replaces (its old tag)
is the tag its register held just before that micro-op, which is the new tag
of the nearest earlier slot of the group that writes it, if there is one.

After reset, register a of thread t is mapped to tag t x ``AREGS`` + a, and
every other tag is free. These tags hold no value (the register file is not
reset), so each thread must write each of its registers before any micro-op
reads it.

The checkpoint request asks the engine to keep a copy of the thread's map as
it stood before the group. A group takes one checkpoint when any of its slots
asks for one and its thread has a free checkpoint, and otherwise is renamed
without one and counted in ``perf_ckpt_miss``. Checkpoints only shorten
recovery (Flush). They change no tag, id or ready bit shown at the ports.

Dispatch
--------

The oldest group inside the engine that has passed its source-ready stage is
held on the dispatch fields. ``m_disp_valid`` shows its slots in every cycle
in which ``m_disp_ready`` of its thread is high, and the group is gone in the
next cycle. All slots of a shown group belong to one thread, and slot order is
program order. A source or destination that was not valid at rename, and a
register number of ``AREGS`` or above, are shown with their valid bit low and
their tag at an unspecified value.

Ready bits
----------

A source ready bit shown in cycle d is high exactly when the source is valid,
its producer is not in an earlier slot of the same group, and its tag was on a
written lane (``s_wr_valid`` high) in some cycle c with p < c < d, where p is
the cycle in which the tag was last taken from the free list. For a tag of the
reset map, p is the last cycle of reset. A tag on a lane in cycle c is
therefore shown ready in cycle c + 1, the first cycle the rule allows, whether
the group was then in its source-ready stage or held in the output queue, and
no later.

With the register file block, the lanes are driven by your ROB from that
block's completion lanes, one lane for each. For a completed micro-op with a
destination, the ROB puts the destination tag it holds for that micro-op on
the matching lane in the cycle of the completion. A micro-op without a
destination drives no lane. The lane then comes one cycle after the write, and
the ready bit is shown in the cycle after the completion. The register file
block's dispatch rule allows a ready bit from the cycle of the completion on,
and that block keeps its own record of every tag, so a late ready bit costs no
correctness.

Commit
------

A commit is up to W micro-ops of one thread, in slots 0 upwards, oldest first:
the thread's oldest micro-ops in flight, in program order. For each micro-op
with a destination, the engine returns its old tag to the free list and moves
its new tag into the thread's committed map. The old tags of a commit in cycle
c are free from the end of cycle c + 1.

A micro-op may be committed only after it has been shown on the dispatch port,
so that the engine never frees a tag it has not yet shown.

Flush
-----

A flush of thread t naming ROB id r removes every micro-op of t younger than r
(ids compare with their wrap bit, as in the register file block). r is the
youngest micro-op that stays. It must be the last micro-op of t committed, in
this cycle or earlier, or a micro-op of t in flight that has been shown on the
dispatch port in an earlier cycle. Naming the last committed micro-op removes
every micro-op of t in flight. After the flush, the next micro-op of t gets
id r + 1.

In the flush cycle F:

* every group of t inside the engine is dropped. A group of t shown in cycle F
  is removed by the flush like any other removed micro-op. Groups of other
  threads are untouched and keep their order.
* a group of t taken in F is dropped and changes nothing: it takes no tag, id
  or checkpoint.
* ``s_ren_ready[t]`` is low from cycle F + 1 until t has recovered.

Recovery puts t's map back to its state just after r, from the newest
checkpoint of t whose group starts at or before r + 1, or from the committed
map when none does, and then redoes the log entries from that point up to r,
W a cycle. Let k be the number of those entries divided by W and rounded up
(0 when the restore point is just after r). The release walk returns the new
tags of the removed micro-ops to the free list, W entries a cycle from
cycle F + 2.

A checkpoint is released in the cycle after its thread commits the first
micro-op of its group. A flush from that cycle on restores from a later point
than the checkpoint, and a group renamed from the next cycle can take it.

Bound. Unless the free list, the log room or the output queue holds it low,
``s_ren_ready[t]`` is high again no later than cycle F + 2 + max(k, 1). A flush
at a micro-op of a group that took a checkpoint, or at the micro-op just
before it, has k at most 1, so t can have a group taken in cycle F + 3.

A second flush of t during its recovery starts a new recovery from its own
cycle. It may name an older or a younger micro-op than the first, and the bound
applies from the second flush. After a second flush during a release walk, the
cycles in which the entries left in the first walk and the newly removed
entries are released are not specified. Every removed micro-op's tag returns to
the free list exactly once, whatever the flushes.

The walks of all threads share 2W release lanes. The engine gives W lanes in
every cycle to each walk that is fewer than W entries ahead of its thread's
next ROB id at the start of the cycle, which is never more than two walks, and
the remaining lanes to the other walks. A walk that waits for lanes holds its
tags, so it never loses one, and it keeps its thread's ready bit low only while
it is fewer than W entries ahead.

Tag conservation
----------------

Every tag is, in every cycle, in exactly one of these places: the free list,
the committed map of a thread, the destination of a micro-op in flight, a
removed micro-op waiting for its release, or a committed micro-op whose release
of its old tag or move into the committed map is under way (one cycle). A tag
is never given to a destination while it is in any place but the free list.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Resource
     - Requests in one cycle
     - Outcome
   * - thread t
     - a group of t taken and a flush of t
     - the group is dropped and changes nothing
   * - thread t
     - a commit of t and a flush of t
     - both apply. The flush must not remove a micro-op committed in that
       cycle.
   * - thread t
     - a commit of t and a group of t taken
     - both apply. They touch disjoint log entries.
   * - thread t
     - a flush of t during its recovery
     - the new flush wins and its recovery starts
   * - output queue
     - a group shown and a flush of its thread
     - the group is shown and counts as removed
   * - output queue
     - groups of several threads waiting
     - the oldest is shown first, and a younger group never passes it
   * - tag
     - a written lane and the same tag taken from the free list
     - the tag is taken and its ready bit is low
   * - tag
     - several written lanes with one tag
     - the same as one lane
   * - free list
     - tags taken by a group, commit releases and walk releases
     - all apply. A tag released in a cycle can be taken no earlier than the
       next cycle.
   * - release lanes
     - more than two walks running
     - walks fewer than W entries ahead go first, the oldest flush first, then
       the others, oldest flush first

Protocol errors
---------------

The bound protocol checker flags each of these. The engine's own state stays
consistent under each, and no error of one thread stops another.

.. list-table::
   :header-rows: 1

   * - Error
     - What the engine does
   * - a valid slot above an invalid one in a group
     - takes the slots below the first invalid slot only
   * - a group for a thread whose ready bit is low, or a thread number of T or
       above
     - takes nothing
   * - a register number of ``AREGS`` or above in a valid source or
       destination
     - treats that source or destination as not valid
   * - a read of a register its thread has not written since reset
     - renames it normally, with the reset tag, whose ready bit stays low
       until a write
   * - a commit with a slot gap, of ids other than the thread's oldest in
       flight, or of a micro-op not yet shown
     - commits the slots below the first invalid slot, as the thread's oldest
       micro-ops in flight, ignoring ``s_cmt_rob``. After a commit of a
       micro-op not yet shown, the ready bits of groups still inside the
       engine are unspecified, because a tag they read can be freed and taken
       again.
   * - a commit of more micro-ops than the thread has in flight, or of a
       thread number of T or above
     - commits only the micro-ops in flight, or nothing
   * - a flush naming an id outside the thread's window (older than its last
       committed micro-op, counting this cycle's commits, or not yet given),
       or a thread number of T or above
     - ignores the flush
   * - a flush naming a micro-op still inside the engine
     - drops the thread's groups inside the engine, including micro-ops that
       stay by the flush, which are then never shown
   * - a written lane with a tag in the free list
     - sets the tag's ready bit, which is cleared when the tag is taken

Reset
-----

Reset empties the engine. While ``rst`` is high the engine takes no group,
commit, flush or written tag, and shows no group. ``s_ren_ready`` is registered
and also gated by ``rst``, so it is low in every cycle in which ``rst`` is
high, and ``m_disp_valid`` is gated the same way. ``s_ren_ready`` rises in the
second cycle after ``rst`` falls. The ``perf_`` outputs are low from the second
cycle of reset until the first events after it. After reset each thread's map is the reset
map, its next ROB id is 0, its last committed id is 2^R - 1, every checkpoint
is free, the free list holds every other tag, and every ready bit is low. A
commit, flush or written tag presented in the first cycle after reset is taken
normally.
