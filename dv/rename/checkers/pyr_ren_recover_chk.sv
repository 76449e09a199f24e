// Flush recovery checker

module pyr_ren_recover_chk #(
    parameter THREADS = 4,
    parameter AREGS = 32,
    parameter PREGS = 512,
    parameter WIDTH = 8,
    parameter ROB_BITS = 8,
    parameter CKPTS = 8,
    parameter WR_LANES = 17,
    parameter OP_BITS = 8
) (
    input wire clk,
    input wire rst,

    // Rename, commit and flush ports
    input wire [WIDTH-1:0] s_ren_valid,
    input wire [THREADS-1:0] s_ren_ready,
    input wire [((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] s_ren_thread,
    input wire [WIDTH-1:0] s_ren_ckpt,
    input wire [WIDTH-1:0] s_cmt_valid,
    input wire [((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] s_cmt_thread,
    input wire [((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] s_flush_thread,
    input wire [ROB_BITS-1:0] s_flush_rob,
    input wire perf_ckpt_miss,

    // Group and its log writes
    input wire [WIDTH-1:0] slot_valid,
    input wire ren_keep,
    input wire [ROB_BITS-1:0] ren_rob,
    input wire [THREADS*(1<<(ROB_BITS-1))-1:0] entry_release_reg,

    // Flush and restore point
    input wire flush_take,
    input wire [THREADS*ROB_BITS-1:0] head,
    input wire restore_valid,
    input wire [((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] restore_thread,
    input wire restore_ckpt,
    input wire [ROB_BITS-1:0] restore_first,

    // Ready terms
    input wire free_room_next,
    input wire out_room_next,
    input wire [THREADS*ROB_BITS-1:0] log_head_reg,
    input wire [THREADS*ROB_BITS-1:0] log_tail_reg
);

  `include "pyr_ren_defs.vh"

  int cycle;
  int recovered[THREADS];
  int longest[THREADS];
  int held_cycles[THREADS];
  int groups_checked;

  // Checkpoints of each thread as the interface gives them, from the ports:
  // grant 1 taken, 0 missed, -1 until perf_ckpt_miss reports it, and the
  // cycles in which the group's first micro-op was committed or removed
  typedef struct {
    logic [ROB_BITS-1:0] first;
    int grant;
    int committed;
    int removed;
  } ckpt_t;

  ckpt_t ckpt_q[THREADS][$];
  logic [ROB_BITS-1:0] next_id[THREADS];
  logic [ROB_BITS-1:0] last_id[THREADS];

  // Redo entries the interface allows for the latest flush of each thread
  int spec_entries[THREADS];

  // Group taken in the previous cycle that asked for a checkpoint
  bit grant_wait;
  int grant_thread;
  int grant_due;
  int grant_held;

  int grants_checked;
  int grants_open;
  int stale_restores;

  // Room terms of the previous cycle
  logic free_room_q;
  logic out_room_q;

  always @(posedge clk) begin
    free_room_q <= free_room_next;
    out_room_q <= out_room_next;
    cycle <= cycle + 1;
  end

  function automatic int distance(input logic [ROB_BITS-1:0] from, input logic [ROB_BITS-1:0] to);
    return int'(ROB_BITS'(to - from));
  endfunction

  function automatic int leading_slots(input logic [WIDTH-1:0] valid);
    for (int i = 0; i < WIDTH; i++) begin
      if (!valid[i]) return i;
    end
    return WIDTH;
  endfunction

  // A checkpoint is held until the cycle after its first micro-op commits or
  // is removed. The check accepts a release one cycle later than that, so it
  // is open for two cycles after a commit and one after a flush: 1 held, 0
  // free, -1 open.
  function automatic int ckpt_state(input ckpt_t c, input int now);
    if (c.grant == 0) return 0;
    if (c.committed >= 0 && c.committed < now) return (c.committed + 3 <= now) ? 0 : -1;
    if (c.removed >= 0 && c.removed < now) return (c.removed + 2 <= now) ? 0 : -1;
    return 1;
  endfunction

  // Check the grant of the previous cycle's group against the checkpoints
  // held when it was taken, then drop the released ones
  task automatic settle_grants();
    int last;
    string outcome;
    if (grant_wait) begin
      last = ckpt_q[grant_thread].size() - 1;
      ckpt_q[grant_thread][last].grant = perf_ckpt_miss ? 0 : 1;
      if (grant_due < 0) begin
        grants_open++;
      end else begin
        grants_checked++;
        if (grant_due != (perf_ckpt_miss ? 0 : 1)) begin
          outcome = perf_ckpt_miss ? "missed" : "took";
          $error("[recover] ckpt_grant: cycle %0d, thread %0d group at id %0d %s a checkpoint with %0d of %0d held",
                 cycle - 1, grant_thread, ckpt_q[grant_thread][last].first, outcome, grant_held,
                 CKPTS);
        end
      end
      grant_wait = 1'b0;
    end
    for (int t = 0; t < THREADS; t++) begin
      for (int i = ckpt_q[t].size() - 1; i >= 0; i--) begin
        if (ckpt_state(ckpt_q[t][i], cycle) == 0) ckpt_q[t].delete(i);
      end
    end
  endtask

  // Commit the thread's oldest micro-ops in flight
  task automatic follow_commit();
    int thread;
    int count;
    int in_flight;
    logic [ROB_BITS-1:0] id;
    if (s_cmt_valid == '0 || int'(s_cmt_thread) >= THREADS) return;
    thread = int'(s_cmt_thread);
    count = leading_slots(s_cmt_valid);
    in_flight = distance(last_id[thread], next_id[thread]) - 1;
    if (count > in_flight) count = in_flight;
    for (int k = 0; k < count; k++) begin
      id = ROB_BITS'(last_id[thread] + 1'b1 + ROB_BITS'(k));
      foreach (ckpt_q[thread][i]) begin
        if (ckpt_q[thread][i].first == id && ckpt_q[thread][i].committed < 0 &&
            ckpt_q[thread][i].removed < 0)
          ckpt_q[thread][i].committed = cycle;
      end
    end
    last_id[thread] = ROB_BITS'(last_id[thread] + ROB_BITS'(count));
  endtask

  // Work out the redo length the interface allows for an accepted flush:
  // from the newest checkpoint in flight whose group starts at or before
  // r + 1, or else from the committed map or a checkpoint whose release is
  // still open, whichever is oldest
  task automatic follow_flush(output int thread, output int allowed);
    int reach;
    int newest;
    int oldest;
    int entries;
    bit found;
    thread = -1;
    allowed = 0;
    if (!flush_take || int'(s_flush_thread) >= THREADS) return;
    thread = int'(s_flush_thread);
    reach = distance(last_id[thread], s_flush_rob);
    newest = reach;
    oldest = reach;
    found = 1'b0;
    foreach (ckpt_q[thread][i]) begin
      ckpt_t c = ckpt_q[thread][i];
      if (c.grant != 1) continue;
      entries = distance(ROB_BITS'(c.first - 1'b1), s_flush_rob);
      if (c.committed < 0 && c.removed < 0) begin
        if (distance(last_id[thread], c.first) <= reach + 1) begin
          found = 1'b1;
          if (entries < newest) newest = entries;
        end
      end else if (c.committed >= 0 && ckpt_state(c, cycle) != 0 && entries > oldest &&
                   entries < LOG_DEPTH) begin
        oldest = entries;
      end
    end
    allowed = found ? newest : oldest;
    if (!found && oldest > reach) stale_restores++;

    // Mark the removed groups and move the next id back
    foreach (ckpt_q[thread][i]) begin
      if (ckpt_q[thread][i].committed < 0 && ckpt_q[thread][i].removed < 0 &&
          distance(last_id[thread], ckpt_q[thread][i].first) > reach)
        ckpt_q[thread][i].removed = cycle;
    end
    next_id[thread] = ROB_BITS'(s_flush_rob + 1'b1);
  endtask

  // Enter a taken group and work out whether a checkpoint is due for it
  task automatic follow_take();
    int thread;
    int slots;
    int held;
    int open;
    bit asks;
    if (!s_ren_valid[0] || int'(s_ren_thread) >= THREADS || !s_ren_ready[s_ren_thread]) return;
    thread = int'(s_ren_thread);
    if (flush_take && int'(s_flush_thread) == thread) return;
    slots = leading_slots(s_ren_valid);
    asks = 1'b0;
    for (int i = 0; i < slots; i++) asks |= s_ren_ckpt[i];
    if (asks) begin
      held = 0;
      open = 0;
      foreach (ckpt_q[thread][i]) begin
        int state = ckpt_state(ckpt_q[thread][i], cycle);
        if (state == 1) held++;
        else if (state < 0) open++;
      end
      if (held >= CKPTS) grant_due = 0;
      else if (held + open < CKPTS) grant_due = 1;
      else grant_due = -1;
      grant_held = held;
      ckpt_q[thread].push_back('{first: next_id[thread], grant: -1, committed: -1, removed: -1});
      grant_wait = 1'b1;
      grant_thread = thread;
    end
    next_id[thread] = ROB_BITS'(next_id[thread] + ROB_BITS'(slots));
  endtask

  // Follow the ports in the order the events take effect
  always @(posedge clk) begin
    int flushed;
    int allowed;
    if (rst) begin
      for (int t = 0; t < THREADS; t++) begin
        ckpt_q[t].delete();
        next_id[t] = '0;
        last_id[t] = '1;
      end
      grant_wait = 1'b0;
    end else begin
      settle_grants();
      follow_commit();
      follow_flush(flushed, allowed);
      follow_take();

      // Seen from the cycle after the flush, as the restore point is
      if (flushed >= 0) spec_entries[flushed] <= allowed;
    end
  end

  for (genvar t = 0; t < THREADS; t++) begin : g_thread
    logic [ROB_BITS-1:0] log_head;
    logic [ROB_BITS-1:0] log_tail;
    logic log_room;
    logic held;

    assign log_head = log_head_reg[t*ROB_BITS+:ROB_BITS];
    assign log_tail = log_tail_reg[t*ROB_BITS+:ROB_BITS];
    assign log_room = int'(ROB_BITS'(log_tail - log_head)) + WIDTH <= IN_FLIGHT;
    assign held = !free_room_q || !out_room_q || !log_room;

    // Low in the cycle after the flush
    recover_start :
    assert property (@(posedge clk) disable iff (rst)
        flush_take && int'(s_flush_thread) == t |=> !s_ren_ready[t])
    else
      $error(
          "[recover] recover_start: cycle %0d, thread %0d ready in the cycle after its flush",
          cycle,
          t
      );

    // Redo walk length from the restore point, known in the cycle after the flush
    logic active;
    int age;
    int redo_reg;
    logic [ROB_BITS-1:0] flush_id;
    logic [ROB_BITS-1:0] restore_start;
    logic restored;
    int redo_entries;
    int redo;
    int spec_redo;
    int bound;

    // The engine's own restore point sets how long the ready bit must stay
    // low, and the interface's restore point sets the bound
    assign restored = restore_valid && int'(restore_thread) == t;
    assign restore_start = (restored && restore_ckpt) ? restore_first : head[t*ROB_BITS+:ROB_BITS];
    assign redo_entries = int'(ROB_BITS'(flush_id + 1'b1 - restore_start));
    assign redo = (age == 1) ? (redo_entries + WIDTH - 1) / WIDTH : redo_reg;
    assign spec_redo = (spec_entries[t] + WIDTH - 1) / WIDTH;
    assign bound = 2 + ((spec_redo > 1) ? spec_redo : 1);

    always @(posedge clk) begin
      if (rst) begin
        active <= 1'b0;
      end else begin
        if (active && age == 1) begin
          if (!restored) begin
            $error("[recover] recover_point: cycle %0d, thread %0d, no restore after its flush",
                   cycle, t);
          end
          if (redo_entries > IN_FLIGHT) begin
            $error(
                "[recover] recover_point: cycle %0d, thread %0d, restore id %0d past flush id %0d",
                cycle, t, restore_start, flush_id);
          end else if (redo_entries > spec_entries[t]) begin
            $error(
                "[recover] recover_old: cycle %0d, thread %0d, restore at id %0d redoes %0d entries to flush id %0d, the interface's restore point %0d",
                cycle, t, restore_start, redo_entries, flush_id, spec_entries[t]);
          end
          redo_reg <= redo;
        end

        // Low through the redo walk, then high by the bound unless a room
        // term holds it low
        if (active && age > 1 && age <= 1 + redo && s_ren_ready[t]) begin
          $error(
              "[recover] recover_early: cycle %0d, thread %0d, ready at F + %0d, redo %0d cycles",
              cycle, t, age, redo);
        end
        if (active && age >= bound && !s_ren_ready[t] && held) begin
          held_cycles[t] <= held_cycles[t] + 1;
        end
        if (active && age >= bound && !s_ren_ready[t] && !held) begin
          $error(
              "[recover] recover_late: cycle %0d, thread %0d, not ready at F + %0d, bound F + %0d",
              cycle, t, age, bound);
        end

        // Follow the latest flush until the ready bit rises
        if (flush_take && int'(s_flush_thread) == t) begin
          active <= 1'b1;
          age <= 1;
          flush_id <= s_flush_rob;
        end else if (active && age > 1 && s_ren_ready[t]) begin
          active <= 1'b0;
          recovered[t] <= recovered[t] + 1;
          if (age > longest[t]) longest[t] <= age;
        end else if (active) begin
          age <= age + 1;
        end
      end
    end
  end

  // New log entries go only over released ones
  always @(posedge clk) begin
    int index;
    if (!rst && ren_keep && int'(s_ren_thread) < THREADS) begin
      groups_checked <= groups_checked + 1;
      for (int i = 0; i < WIDTH; i++) begin
        index = int'(s_ren_thread) * LOG_DEPTH + int'(LOG_BITS'(ren_rob + ROB_BITS'(i)));
        if (slot_valid[i] && entry_release_reg[index]) begin
          $error(
              "[recover] log_overwrite: cycle %0d, thread %0d id %0d, log entry not yet released",
              cycle, s_ren_thread, ROB_BITS'(ren_rob + ROB_BITS'(i)));
        end
      end
    end
  end

  final begin
    int total;
    int slowest;
    int held;
    total = 0;
    slowest = 0;
    held = 0;
    for (int t = 0; t < THREADS; t++) begin
      total += recovered[t];
      held += held_cycles[t];
      if (longest[t] > slowest) slowest = longest[t];
    end
    $display("[recover] %0d recoveries, longest %0d cycles, %0d cycles held past the bound by room",
             total, slowest, held);
    $display("[recover] %0d renamed groups checked against unreleased log entries", groups_checked);
    $display("[recover] %0d checkpoint grants checked, %0d open, %0d flushes allowed an unreleased older checkpoint",
             grants_checked, grants_open, stale_restores);
  end

endmodule
