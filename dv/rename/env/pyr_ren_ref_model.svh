// Transaction-level reference model and scoreboard

// Dispatch port values of one cycle
class pyr_ren_shown;
  bit valid[8];
  int thread[8];
  int rob[8];
  int opcode[8];
  int cls[8];
  bit src_valid[8][2];
  int src_tag[8][2];
  bit src_ready[8][2];
  bit dest_valid[8];
  int dest_tag[8];
endclass

// Model state of one cycle, before its events, kept to check the next
// cycle's performance events
class pyr_ren_status;
  int cycle;
  bit rst;
  bit first_after_reset;
  bit ready[8];
  bit log_full[8];
  bit flush_next[8];
  bit may_recover[8];
  bit may_walk[8];
  int possible_free;
  int certain_free;
  int pending;
  pyr_ren_group kept;
  bit dropped_offer;
endclass

class pyr_ren_ref_model;
  localparam int FREE = 0;
  localparam int COMMITTED = 1;
  localparam int IN_FLIGHT = 2;

  // Groups the output queue holds behind the source-ready stage
  localparam int OUT_GROUPS = 3;

  pyr_ren_cfg cfg;
  int cycle;
  int errors;
  bit trace;

  // Maps hold the writing micro-op, null for the reset tag
  pyr_ren_uop map[][];
  pyr_ren_uop cmap[][];
  pyr_ren_uop log[][$];
  pyr_ren_group ckpt_groups[][$];
  int next_rob[];
  int last_cmt[];

  // Groups taken and neither shown nor dropped, oldest first
  pyr_ren_group pending[$];
  int pending_dests;

  // Tag state
  int tag_state[];
  pyr_ren_uop tag_owner[];
  int free_from[];
  int certain_from[];
  int taken_cycle[];
  int last_write[];

  // Thread whose walk releases a free tag, -1 after a commit
  int walk_thread[];

  // Recovery of each thread
  int flush_cycle[];
  int bound_cycle[];
  int episode_flush[];
  bit risen[];
  int walk_end[];
  int walk_until[];
  int walk_busy_until;

  // Destinations of dropped groups, whose tags the model never saw
  int held_count[$];
  int held_until[$];
  int held_thread[$];

  int reset_cycle = -10;
  pyr_ren_status status;

  // A directed test that commits micro-ops not yet shown on purpose
  bit allow_unshown_commit;

  // Statistics
  longint cycles;
  longint renamed;
  longint shown_uops;
  longint shown_groups;
  longint committed;
  longint removed;
  longint flushes;
  longint nested_flushes;
  longint dropped_groups;
  longint ckpt_taken;
  longint ckpt_missed;
  longint ready_written;
  longint ready_edge;
  longint ready_taken_written;
  longint ready_in_group;
  longint bound_checks;
  int worst_bound_margin = -1;

  function new(pyr_ren_cfg cfg);
    this.cfg = cfg;
    map = new[cfg.threads];
    cmap = new[cfg.threads];
    foreach (map[t]) begin
      map[t]  = new[cfg.aregs];
      cmap[t] = new[cfg.aregs];
    end
    log = new[cfg.threads];
    ckpt_groups = new[cfg.threads];
    next_rob = new[cfg.threads];
    last_cmt = new[cfg.threads];
    tag_state = new[cfg.pregs];
    tag_owner = new[cfg.pregs];
    free_from = new[cfg.pregs];
    certain_from = new[cfg.pregs];
    taken_cycle = new[cfg.pregs];
    last_write = new[cfg.pregs];
    walk_thread = new[cfg.pregs];
    foreach (last_write[tag]) last_write[tag] = -1;
    flush_cycle = new[cfg.threads];
    bound_cycle = new[cfg.threads];
    episode_flush = new[cfg.threads];
    risen = new[cfg.threads];
    walk_end = new[cfg.threads];
    walk_until = new[cfg.threads];
    reset(0);
  endfunction

  function void error(string text);
    errors++;
    $display("[model] cycle %0d: error: %s", cycle, text);
  endfunction

  // Empty the model at the end of a reset cycle
  function void reset(int now);
    reset_cycle = now;
    foreach (log[t]) begin
      foreach (log[t][i]) log[t][i].removed = 1;
      log[t].delete();
      ckpt_groups[t].delete();
      next_rob[t] = 0;
      last_cmt[t] = cfg.rob_reset_committed();
      flush_cycle[t] = -1;
      bound_cycle[t] = -1;
      episode_flush[t] = -1;
      risen[t] = 1;
      walk_end[t] = 0;
      walk_until[t] = -1;
      foreach (map[t][a]) begin
        map[t][a]  = null;
        cmap[t][a] = null;
      end
    end
    foreach (pending[i]) begin
      foreach (pending[i].uops[j]) pending[i].uops[j].removed = 1;
      pending[i].dropped = 1;
    end
    pending.delete();
    pending_dests = 0;
    held_count.delete();
    held_until.delete();
    held_thread.delete();
    walk_busy_until = -1;
    for (int tag = 0; tag < cfg.pregs; tag++) begin
      tag_owner[tag] = null;
      if (tag < cfg.threads * cfg.aregs) begin
        tag_state[tag]   = COMMITTED;
        taken_cycle[tag] = now;
      end else begin
        tag_state[tag] = FREE;
        free_from[tag] = now + 1;
        certain_from[tag] = now + 1;
        walk_thread[tag] = -1;
      end
    end
  endfunction

  // Queries for the traffic models
  function int in_flight(int thread);
    return log[thread].size();
  endfunction

  function bit log_full(int thread);
    return in_flight(thread) + cfg.width > cfg.in_flight_limit();
  endfunction

  function bit defined(int thread, int areg);
    return map[thread][areg] != null;
  endfunction

  function bit recovering(int thread, int now);
    return flush_cycle[thread] >= 0 && !risen[thread];
  endfunction

  function int outstanding();
    int count = pending.size();
    foreach (log[t]) count += log[t].size();
    return count;
  endfunction

  // Upper bound on the engine's free list at the start of a cycle
  function int possible_free(int now);
    int count = 0;
    foreach (tag_state[tag]) if (tag_state[tag] == FREE && free_from[tag] <= now) count++;
    return count - pending_dests;
  endfunction

  // Lower bound, leaving out tags whose release may still be under way
  function int certain_free(int now);
    int count = 0;
    foreach (tag_state[tag]) if (tag_state[tag] == FREE && certain_from[tag] <= now) count++;
    foreach (held_count[i]) if (held_until[i] > now) count -= held_count[i];
    return count - pending_dests;
  endfunction

  function int tag_of(pyr_ren_uop producer, int thread, int areg);
    if (producer == null) return cfg.reset_tag(thread, areg);
    return producer.dest_tag;
  endfunction

  function string where(int tag);
    pyr_ren_uop owner = tag_owner[tag];
    case (tag_state[tag])
      COMMITTED: begin
        if (owner == null) return "in a reset map";
        return $sformatf("in the committed map of t%0d (%s)", owner.thread, owner.describe());
      end
      IN_FLIGHT: return $sformatf("the destination of %s, in flight", owner.describe());
      default:   return $sformatf("free from cycle %0d", free_from[tag]);
    endcase
  endfunction

  // Performance events of this cycle describe the previous one
  function void check_perf(pyr_ren_sample s);
    pyr_ren_status p = status;
    bit any;
    if (p == null || p.cycle != s.cycle - 1) return;

    // Learn whether the group kept in the previous cycle took a checkpoint,
    // and check it against the checkpoints its thread held
    if (p.kept != null && p.kept.ckpt_req) begin
      int due = ckpt_due(p.kept);
      string outcome = s.perf_ckpt_miss ? "missed" : "took";
      string owed = (due == 1) ? "one" : "none";
      if (due >= 0 && due != (s.perf_ckpt_miss ? 0 : 1))
        error($sformatf(
              "group %s %s a checkpoint, but the interface gives it %s", p.kept.describe(), outcome, owed
              ));
      p.kept.got_ckpt = s.perf_ckpt_miss ? 0 : 1;
      if (!s.perf_ckpt_miss) ckpt_groups[p.kept.thread].push_back(p.kept);
      if (s.perf_ckpt_miss) ckpt_missed++;
      else ckpt_taken++;
    end
    if (s.perf_ckpt_miss && (p.kept == null || !p.kept.ckpt_req))
      error("perf_ckpt_miss set, but no group kept in the previous cycle asked for a checkpoint");

    if (p.rst) begin
      any = s.perf_renamed != 0 || s.perf_ckpt_miss;
      for (int t = 0; t < cfg.threads; t++) begin
        any |= s.perf_stall_free[t] | s.perf_stall_log[t] | s.perf_stall_recover[t] |
            s.perf_stall_down[t] | s.perf_walk[t];
      end
      if (any) error("a perf_ output is set for a cycle in which rst was high");
      return;
    end

    if (!p.dropped_offer && s.perf_renamed != ((p.kept == null) ? 0 : p.kept.uops.size()))
      error($sformatf(
            "perf_renamed is %0d, expected %0d for the previous cycle",
            s.perf_renamed,
            (p.kept == null) ? 0 : p.kept.uops.size()
            ));

    for (int t = 0; t < cfg.threads; t++) begin
      if (s.perf_walk[t] && !p.may_walk[t])
        error($sformatf("perf_walk[%0d] set for a cycle in which no walk of t%0d can run", t, t));
    end

    // Ready was low in the first cycle after reset with every term true
    if (p.first_after_reset) return;

    for (int t = 0; t < cfg.threads; t++) begin
      any = s.perf_stall_free[t] | s.perf_stall_log[t] | s.perf_stall_recover[t] |
          s.perf_stall_down[t];
      if (p.ready[t]) begin
        if (any)
          error($sformatf("a perf_stall bit of t%0d is set for a cycle its ready was high", t));
        continue;
      end
      if (!any)
        error($sformatf("s_ren_ready[%0d] was low in cycle %0d with no stall bit", t, p.cycle));
      if (s.perf_stall_log[t] != p.log_full[t])
        error($sformatf(
              "perf_stall_log[%0d] is %0d, but the log %s room for W more",
              t,
              s.perf_stall_log[t],
              p.log_full[t] ? "had no" : "had"
              ));
      if (!s.perf_stall_free[t] && p.possible_free < cfg.width)
        error($sformatf("perf_stall_free[%0d] low with at most %0d free tags", t, p.possible_free));
      if (s.perf_stall_free[t] && p.certain_free >= cfg.width)
        error($sformatf("perf_stall_free[%0d] set with at least %0d free tags", t, p.certain_free));
      if (s.perf_stall_down[t] && p.pending < OUT_GROUPS)
        error($sformatf("perf_stall_down[%0d] set with %0d groups inside the engine", t, p.pending
              ));
      if (s.perf_stall_recover[t] && !p.may_recover[t])
        error($sformatf("perf_stall_recover[%0d] set with no recovery of t%0d under way", t, t));
      if (!s.perf_stall_recover[t] && p.flush_next[t])
        error($sformatf("perf_stall_recover[%0d] low in the cycle after a flush of t%0d", t, t));
    end
  endfunction

  // Ready bits of this cycle against the state after the previous cycle
  function void check_ready(pyr_ren_sample s);
    pyr_ren_status now_status = new();
    int possible = possible_free(s.cycle);
    int certain = certain_free(s.cycle);
    cycle = s.cycle;
    now_status.cycle = s.cycle;
    now_status.rst = s.rst;
    now_status.first_after_reset = !s.rst && s.cycle == reset_cycle + 1;
    now_status.possible_free = possible;
    now_status.certain_free = certain;
    now_status.pending = pending.size();
    for (int t = 0; t < cfg.threads; t++) begin
      now_status.ready[t] = s.ready[t];
      now_status.log_full[t] = log_full(t);
      now_status.flush_next[t] = flush_cycle[t] >= 0 && s.cycle == flush_cycle[t] + 1;
      now_status.may_recover[t] = episode_flush[t] >= 0 && s.cycle >= episode_flush[t] + 1 &&
          s.cycle <= walk_until[t] + 1;
      now_status.may_walk[t] = episode_flush[t] >= 0 && s.cycle >= episode_flush[t] + 2 &&
          s.cycle <= walk_until[t];
    end
    status = now_status;
    if (s.rst) return;
    cycles++;

    // Registered, so low in the first cycle after reset
    if (now_status.first_after_reset) begin
      for (int t = 0; t < cfg.threads; t++) begin
        if (s.ready[t]) error($sformatf("s_ren_ready[%0d] high in the first cycle after reset", t));
      end
      return;
    end

    for (int t = 0; t < cfg.threads; t++) begin
      bit full = now_status.log_full[t];
      bit excuse;
      if (s.ready[t]) begin
        if (now_status.flush_next[t])
          error($sformatf("s_ren_ready[%0d] high in the cycle after a flush of t%0d", t, t));
        if (full)
          error($sformatf(
                "s_ren_ready[%0d] high with %0d micro-ops in flight, no room for %0d more",
                t,
                in_flight(
                    t
                ),
                cfg.width
                ));
        if (possible < cfg.width)
          error($sformatf("s_ren_ready[%0d] high with at most %0d free tags", t, possible));
        if (!risen[t] && flush_cycle[t] >= 0) begin
          bound_checks++;
          if (bound_cycle[t] - s.cycle > worst_bound_margin)
            worst_bound_margin = bound_cycle[t] - s.cycle;
        end
        risen[t] = 1;
        continue;
      end

      // A low ready bit needs a false term of the ready rule
      excuse = full || certain < cfg.width || pending.size() >= OUT_GROUPS;
      if (flush_cycle[t] >= 0 && !risen[t] && s.cycle < bound_cycle[t]) excuse = 1;
      if (risen[t] && s.cycle <= walk_until[t] + 1) excuse = 1;
      if (excuse) continue;
      if (flush_cycle[t] >= 0 && !risen[t])
        error($sformatf(
              "s_ren_ready[%0d] still low, flush in cycle %0d, bound cycle %0d, %0d free tags, %0d groups inside",
              t,
              flush_cycle[t],
              bound_cycle[t],
              certain,
              pending.size()
              ));
      else
        error($sformatf(
              "s_ren_ready[%0d] low with log room, at least %0d free tags and %0d groups inside",
              t,
              certain,
              pending.size()
              ));
    end
  endfunction

  // A group offered this cycle to a thread flushed in it
  function void note_dropped_offer();
    status.dropped_offer = 1;
  endfunction

  // Bind sources and count the group in
  function void take(pyr_ren_group g, int now);
    int t = g.thread;
    g.take_cycle = now;
    g.taken = 1;
    g.ckpt_req = 0;
    foreach (g.uops[i]) begin
      pyr_ren_uop u = g.uops[i];
      u.rob = cfg.rob_add(next_rob[t], i);
      u.thread = t;
      u.slot = i;
      u.take_cycle = now;
      u.group = g;
      g.ckpt_req |= u.ckpt;
      for (int s = 0; s < 2; s++) begin
        u.src_producer[s] = null;
        u.src_in_group[s] = 0;
        if (!u.src_valid[s]) continue;
        u.src_producer[s] = map[t][u.src_areg[s]];
        for (int j = i - 1; j >= 0; j--) begin
          if (g.uops[j].dest_valid && g.uops[j].dest_areg == u.src_areg[s]) begin
            u.src_producer[s] = g.uops[j];
            u.src_in_group[s] = 1;
            break;
          end
        end
      end
    end
    foreach (g.uops[i]) begin
      pyr_ren_uop u = g.uops[i];
      if (u.dest_valid) begin
        map[t][u.dest_areg] = u;
        pending_dests++;
      end
      log[t].push_back(u);
    end
    next_rob[t] = cfg.rob_add(next_rob[t], g.uops.size());
    pending.push_back(g);
    renamed += longint'(g.uops.size());
    status.kept = g;
    if (trace) $display("[trace] %0d take %s", now, g.describe());
  endfunction

  // Check the group on the dispatch port against the oldest group inside
  function pyr_ren_group show(pyr_ren_shown s, bit down_ready[8], int now);
    int count = 0;
    int index = -1;
    bit gap = 0;
    pyr_ren_group g;
    for (int p = 0; p < cfg.width; p++) begin
      if (!s.valid[p]) gap = 1;
      else if (gap) error($sformatf("m_disp_valid has slot %0d above an empty slot", p));
      else count++;
    end

    // The oldest group must be shown once its thread is ready
    if (count == 0) begin
      if (pending.size() > 0 && pending[0].take_cycle <= now - 2 && down_ready[pending[0].thread])
        error($sformatf(
              "group %s not shown although m_disp_ready[%0d] is high",
              pending[0].describe(),
              pending[0].thread
              ));
      return null;
    end
    if (!down_ready[s.thread[0]])
      error($sformatf("m_disp_valid high for t%0d while its m_disp_ready is low", s.thread[0]));

    foreach (pending[i]) begin
      if (pending[i].thread == s.thread[0] && pending[i].first_rob() == s.rob[0]) begin
        index = i;
        break;
      end
    end
    if (index < 0) begin
      error($sformatf(
            "group shown for t%0d rob 0x%0h is not inside the engine (%0d groups inside)",
            s.thread[0],
            s.rob[0],
            pending.size()
            ));
      return null;
    end
    for (int i = 0; i < index; i++)
    error($sformatf("group %s passed by a younger group", pending[i].describe()));
    g = pending[index];
    if (now - g.take_cycle < 2)
      error($sformatf(
            "group %s shown %0d cycles after it was taken", g.describe(), now - g.take_cycle));
    if (count != g.uops.size())
      error($sformatf("group %s shown with %0d slots", g.describe(), count));

    foreach (g.uops[p]) begin
      pyr_ren_uop u = g.uops[p];
      if (p >= count) break;
      check_slot(s, p, u, now);
    end

    g.show_cycle = now;
    foreach (g.uops[p]) if (g.uops[p].dest_valid) pending_dests--;
    pending.delete(index);
    shown_groups++;
    shown_uops += longint'(g.uops.size());
    return g;
  endfunction

  local function void check_slot(pyr_ren_shown s, int p, pyr_ren_uop u, int now);
    string name = $sformatf("slot %0d (%s)", p, u.describe());
    if (s.thread[p] != u.thread) error($sformatf("%s shown with thread %0d", name, s.thread[p]));
    if (s.rob[p] != u.rob) error($sformatf("%s shown with ROB id 0x%0h", name, s.rob[p]));
    if (s.opcode[p] != u.opcode)
      error($sformatf("%s shown with opcode 0x%0h, offered 0x%0h", name, s.opcode[p], u.opcode));
    if (s.cls[p] != u.cls)
      error($sformatf("%s shown with class %0d, offered %0d", name, s.cls[p], u.cls));
    for (int k = 0; k < 2; k++) begin
      bit expect_ready = 0;
      int tag;
      if (s.src_valid[p][k] != u.src_valid[k])
        error($sformatf("%s shown with src%0d_valid %0d", name, k, s.src_valid[p][k]));
      if (!u.src_valid[k]) begin
        if (s.src_ready[p][k])
          error($sformatf("%s shows src%0d_ready for a missing source", name, k));
        continue;
      end
      if (u.src_producer[k] != null && !u.src_producer[k].shown)
        error($sformatf("%s shown before the producer of its src%0d", name, k));
      tag = tag_of(u.src_producer[k], u.thread, u.src_areg[k]);
      if (s.src_tag[p][k] != tag)
        error($sformatf(
              "%s src%0d tag %0d, expected %0d from %s",
              name,
              k,
              s.src_tag[p][k],
              tag,
              (u.src_producer[k] == null) ? "the reset map" : u.src_producer[k].describe()
              ));
      if (!u.src_in_group[k] && tag >= 0) expect_ready = last_write[tag] > taken_cycle[tag];

      // Count the cases at the edges of the rule
      if (expect_ready) ready_written++;
      if (expect_ready && last_write[tag] == now - 1) ready_edge++;
      if (tag >= 0 && last_write[tag] == taken_cycle[tag]) ready_taken_written++;
      if (u.src_in_group[k]) ready_in_group++;
      if (s.src_ready[p][k] != expect_ready)
        error($sformatf(
              "%s src%0d tag %0d ready %0d, expected %0d (taken in cycle %0d, last written in cycle %0d%s)",
              name,
              k,
              tag,
              s.src_ready[p][k],
              expect_ready,
              (tag >= 0) ? taken_cycle[tag] : -1,
              (tag >= 0) ? last_write[tag] : -1,
              u.src_in_group[k] ? ", producer in the same group" : ""
              ));
    end
    if (s.dest_valid[p] != u.dest_valid)
      error($sformatf("%s shown with dest_valid %0d", name, s.dest_valid[p]));
    u.shown = 1;
    u.show_cycle = now;
    if (!u.dest_valid) return;
    claim_tag(u, s.dest_tag[p], name);
    if (u.committed && u.dest_tag >= 0) tag_state[u.dest_tag] = COMMITTED;
  endfunction

  // A destination tag must have been free when its group was taken
  local function void claim_tag(pyr_ren_uop u, int tag, string name);
    if (tag < 0 || tag >= cfg.pregs) begin
      error($sformatf("%s destination tag %0d out of range", name, tag));
      return;
    end
    if (tag_state[tag] != FREE)
      error($sformatf("%s destination tag %0d is not free: it is %s", name, tag, where(tag)));
    else if (free_from[tag] > u.take_cycle)
      error($sformatf(
            "%s destination tag %0d taken in cycle %0d, but free only from cycle %0d",
            name,
            tag,
            u.take_cycle,
            free_from[tag]
            ));
    tag_state[tag] = IN_FLIGHT;
    tag_owner[tag] = u;
    taken_cycle[tag] = u.take_cycle;
    u.dest_tag = tag;
  endfunction

  local function void release_tag(int tag, int from, int certain, int thread = -1);
    if (tag < 0) return;
    tag_state[tag] = FREE;
    tag_owner[tag] = null;
    free_from[tag] = from;
    certain_from[tag] = certain;
    walk_thread[tag] = thread;
  endfunction

  function void write(int tag, int now);
    if (tag >= 0 && tag < cfg.pregs) last_write[tag] = now;
  endfunction

  // Commit the oldest micro-ops of a thread
  function void commit(int thread, int count, int now);
    for (int i = 0; i < count; i++) begin
      pyr_ren_uop u;
      if (log[thread].size() == 0) begin
        error($sformatf("commit of %0d micro-ops of t%0d, %0d in flight", count, thread, i));
        return;
      end
      u = log[thread].pop_front();
      if (!u.shown && !allow_unshown_commit)
        error($sformatf("%s committed before it was shown", u.describe()));
      u.committed = 1;
      u.commit_cycle = now;
      u.group.last_commit = now;
      last_cmt[thread] = u.rob;
      committed++;
      if (!u.dest_valid) continue;
      release_tag(tag_of(cmap[thread][u.dest_areg], thread, u.dest_areg), now + 2, now + 2);
      cmap[thread][u.dest_areg] = u;

      // The tag of a micro-op not yet shown enters the committed map at its show
      if (u.dest_tag < 0) continue;
      tag_state[u.dest_tag] = COMMITTED;
      tag_owner[u.dest_tag] = u;
    end
  endfunction

  // Whether a group's checkpoint is held in a cycle: 1 held, 0 released,
  // -1 open, because the model accepts a release one cycle late
  function int ckpt_state(pyr_ren_group g, int now);
    pyr_ren_uop first = g.uops[0];
    if (first.committed && first.commit_cycle < now) return (first.commit_cycle + 3 <= now) ? 0 : -1;
    if (first.removed && first.remove_cycle < now) return (first.remove_cycle + 2 <= now) ? 0 : -1;
    return 1;
  endfunction

  // Checkpoint due to a group taken with a request: 1 taken, 0 missed, -1 open
  function int ckpt_due(pyr_ren_group g);
    int held = 0;
    int open = 0;
    foreach (ckpt_groups[g.thread][i]) begin
      int state = ckpt_state(ckpt_groups[g.thread][i], g.take_cycle);
      if (state == 1) held++;
      else if (state < 0) open++;
    end
    if (held >= cfg.ckpts) return 0;
    if (held + open < cfg.ckpts) return 1;
    return -1;
  endfunction

  // Forget checkpointed groups that are gone from flight for two cycles
  local function void prune_ckpt_groups(int thread, int now);
    while (ckpt_groups[thread].size() > 0) begin
      pyr_ren_group g = ckpt_groups[thread][0];
      bit gone = 1;
      foreach (g.uops[i]) gone &= g.uops[i].removed || g.uops[i].committed;
      if (!gone || g.last_commit >= now - 1) break;
      void'(ckpt_groups[thread].pop_front());
    end
  endfunction

  // True when a flush of the thread naming rob is inside its window
  function bit flush_legal(int thread, int rob);
    int window = cfg.rob_distance(last_cmt[thread], cfg.rob_add(next_rob[thread], -1));
    return cfg.rob_distance(last_cmt[thread], rob) <= window;
  endfunction

  // Remove every micro-op younger than rob and start the recovery bounds
  function bit flush(int thread, int rob, int now);
    int lc = last_cmt[thread];
    int entries;
    int walk_entries;
    int redo;
    int finish;
    int held = 0;
    int tail = next_rob[thread];
    int end_rob = tail;
    bit in_flight_ckpt = 0;
    int limit = 1 << (cfg.rob_bits - 1);
    if (!flush_legal(thread, rob)) return 0;
    prune_ckpt_groups(thread, now);

    // Find the restore point, the newest checkpoint at or before rob + 1 or the committed map
    entries = cfg.rob_distance(lc, rob);
    foreach (log[thread][i]) begin
      pyr_ren_uop u = log[thread][i];
      int start_distance = cfg.rob_distance(lc, u.rob);
      if (u.slot != 0 || u.group.got_ckpt != 1) continue;
      if (start_distance > cfg.rob_distance(lc, cfg.rob_add(rob, 1))) continue;
      in_flight_ckpt = 1;
      if (cfg.rob_distance(cfg.rob_add(u.rob, -1), rob) < entries)
        entries = cfg.rob_distance(cfg.rob_add(u.rob, -1), rob);
    end

    // A checkpoint is released within two cycles after its group's first
    // micro-op commits, so without a checkpoint in flight the engine may
    // still restore from one released late, which is older than the
    // committed map
    if (!in_flight_ckpt) begin
      foreach (ckpt_groups[thread][i]) begin
        pyr_ren_group g = ckpt_groups[thread][i];
        int stale = cfg.rob_distance(cfg.rob_add(g.first_rob(), -1), rob);
        pyr_ren_uop first = g.uops[0];
        if (first.removed || !first.committed || first.commit_cycle + 3 <= now) continue;
        if (stale > entries && stale < limit) entries = stale;
      end
    end
    redo = (entries + cfg.width - 1) / cfg.width;

    // Walk length, extended to the end of a walk still under way
    if (now <= walk_until[thread] && cfg.rob_distance(
            rob, walk_end[thread]
        ) <= limit && cfg.rob_distance(
            rob, walk_end[thread]
        ) > cfg.rob_distance(
            rob, tail
        ))
      end_rob = walk_end[thread];
    walk_entries = cfg.rob_distance(rob, end_rob) - 1;
    if (walk_entries < 0) walk_entries = 0;
    if (walk_busy_until < now + 1) walk_busy_until = now + 1;
    walk_busy_until += (walk_entries + cfg.width - 1) / cfg.width;
    finish = walk_busy_until + 1;

    // A new walk of the thread also takes over what its last walk still holds
    foreach (tag_state[tag]) begin
      if (tag_state[tag] == FREE && walk_thread[tag] == thread && certain_from[tag] > now)
        certain_from[tag] = finish;
    end
    foreach (held_count[i])
    if (held_thread[i] == thread && held_until[i] > now) held_until[i] = finish;

    // Remove the younger micro-ops
    while (log[thread].size() > 0 && cfg.rob_distance(
        lc, log[thread][$].rob
    ) > cfg.rob_distance(
        lc, rob
    )) begin
      pyr_ren_uop u = log[thread].pop_back();
      u.removed = 1;
      u.remove_cycle = now;
      removed++;
      if (!u.dest_valid) continue;
      if (u.shown) release_tag(u.dest_tag, now + 3, finish, thread);
      else held++;
    end
    for (int i = pending.size() - 1; i >= 0; i--) begin
      if (pending[i].thread != thread) continue;
      foreach (pending[i].uops[j]) if (pending[i].uops[j].dest_valid) pending_dests--;
      pending[i].dropped = 1;
      pending.delete(i);
      dropped_groups++;
    end
    if (held > 0) begin
      held_count.push_back(held);
      held_until.push_back(finish);
      held_thread.push_back(thread);
    end

    // Rebuild the map from the committed map and the micro-ops left in flight
    foreach (map[thread][a]) map[thread][a] = cmap[thread][a];
    foreach (log[thread][i]) begin
      if (log[thread][i].dest_valid) map[thread][log[thread][i].dest_areg] = log[thread][i];
    end
    next_rob[thread] = cfg.rob_add(rob, 1);

    if (flush_cycle[thread] >= 0 && !risen[thread]) nested_flushes++;
    if (now > walk_until[thread] || episode_flush[thread] < 0) episode_flush[thread] = now;
    flush_cycle[thread] = now;
    bound_cycle[thread] = now + 2 + ((redo > 1) ? redo : 1);
    risen[thread] = 0;
    walk_end[thread] = end_rob;
    walk_until[thread] = (walk_busy_until > now + 1 + redo) ? walk_busy_until : now + 1 + redo;
    flushes++;
    if (trace)
      $display(
          "[trace] %0d flush t%0d rob 0x%0h: %0d redo entries, bound cycle %0d, walk of %0d entries ends by %0d",
          now,
          thread,
          rob,
          entries,
          bound_cycle[thread],
          walk_entries,
          walk_busy_until
      );
    return 1;
  endfunction

  // Every tag must be accounted for once the engine is idle
  function void final_check();
    int count[3];
    foreach (tag_state[tag]) count[tag_state[tag]]++;
    if (count[COMMITTED] != cfg.threads * cfg.aregs || count[IN_FLIGHT] != 0)
      error($sformatf(
            "model tags at the end: %0d committed, %0d in flight, %0d free",
            count[COMMITTED],
            count[IN_FLIGHT],
            count[FREE]
            ));
    if (pending.size() != 0) error($sformatf("%0d groups never shown", pending.size()));
  endfunction

  function void report();
    real per_cycle = (cycles > 0) ? real'(renamed) / real'(cycles) : 0.0;
    $display("[perf] %0d cycles, %0d renamed (%0.3f per cycle), %0d shown in %0d groups", cycles,
             renamed, per_cycle, shown_uops, shown_groups);
    $display("[perf] %0d committed, %0d removed, %0d dropped groups, %0d flushes (%0d nested)",
             committed, removed, dropped_groups, flushes, nested_flushes);
    $display("[perf] checkpoints %0d taken, %0d missed", ckpt_taken, ckpt_missed);
    $display(
        "[perf] sources shown ready %0d, of which %0d written in the cycle before, %0d written in their take cycle, %0d with a producer in the group",
        ready_written, ready_edge, ready_taken_written, ready_in_group);
    $display("[perf] %0d recoveries met their bound, the largest margin %0d cycles", bound_checks,
             worst_bound_margin);
  endfunction
endclass
