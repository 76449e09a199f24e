// Flush test helpers

class pyr_test_flush_base extends pyr_test_directed;
  // Queue entries held at the start of the current cycle, as seen at the ports
  pyr_uop tracked[$];
  int removed_at[int unsigned];
  int queue_held;
  int thread_held[8];
  int held_at[int];
  int overfull_reports;

  // Gate loads that miss and hold their dependents in the queue
  pyr_uop gates[8];

  function new(pyr_tb_env env);
    super.new(env);
  endfunction

  virtual task run();
    fork
      occupancy_monitor();
    join_none
    super.run();
  endtask

  // Queue occupancy
  //
  // An entry is held from the cycle after dispatch until the micro-op reaches
  // its issue port (its read stage has ended) or the cycle after a flush
  // removes it. Killed micro-ops keep their entries. Dispatch ready in a cycle
  // is registered, so it must agree with the entries held at the start of that
  // cycle.
  local task occupancy_monitor();
    forever begin
      @(env.cycle_end);
      count_held();
      check_ready();
    end
  endtask

  local function void count_held();
    int cycle = env.cycle;
    pyr_uop keep[$];

    // Take this cycle's dispatches
    foreach (env.rename.rob_list[t]) begin
      foreach (env.rename.rob_list[t][i]) begin
        if (env.rename.rob_list[t][i].dispatch_cycle == cycle)
          tracked.push_back(env.rename.rob_list[t][i]);
      end
    end

    // Count the entries held at the start of this cycle
    queue_held = 0;
    foreach (thread_held[t]) thread_held[t] = 0;
    foreach (tracked[i]) begin
      pyr_uop u = tracked[i];
      if (u.removed && !removed_at.exists(u.id)) removed_at[u.id] = cycle;
      if (u.dispatch_cycle >= cycle) begin
        keep.push_back(u);
        continue;
      end
      if (u.issued && u.issue_cycle <= cycle) continue;
      if (removed_at.exists(u.id) && removed_at[u.id] < cycle) continue;
      keep.push_back(u);
      queue_held++;
      thread_held[u.thread]++;
    end
    tracked = keep;
    held_at[cycle] = queue_held;
  endfunction

  local function void check_ready();
    int free = cfg.iq_entries - queue_held;
    if (env.rst_now || env.after_reset == 1) return;
    if (free < 0)
      report_overfull($sformatf(
                      "queue took %0d micro-ops into %0d entries", queue_held, cfg.iq_entries));
    for (int t = 0; t < cfg.threads; t++) begin
      if (env.ready[t] && !ready_allowed(t))
        report_overfull($sformatf(
                        "s_disp_ready[%0d] high with %0d free entries and %0d held by the thread",
                        t,
                        free,
                        thread_held[t]
                        ));
    end
  endfunction

  // Report the first few only, as one fault repeats every cycle
  local function void report_overfull(string text);
    if (overfull_reports++ < 4) fail(text);
  endfunction

  // Ready a thread may show: W free entries and room under its cap
  function bit ready_allowed(int thread);
    return cfg.iq_entries - queue_held >= cfg.issue_width &&
        thread_held[thread] <= cfg.iq_thread_cap - cfg.issue_width;
  endfunction

  // Wait a few cycles for a thread's ready bit to agree with the entries held
  task expect_ready(int thread, bit high, string what, int limit = 3);
    int start = now();
    while (env.ready[thread] != high && now() - start < limit) wait_cycles(1);
    expect_that(env.ready[thread] == high, $sformatf(
                "%s: s_disp_ready[%0d] %s with %0d free entries and %0d held by the thread",
                what,
                thread,
                choose(
                    env.ready[thread], "high", "low"
                ),
                cfg.iq_entries - queue_held,
                thread_held[thread]
                ));
  endtask

  // Dispatch a group when its threads are ready, failing after a limit
  task dispatch_within(pyr_uop group[$], int limit, string what);
    pyr_dispatch_group request = new();
    int start = now();
    request.uops = group;
    env.groups.push_back(request);
    while (!request.done && now() - start <= limit) wait_cycles(1);
    if (request.done) return;
    dump_outstanding();
    env.fail_now($sformatf(
                 "%s: group not dispatched within %0d cycles, ready %0b, %0d entries held",
                 what,
                 limit,
                 ready_bits(),
                 queue_held
                 ));
  endtask

  function int ready_bits();
    int bits = 0;
    for (int t = 0; t < cfg.threads; t++) bits |= int'(env.ready[t]) << t;
    return bits;
  endfunction

  // Wait until each micro-op has completed or been removed
  task wait_done(pyr_uop uops[$], string what, int limit = 400);
    int start = now();
    forever begin
      bit open = 0;
      foreach (uops[i]) open |= !uops[i].completed && !uops[i].removed;
      if (!open) break;
      if (now() - start > limit) begin
        dump_outstanding();
        env.fail_now($sformatf("%s: hang, micro-ops open after %0d cycles", what, limit));
        return;
      end
      wait_cycles(1);
    end
    wait_cycles(cfg.lat_max() + 8);
  endtask

  // Completions of one thread and ROB id in a window
  function int completion_count(int thread, int rob, int from, int to);
    int count = 0;
    foreach (completion_log[i]) begin
      if (completion_log[i].cycle >= from && completion_log[i].cycle <= to &&
          completion_log[i].thread == thread && completion_log[i].rob == rob)
        count++;
    end
    return count;
  endfunction

  // Issues on one port in a window
  function int port_issues(int port, int from, int to);
    int count = 0;
    foreach (issue_log[i]) begin
      if (issue_log[i].cycle >= from && issue_log[i].cycle <= to && issue_log[i].index == port)
        count++;
    end
    return count;
  endfunction

  // One of two words, without the padding a conditional gives string literals
  function string choose(bit condition, string yes, string no);
    if (condition) return yes;
    return no;
  endfunction

  // ROB id a flush names to remove a micro-op and everything younger
  function int rob_before(pyr_uop u);
    return cfg.rob_previous(u.rob);
  endfunction

  // Micro-ops that wait in the queue
  //
  // Each gated thread dispatches a load that misses with a fill far in the
  // future. Its dependents sit in the queue until release_gates() flushes them.
  task gate_loads(int threads[$], int fill_delay = 3000);
    pyr_uop group[$];
    int select;
    foreach (threads[i]) begin
      gates[threads[i]] = make_load(threads[i], -1, -1, ANY_BANK, 0, fill_delay);
      group.push_back(gates[threads[i]]);
    end
    phase($sformatf("%0d gate loads miss, their fills held back", group.size()));
    dispatch(group);
    select = now() + 1;
    wait_until(select + 3 + cfg.lat_load);
    foreach (group[i])
      reached(group[i].issued && group[i].load_hit == 0, $sformatf("gate load %s", where(group[i])
              ));
  endtask

  function pyr_uop blocked(int thread);
    return uop_tags(thread, ALU, gates[thread].dest_tag);
  endfunction

  // Dispatch a number of blocked micro-ops, a full group at a time
  task crowd(int threads[$], int count, string what);
    int turn = 0;
    while (count > 0) begin
      pyr_uop group[$];
      int size = (count > cfg.issue_width) ? cfg.issue_width : count;
      for (int i = 0; i < size; i++) begin
        group.push_back(blocked(threads[turn%threads.size()]));
        turn++;
      end
      dispatch_within(group, 20, what);
      count -= size;
    end
  endtask

  // Flush every gated thread behind its gate load, then let the rest finish
  task release_gates(int threads[$]);
    phase("flushing the gate loads and their dependents");
    foreach (threads[i]) flush_at(-1, threads[i], rob_before(gates[threads[i]]));
    settle("release_gates");
  endtask
endclass
