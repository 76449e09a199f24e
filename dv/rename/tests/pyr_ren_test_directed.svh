// Directed test base: scripted front end, execution, commit, flush and downstream

class pyr_ren_test_directed extends pyr_ren_test_base;
  function new(pyr_ren_env env);
    super.new(env);
  endfunction

  virtual task body();
  endtask

  // Every model waits for the script; samples are kept by cycle
  virtual task run();
    traffic(0);
    random_flushes(0);
    env.down.mode = env.down.ALWAYS;
    env.keep_samples = 1;
    body();
    phase($sformatf("scenario done, %0d errors so far", env.error_count()));
  endtask

  // Micro-op from architectural registers, -1 for none
  function pyr_ren_uop op(int src0 = -1, int src1 = -1, int dest = -1, bit ckpt = 0,
                          int opcode = -1, int cls = 0);
    pyr_ren_uop u = env.front.new_uop(0);
    u.cls = cls;
    if (opcode >= 0) u.opcode = opcode;
    u.src_valid[0] = src0 >= 0;
    u.src_areg[0] = src0;
    u.src_valid[1] = src1 >= 0;
    u.src_areg[1] = src1;
    u.dest_valid = dest >= 0;
    u.dest_areg = dest;
    u.ckpt = ckpt;
    return u;
  endfunction

  // Offer a group at an exact cycle, or at -1 in the first cycle its thread is ready
  function pyr_ren_group offer_at(int cycle, int thread, pyr_ren_uop uops[$]);
    pyr_ren_group g = new();
    g.thread   = thread;
    g.at_cycle = cycle;
    foreach (uops[i]) begin
      uops[i].thread = thread;
      g.uops.push_back(uops[i]);
    end
    env.front.requests.push_back(g);
    tracked.push_back(g);
    return g;
  endfunction

  // Offer and wait until the group is offered; return it
  task offer(int thread, pyr_ren_uop uops[$], output pyr_ren_group g, input int cycle = -1);
    g = offer_at(cycle, thread, uops);
    while (!g.done) @(env.cycle_end);
  endtask

  // Write every register of a thread, then commit the writes
  task boot(int thread);
    int a = 0;
    env.exec.enabled = 1;
    env.rob.enabled  = 1;
    while (a < cfg.aregs) begin
      pyr_ren_uop   uops[$];
      pyr_ren_group g;
      for (int i = 0; i < cfg.width && a < cfg.aregs; i++) uops.push_back(op(-1, -1, a++));
      offer(thread, uops, g);
    end
    wait_idle();
    env.exec.enabled = 0;
    env.rob.enabled  = 0;
  endtask

  // Execution: write a micro-op's tag at a cycle, or any tag on a lane
  function void execute_at(pyr_ren_uop u, int cycle);
    u.exec_due = cycle;
  endfunction

  function void write_at(int cycle, int tag, int lane = -1);
    pyr_ren_write_req request = new();
    request.at_cycle = cycle;
    request.tag = tag;
    request.lane = lane;
    env.exec.writes.push_back(request);
  endfunction

  function void auto_execute(bit enabled, int delay_min = 0, int delay_max = 5);
    env.exec.enabled = enabled;
    env.exec.delay_min = delay_min;
    env.exec.delay_max = delay_max;
    env.exec.long_percent = 0;
  endfunction

  // Commit count micro-ops at a cycle, or at -1 once they can commit
  function pyr_ren_commit_req commit_at(int cycle, int thread, int count);
    pyr_ren_commit_req request = new();
    request.at_cycle = cycle;
    request.thread = thread;
    request.count = count;
    env.rob.requests.push_back(request);
    return request;
  endfunction

  function void auto_commit(bit enabled, int percent = 100);
    env.rob.enabled = enabled;
    env.rob.commit_percent = percent;
  endfunction

  // Flush at a cycle, or at -1 in the next cycle
  function pyr_ren_flush_req flush_at(int cycle, int thread, int rob);
    pyr_ren_flush_req request = new();
    request.at_cycle = cycle;
    request.thread = thread;
    request.rob = rob;
    env.flusher.requests.push_back(request);
    return request;
  endfunction

  task flush(int thread, int rob);
    pyr_ren_flush_req request = flush_at(-1, thread, rob);
    while (!request.done) @(env.cycle_end);
  endtask

  // Downstream: force a thread's m_disp_ready, -1 to follow the mode
  function void down_force(int thread, int value);
    env.down.forced[thread] = value;
  endfunction

  function void down_low(int thread, int from, int to);
    env.down.low_from[thread] = from;
    env.down.low_to[thread]   = to;
  endfunction

  // Queries on the kept samples
  function bit ready_in(int cycle, int thread);
    if (!env.samples.exists(cycle)) return 0;
    return env.samples[cycle].ready[thread];
  endfunction

  function pyr_ren_sample sample_at(int cycle);
    if (!env.samples.exists(cycle)) return null;
    return env.samples[cycle];
  endfunction

  function int ready_rise(int thread, int from);
    for (int c = from; c <= env.cycle; c++) if (ready_in(c, thread)) return c;
    return -1;
  endfunction

  task wait_shown(pyr_ren_group g, int limit = 200);
    int start = env.cycle;
    while (g.show_cycle < 0 && !g.dropped && env.cycle - start < limit) @(env.cycle_end);
  endtask

  task wait_idle();
    env.wait_idle();
  endtask

  function void expect_that(bit condition, string text);
    if (condition) $display("[test] cycle %0d: ok: %s", env.cycle, text);
    else fail(text);
  endfunction

  // Recovery helpers
  pyr_ren_group tracked[$];

  // Offer a group writing registers from base upwards, each slot reading the
  // one below. The slot at ckpt_slot is a branch that writes nothing.
  function pyr_ren_group offer_writes(int cycle, int thread, int base, int size = -1,
                                      int ckpt_slot = -1);
    pyr_ren_uop uops[$];
    if (size < 0) size = cfg.width;
    for (int i = 0; i < size; i++) begin
      int dest = (base + i) % cfg.aregs;
      int below = (base + i + cfg.aregs - 1) % cfg.aregs;
      int far = (base + i + cfg.aregs / 2) % cfg.aregs;
      if (i == ckpt_slot) uops.push_back(op(below, -1, -1, 1));
      else uops.push_back(op(below, far, dest));
    end
    return offer_at(cycle, thread, uops);
  endfunction

  // Offer groups reading every register of a thread, two a slot, and return the last
  function pyr_ren_group offer_reads(int thread);
    pyr_ren_group g;
    for (int a = 0; a < cfg.aregs; a += 2 * cfg.width) begin
      pyr_ren_uop uops[$];
      for (int i = 0; i < cfg.width && a + 2 * i < cfg.aregs; i++)
        uops.push_back(op(a + 2 * i, (a + 2 * i + 1) % cfg.aregs));
      g = offer_at(-1, thread, uops);
    end
    return g;
  endfunction

  // Commit everything, wait for every walk to end and let checkpoints go
  task settle();
    auto_commit(1);
    wait_idle();
    auto_commit(0);
    wait_cycles(4);
  endtask

  // Whether a group's checkpoint is held at a cycle: 1 held, 0 released, -1
  // open, because the test accepts a release one cycle late
  local function int ckpt_held(pyr_ren_group g, int cycle);
    pyr_ren_uop first = g.uops[0];
    if (first.committed && first.commit_cycle < cycle)
      return (first.commit_cycle + 3 <= cycle) ? 0 : -1;
    if (first.removed && first.remove_cycle < cycle)
      return (first.remove_cycle + 2 <= cycle) ? 0 : -1;
    return 1;
  endfunction

  // Checkpoint each tracked group should hold by the interface: 1 taken,
  // 0 missed or not asked for, -1 open
  function int ckpt_due(pyr_ren_group g);
    int due[$];
    foreach (tracked[i]) begin
      pyr_ren_group h = tracked[i];
      int held = 0;
      int maybe = 0;
      due.push_back(0);
      if (!h.taken || !h.ckpt_req) begin
        if (h == g) break;
        continue;
      end
      for (int j = 0; j < i; j++) begin
        int state;
        if (tracked[j].thread != h.thread || due[j] == 0) continue;
        state = ckpt_held(tracked[j], h.take_cycle);
        if (state == 1 && due[j] == 1) held++;
        else if (state != 0) maybe++;
      end
      if (held >= cfg.ckpts) due[i] = 0;
      else if (held + maybe < cfg.ckpts) due[i] = 1;
      else due[i] = -1;
      if (h == g) return due[i];
    end
    return 0;
  endfunction

  function void expect_ckpt(pyr_ren_group g);
    int due = ckpt_due(g);
    expect_that(due >= 0 && g.got_ckpt == due, $sformatf(
                "group %s: checkpoint due %0d, taken %0d", g.describe(), due, g.got_ckpt));
  endfunction

  // Log entries redone after a flush in cycle flush_cycle, from the newest
  // checkpoint due at or before rob + 1, or from the committed map
  function int redo_entries(int thread, int rob, int flush_cycle);
    int last = env.model.last_cmt[thread];
    int entries = cfg.rob_distance(last, rob);
    int reach = cfg.rob_distance(last, cfg.rob_add(rob, 1));
    foreach (tracked[i]) begin
      pyr_ren_group g = tracked[i];
      pyr_ren_uop first;
      int due;
      if (g.thread != thread || !g.taken || !g.ckpt_req) continue;
      first = g.uops[0];
      if (first.committed || (first.removed && first.remove_cycle < flush_cycle)) continue;
      if (cfg.rob_distance(last, first.rob) > reach) continue;
      due = ckpt_due(g);
      if (due < 0) fail($sformatf("checkpoint of group %s is open at a flush", g.describe()));
      if (due != 1) continue;
      if (cfg.rob_distance(cfg.rob_add(first.rob, -1), rob) < entries)
        entries = cfg.rob_distance(cfg.rob_add(first.rob, -1), rob);
    end
    return entries;
  endfunction

  // Last cycle in which the thread may still be low after the flush
  function int recovery_bound(int thread, int rob, int flush_cycle);
    int k = (redo_entries(thread, rob, flush_cycle) + cfg.width - 1) / cfg.width;
    return flush_cycle + 2 + ((k > 1) ? k : 1);
  endfunction

  // Wait for the bound, then check the ready bit from F + 1 to it
  task expect_recovery(int thread, int flush_cycle, int bound, string what);
    int rise;
    wait_until(bound);
    rise = ready_rise(thread, flush_cycle + 1);
    expect_that(!ready_in(flush_cycle + 1, thread), $sformatf(
                "%s: s_ren_ready[%0d] low in F + 1", what, thread));
    expect_that(rise > flush_cycle + 1 && rise <= bound, $sformatf(
                "%s: s_ren_ready[%0d] high again in F + %0d, bound F + %0d",
                what,
                thread,
                rise - flush_cycle,
                bound - flush_cycle
                ));
  endtask

  // Dispatch fields of each shown group, by show cycle
  pyr_ren_shown shown_log[int];
  bit keeping_shown;

  function pyr_ren_shown copy_shown(pyr_ren_shown s);
    pyr_ren_shown c = new();
    c.valid = s.valid;
    c.thread = s.thread;
    c.rob = s.rob;
    c.opcode = s.opcode;
    c.cls = s.cls;
    c.src_valid = s.src_valid;
    c.src_tag = s.src_tag;
    c.src_ready = s.src_ready;
    c.dest_valid = s.dest_valid;
    c.dest_tag = s.dest_tag;
    return c;
  endfunction

  task keep_shown();
    if (keeping_shown) return;
    keeping_shown = 1;
    fork
      forever begin
        @(env.cycle_end);
        if (env.shown_group != null) shown_log[env.cycle] = copy_shown(env.shown);
      end
    join_none
  endtask

  // The recorder may not have run yet in the cycle of the show itself
  function pyr_ren_shown shown_of(pyr_ren_group g);
    if (g.show_cycle < 0) return null;
    if (shown_log.exists(g.show_cycle)) return shown_log[g.show_cycle];
    if (g.show_cycle == env.cycle) return copy_shown(env.shown);
    return null;
  endfunction

  // Writer of each register of a thread, null for the reset map
  function void map_before(int thread, output pyr_ren_uop writers[]);
    writers = new[cfg.aregs];
    foreach (writers[a]) writers[a] = env.model.map[thread][a];
  endfunction

  function int writer_tag(pyr_ren_uop writer, int thread, int areg);
    if (writer == null) return cfg.reset_tag(thread, areg);
    return writer.dest_tag;
  endfunction

  // Check each shown source tag against the nearest earlier slot or the map
  // held before the group. A producer in the group gives a low ready bit.
  function void expect_sources(pyr_ren_group g, pyr_ren_uop writers[], string what);
    pyr_ren_shown seen = shown_of(g);
    if (seen == null) begin
      fail($sformatf("%s: group %s was not shown", what, g.describe()));
      return;
    end
    foreach (g.uops[i]) begin
      for (int s = 0; s < 2; s++) begin
        int areg = g.uops[i].src_areg[s];
        int from = -1;
        int tag;
        if (!g.uops[i].src_valid[s]) continue;
        for (int j = i - 1; j >= 0 && from < 0; j--)
          if (g.uops[j].dest_valid && g.uops[j].dest_areg == areg) from = j;
        tag = (from >= 0) ? g.uops[from].dest_tag : writer_tag(writers[areg], g.thread, areg);
        expect_that(seen.src_tag[i][s] == tag, $sformatf(
                    "%s: slot %0d src%0d (r%0d) tag %0d, expected %0d",
                    what, i, s, areg, seen.src_tag[i][s], tag));
        if (from >= 0)
          expect_that(!seen.src_ready[i][s], $sformatf(
                      "%s: slot %0d src%0d ready low, producer in slot %0d", what, i, s, from));
      end
    end
  endfunction

  // Take a group back from the front end if it was not offered yet
  function void withdraw(pyr_ren_group g);
    foreach (env.front.requests[i]) begin
      if (env.front.requests[i] == g) begin
        env.front.requests.delete(i);
        return;
      end
    end
  endfunction

  // Offer full destination-only groups to ready threads in turn until no
  // thread has been ready for quiet cycles, and return the groups taken
  task fill_groups(output pyr_ren_group taken[$], input int quiet = 20);
    int idle = 0;
    int turn = 0;
    taken.delete();
    while (idle < quiet) begin
      int thread = -1;
      pyr_ren_uop uops[$];
      pyr_ren_group g;
      for (int k = 0; k < cfg.threads; k++) begin
        int t = (turn + k) % cfg.threads;
        if (env.sample.ready[t]) begin
          thread = t;
          break;
        end
      end
      if (thread < 0) begin
        idle++;
        wait_cycles(1);
        continue;
      end

      // Ready now says nothing of the next cycle, so give up after a few
      idle = 0;
      turn = thread + 1;
      for (int i = 0; i < cfg.width; i++) uops.push_back(op(-1, -1, i % cfg.aregs));
      g = offer_at(-1, thread, uops);
      repeat (4) if (!g.done) @(env.cycle_end);
      if (!g.done) withdraw(g);
      if (g.taken) taken.push_back(g);
    end
  endtask

  // Destination tags of groups, once each is shown
  task group_tags(pyr_ren_group groups[$], output int tags[$]);
    tags.delete();
    foreach (groups[i]) begin
      wait_shown(groups[i]);
      foreach (groups[i].uops[j]) begin
        if (groups[i].uops[j].dest_valid) tags.push_back(groups[i].uops[j].dest_tag);
      end
    end
  endtask

  // Tags a fill from an idle engine can take in whole groups, limited by the
  // free list or by the log room of every thread
  function int fill_expected();
    int per_thread = (cfg.in_flight_limit() / cfg.width) * cfg.width;
    int by_logs = cfg.threads * per_thread;
    int by_tags = (cfg.free_depth() / cfg.width) * cfg.width;
    return (by_logs < by_tags) ? by_logs : by_tags;
  endfunction

  // Fail unless the protocol checker was told to expect each rule broken
  function void require_expected(string rules[$]);
    string list = "";
    string names[$];
    int start = 0;
    void'($value$plusargs("ren_expect=%s", list));
    for (int i = 0; i <= list.len(); i++) begin
      if (i == list.len() || list[i] == ",") begin
        names.push_back(list.substr(start, i - 1));
        start = i + 1;
      end
    end
    foreach (rules[r]) begin
      bit found = 0;
      foreach (names[n]) found |= names[n] == rules[r];
      if (!found) fail($sformatf("the protocol checker does not expect %s, run with +ren_expect=%s",
                                 rules[r], join_names(rules)));
    end
  endfunction

  function string join_names(string names[$]);
    string text = "";
    foreach (names[i]) text = (i == 0) ? names[i] : {text, ",", names[i]};
    return text;
  endfunction
endclass

// A mispredict at a checkpointed branch; the thread takes a group again in F + 3
class pyr_ren_test_ckpt_retake extends pyr_ren_test_directed;
  function new(pyr_ren_env env);
    super.new(env);
  endfunction

  virtual task body();
    pyr_ren_group branch;
    pyr_ren_group younger;
    pyr_ren_group after;
    pyr_ren_group second;
    pyr_ren_uop reader;
    int flush_cycle;
    int write_cycle;
    phase("boot thread 0");
    boot(0);

    // A branch with a checkpoint, then a younger group
    offer(0, {op(1, -1, 2), op(2, -1, -1, 1)}, branch);
    offer(0, {op(2, 3, 4), op(4, -1, 5)}, younger);
    wait_shown(younger);
    expect_that(branch.got_ckpt == 1, "the branch group took a checkpoint");

    // Mispredict at the branch, then rename from its id again
    flush_cycle = now() + 1;
    flush(0, branch.uops[1].rob);
    reader = op(2, -1, 6);
    offer(0, {reader}, after);
    expect_that(after.take_cycle == flush_cycle + 3, $sformatf(
                "group taken in cycle %0d after a flush in %0d", after.take_cycle, flush_cycle));
    expect_that(reader.rob == cfg.rob_add(branch.uops[1].rob, 1), "ROB id follows the branch");
    wait_shown(after);

    // Hold the reader in the queue while its source is written, then show it
    down_force(0, 0);
    offer(0, {op(2, -1, 7)}, second);
    write_cycle = now() + 2;
    write_at(write_cycle, branch.uops[0].dest_tag);
    wait_until(write_cycle);
    down_force(0, -1);
    wait_shown(second);
    expect_that(second.show_cycle == write_cycle + 1, $sformatf(
                "reader held in the queue shown in cycle %0d after a write in %0d",
                second.show_cycle,
                write_cycle
                ));
    auto_execute(1);
    auto_commit(1);
    wait_idle();
  endtask
endclass
