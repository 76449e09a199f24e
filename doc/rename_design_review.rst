Rename engine design review
===========================

Each row below is a case that broke the rename engine's architecture as first
written, worked through cycle by cycle, with the fix now in the design and the
test or run that covers it. The architecture was reviewed before any design
work, and the rows after the first five come from working the interface
specification through the same kind of cases while it was written. Tests are
top-level tests of ``dv/tests/cases/tests.txt`` on the ``ren_default`` build
unless a build is named.

.. list-table::
   :header-rows: 1
   :widths: 40 12 30 18

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The map holds r5 to T7. Slot 0 writes r5 (new T100) and slot 1 writes
       r5 (new T101). Both log entries took T7 from the map as their old tag,
       so commit freed T7 twice and never freed T100.
     - lost and doubly freed register
     - The dependence unit finds, for each destination, the nearest earlier
       slot of the group that writes the same register, and that slot's new
       tag is the old tag.
     - ``dest_repeat``, ``chain_one_reg``, with the tag conservation checker
   * - With a registered input ready and a downstream ready seen only when a
       group is shown, a single output register must drop the input ready
       whenever the source-ready stage and the output are both full, which
       gives two groups in three cycles. Keeping ready high instead loses a
       taken group and hangs its thread.
     - target miss or lost group
     - An output queue of three groups, and an input ready that counts every
       group already inside the engine.
     - ``throughput``, ``downstream_stall``
   * - The register file is not reset, but every reset mapping was marked
       committed and ready, so a thread's first read of a register got an
       unwritten tag with its ready bit set.
     - data corruption
     - Each thread writes each architectural register before reading it (an
       input rule), every ready bit is low after reset, the protocol checker
       flags a read before the first write, and the front-end models start
       each thread with a write of every register.
     - ``integration`` on ``int_default`` (every thread writes its registers
       from reset), ``read_before_write`` (the protocol checker's
       ``ren_unwritten`` rule fires), ``reset_busy`` (after a reset in the
       middle of traffic, a tag written in reset or never written is read
       with its ready bit low)
   * - Thread 0 is flushed with 96 micro-ops removed and its walk holds the
       recovery lanes for twelve cycles. Thread 1 is flushed a cycle later at
       a checkpointed group and renames at once, writing new log entries over
       eight tags not yet released.
     - lost registers, then a stall of every thread
     - A thread is ready only while its walk is at least W entries ahead of
       its tail. The free list takes 2W release pushes a cycle, granted first
       to walks fewer than W entries ahead, oldest flush first, so a new flush
       gets its first W releases in the cycle after its restore.
     - ``flush_all_threads`` on ``ren_default`` and ``ren_t8a16``, with the
       recovery checker
   * - With 8-bit ids and 128 micro-ops in flight (ids 0x00 to 0x7F), a flush
       naming the last committed id 0xFF compares equal in index with 0x7F and
       leaves it in the register file, while the engine frees its tag.
     - flushed micro-op survives
     - A thread has at most 127 micro-ops in flight (2^(R-1) - 1).
     - ``integration`` on ``int_default``, which fills every thread to 127
       micro-ops and flushes at its last committed one
   * - The register file block writes up to 2W + 1 tags a cycle (direct, held
       and fill writes), so nine written lanes drop writes.
     - ready bit never set
     - The default build has 17 written lanes.
     - ``integration`` on ``int_default``, which takes its 17 written lanes
       from the register file's internal write lanes
   * - A flush in cycle F names a micro-op whose group is still in the output
       queue. Every group of the thread inside the engine is dropped in F, so
       the named micro-op and the older ones of its group are never shown,
       while the log keeps them in flight and the ROB waits for them.
     - hang
     - The flush must name a micro-op shown in an earlier cycle or the last
       committed one. The protocol checker flags a flush that names a
       micro-op still inside the engine.
     - the protocol checker's ``flush_unshown`` rule, broken on purpose by
       ``protocol_errors`` on ``ren_default`` and ``ren_t6w3``
   * - A commit in cycle F and a flush of the same thread in F that restores
       from the committed map. The commit's move into the committed map lands
       at the end of F + 1, and a restore that read the register in F + 1
       missed it.
     - wrong mapping after recovery
     - The restore takes the committed map as it is written at the end of
       F + 1, so the commit stage of that cycle is included.
     - ``flush_commit_rename``
   * - A flush that names a micro-op committed in the same cycle would release
       a tag that the commit also releases.
     - doubly freed register
     - The flush window counts this cycle's commits, and a flush outside it
       is ignored and flagged by the protocol checker.
     - ``protocol_errors`` on ``ren_default`` and ``ren_t6w3`` (a flush
       outside the window is ignored), ``flush_commit_rename``
   * - The proof build of 32 physical registers lies below the range of 128
       to 512 that the engine supports.
     - proof build would not elaborate
     - Elaboration also accepts 32 and 64 registers, for reduced builds only.
       Every shipped build stays within the supported range.
     - ``make lint`` and ``make elab`` on ``ren_proof``
