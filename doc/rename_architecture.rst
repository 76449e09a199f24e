Pyracantha-RF rename engine architecture
========================================

The rename engine is built as seven units around one rename cycle. Everything
that a group needs in its rename cycle R comes from registers: the thread's
speculative map, the tags at the head of the free list, the thread's next ROB
id and the ready bits. At the end of R the engine writes the map, the log, the
checkpoint ring, the free list head and the ready table, so a group of the same
thread can be taken in the next cycle. The ready bits are looked up in the
cycle after R, and the group then waits in a queue of three groups for the
consumer. The ports are specified in :doc:`rename_interface`.

.. code-block:: text

    rename group                                                  dispatch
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

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Contents
   * - ``pyr_ren_dep``
     - Combinational decode of the offered group: the slots in use, the
       producer slot of each source, the earlier writer of each destination,
       the youngest writer of each register and the rank of each destination.
       The register searches are in ``pyr_ren_dep_search`` and the ranks in
       ``pyr_ren_dep_rank``.
   * - ``pyr_ren_map``
     - The speculative map of every thread and the committed map, in
       registers. Source and old-tag reads for the renaming thread, the rename
       writes, whole-map restore, the redo writes of every thread's walk and
       the commit writes. The tag that each register takes from the group is
       selected in ``pyr_ren_map_write``.
   * - ``pyr_ren_ckpt``
     - A ring of checkpoints per thread, each a map snapshot and the first ROB
       id of its group. Allocation at rename, in-order release as commit
       passes, release of removed checkpoints at a flush, and the search for
       the restore point.
   * - ``pyr_ren_free``
     - The free list, a circular queue of tags in interleaved register banks.
       W pops a cycle at the head, W commit pushes and 2W release pushes at the
       tail, and the room term of the ready rule.
   * - ``pyr_ren_log``
     - The rename log of every thread, indexed by ROB id, with head and tail.
       Commit reads, the recovery sequencer of each thread (restore, redo walk,
       release walk), the grant of the release lanes, the take decision and
       the registered ready bits. The pointer steps and the flush bounds
       found from registers are in ``pyr_ren_log_take``, the flush and keep
       decisions on this cycle's inputs in ``pyr_ren_log_flush``, and the
       thread select of the group's first ROB id in ``pyr_ren_log_pick``.
       Every read of the log rotates each thread's entries into lane order
       before the thread is picked.
   * - ``pyr_ren_ready``
     - A ready bit per tag, set by the written lanes and cleared when the tag
       is taken, and its read at the source tags of the source-ready stage.
   * - ``pyr_ren_out``
     - The source-ready stage register, the output queue, its drop on a flush,
       the dispatch port and the room term of the ready rule. The sources of
       the stage and the queue are compared here with this cycle's written
       lanes, and the lane valids are applied last. The slots of the head
       group are registered for each thread, so ``m_disp_ready`` passes one
       AND-OR and the reset gate on its way to ``m_disp_valid``.

Signals between units
---------------------

All of these are valid in the cycle they are driven, unless a row says
otherwise. R is the rename cycle of the offered group, and F the cycle of a
flush.

.. list-table::
   :header-rows: 1

   * - Signal
     - From
     - Meaning
   * - ``slot_valid``
     - dep
     - the slots of the group, ``s_ren_valid`` up to its first low bit
   * - ``src0_use``, ``src1_use``, ``dest_use``
     - dep
     - a valid source or destination of a slot in ``slot_valid``, with a
       register number below ``AREGS``
   * - ``ckpt_req``
     - dep
     - a slot in ``slot_valid`` asks for a checkpoint
   * - ``src0_prod``, ``src1_prod``
     - dep
     - bit i x W + j: slot j is the nearest slot below i whose destination
       (``dest_use``) is source register of slot i. Zero when none is, or when
       the source is not in use.
   * - ``dest_prev``
     - dep
     - bit i x W + j: slot j is the nearest slot below i with a destination in
       use of the same register as slot i
   * - ``dest_last``
     - dep
     - slot i has a destination in use and no higher slot writes the same
       register
   * - ``dest_rank``
     - dep
     - bit i x W + k: slot i has a destination in use and k destinations in use
       lie below it
   * - ``ren_keep``
     - log
     - the group is taken in R and kept: ``slot_valid[0]``, the thread's ready
       bit, and no taken flush of the same thread in R. Every write of a
       renamed group that takes a tag, an id or a checkpoint waits for it.
       The log writes the register and tag fields of its entries without it,
       because an entry beyond the tail with its release bit clear is never
       read.
   * - ``ren_rob``
     - log
     - the next ROB id of ``s_ren_thread``, which slot 0 takes
   * - ``new_tag``
     - free
     - slot i's destination tag, the entry at free list position head + k,
       where k is slot i's rank
   * - ``src0_tag``, ``src1_tag``, ``old_tag``
     - map
     - each slot's source tags, and the old tag of its destination, as the
       rename rule of the interface gives them
   * - ``snapshot``
     - map
     - the map of ``s_ren_thread`` as it stands at the start of R
   * - ``free_room_next``
     - free
     - the free list holds at least W tags at the end of this cycle
   * - ``out_room_next``
     - out
     - the queue count at the end of this cycle, plus one if ``ren_keep``, is
       at most ``OUT_GROUPS`` - 1
   * - ``cmt_write_*``, ``cmt_free_tag``
     - log
     - the commit stage, in the cycle after the commit: for each committed
       micro-op with a destination, its register, new tag (to the committed
       map) and old tag (to the free list)
   * - ``flush_take``
     - log
     - the flush of this cycle is taken: a valid thread and an id inside its
       window, counting this cycle's commits
   * - ``head``
     - log
     - each thread's oldest ROB id in flight, from a register
   * - ``restore_*``
     - ckpt
     - in F + 1: the flushed thread, whether a checkpoint was found, its first
       ROB id and its snapshot
   * - ``redo_valid``, ``redo_areg``, ``redo_tag``
     - log
     - per thread, up to W log entries of its redo walk in this cycle, oldest
       in lane 0. Later lanes win on one register.
   * - ``rec_push_valid``, ``rec_push_tag``
     - log
     - release walk pushes into the free list, written at the end of this
       cycle
   * - ``stage_src*_tag``
     - out
     - the source tags of the source-ready stage, from registers
   * - ``stage_src*_table``
     - ready
     - the ready table bit of each stage source tag at the start of the
       cycle. It leaves out this cycle's written lanes, which ``pyr_ren_out``
       adds.

Recovery timing
---------------

.. list-table::
   :header-rows: 1

   * - Cycle
     - What happens for thread t
   * - F
     - ``flush_take``. Groups of t in the source-ready stage and the queue are
       dropped, and a group of t offered in F is not kept. The checkpoint
       search runs on ``s_flush_rob``, and checkpoints whose first id is r + 1
       or younger are released. The log sets t's tail to r + 1, starts the
       release walk at r + 1 and extends its end to the furthest removed entry.
   * - F + 1
     - restore: the map of t takes the checkpoint or the committed map as it is
       written at the end of F + 1, so a commit of F is included
   * - F + 2 to F + 1 + k
     - redo walk, W log entries a cycle, from the restore point to r
   * - F + 2 on
     - release walk, W entries a cycle while it holds lanes. An entry's new tag
       is pushed when its release bit is set, and the bit is cleared.

A log entry's release bit is set when it is written with a destination and
cleared when it commits or is released, so a walk that passes an entry twice
after nested flushes releases it once.

State read by the bound checkers
--------------------------------

The tag conservation checker reads these registers by name, so they keep these
names and flat layouts.

.. list-table::
   :header-rows: 1

   * - Unit
     - Register
     - Layout
   * - ``pyr_ren_free``
     - ``slot_tag_reg``, ``head_reg``, ``count_reg``
     - tag of each free list position (the width over G gives the number of
       positions, and positions wrap modulo that number), the position of the
       head, the number of tags held
   * - ``pyr_ren_map``
     - ``map_reg``, ``cmap_reg``
     - [(t x ``AREGS`` + a) x G +: G] for thread t and register a
   * - ``pyr_ren_log``
     - ``entry_dest_reg``, ``entry_tag_reg``, ``entry_release_reg``,
       ``head_reg``, ``tail_reg``
     - per thread t and log index i at [t x 2^(R-1) + i]: destination valid,
       new tag (G bits wide), release bit. Head and tail are ROB ids with wrap
       bit, [t x R +: R].
