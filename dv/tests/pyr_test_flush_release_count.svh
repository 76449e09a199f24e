// Flush of micro-ops in their read stage, and the entries they give back

class pyr_test_flush_release_count extends pyr_test_flush_base;
  int sources[$];

  function new(pyr_tb_env env);
    super.new(env);
  endfunction

  // One micro-op on every issue port, each reading a source of its own
  function void full_group(int thread, output pyr_uop group[$]);
    group = {};
    sources.shuffle();
    for (int slot = 0; slot < cfg.issue_width; slot++) begin
      int cls = port_class(slot);
      int source = sources[slot%sources.size()];
      if (cls == LOAD) group.push_back(make_load(thread, source, -1, ANY_BANK, 1));
      else group.push_back(make(thread, cls, source));
    end
  endfunction

  // Select a full group at s and flush it at s + 2, in its read stage
  task read_stage_flush(int round, ref int removed, ref int unkilled);
    pyr_uop group[$];
    int keep = (round % 3 == 2) ? $urandom_range(cfg.issue_width - 2) : -1;
    int select;
    int flush;
    int selected;
    int kills;
    full_group(0, group);
    dispatch_within(group, 8, $sformatf("round %0d, thread 0 ready again", round));
    select = now() + 1;
    flush  = select + 2;
    wait_until(flush - 1);
    if (keep < 0) flush_at(flush, 0, rob_before(group[0]));
    else flush_at(flush, 0, group[keep].rob);
    wait_until(select + 4);
    selected = events("selected", select, select);
    kills = events("kills", select, flush);
    if (selected == cfg.issue_width && kills == 0) unkilled++;
    foreach (group[i]) begin
      if (i <= keep)
        expect_that(issued_at(group[i], select + 3), $sformatf(
                    "round %0d: kept micro-op %s", round, where(group[i])));
      else if (issue_count(0, group[i].rob, select, select + 3) == 0) removed++;
      else fail($sformatf("round %0d: micro-op flushed in its read stage issued", round));
    end
  endtask

  // Fill the queue with blocked micro-ops and compare ready with the entries held
  task crowd_check();
    int threads[$];
    int cap = cfg.iq_thread_cap - cfg.issue_width;
    for (int t = 0; t < cfg.threads; t++) threads.push_back(t);
    gate_loads(threads);

    // Thread 0 up to its cap, then past it
    phase("thread 0 fills its share of the queue");
    while (thread_held[0] + cfg.issue_width <= cap) begin
      crowd({0}, cfg.issue_width, "thread 0 below its cap");
      wait_cycles(2);
    end
    expect_ready(0, 1, $sformatf("thread 0 holds %0d", thread_held[0]));
    crowd({0}, cfg.iq_thread_cap - thread_held[0], "thread 0 up to its cap");
    wait_cycles(2);
    expect_ready(0, 0, $sformatf("thread 0 holds %0d", thread_held[0]));

    // Other threads take the rest, one group past the ready limit
    phase("other threads fill the queue");
    for (int t = 1; t < cfg.threads; t++) begin
      while (thread_held[t] + cfg.issue_width <= cap &&
             cfg.iq_entries - queue_held >= cfg.issue_width) begin
        crowd({t}, cfg.issue_width, $sformatf("thread %0d fills the queue", t));
        wait_cycles(2);
      end
    end
    for (int t = 1; t < cfg.threads; t++)
      expect_ready(t, ready_allowed(t), $sformatf("thread %0d holds %0d", t, thread_held[t]));
    phase($sformatf("queue holds %0d of %0d entries", queue_held, cfg.iq_entries));
    wait_cycles(8);
    reached(queue_held > cfg.iq_entries - cfg.issue_width, $sformatf(
            "queue filled past the ready limit, %0d entries held", queue_held));
    release_gates(threads);
  endtask

  virtual task body();
    int rounds = 30;
    int removed = 0;
    int unkilled = 0;
    for (int a = 0; a < source_regs; a++) sources.push_back(tag_of(0, a));

    // Read-stage flushes, far more micro-ops than the thread may hold
    phase($sformatf("%0d full groups of thread 0 flushed in their read stage", rounds));
    for (int round = 0; round < rounds; round++) read_stage_flush(round, removed, unkilled);
    settle("flush_release_count");
    reached(unkilled > rounds / 2, $sformatf(
            "%0d of %0d rounds selected a whole group and killed nothing", unkilled, rounds));
    expect_that(removed > 2 * cfg.iq_entries, $sformatf(
                "%0d micro-ops flushed in their read stage never issued", removed));
    for (int t = 0; t < cfg.threads; t++) expect_ready(t, 1, "empty queue after the flushes");

    // The counts must still allow a full queue and no more
    crowd_check();
    for (int t = 0; t < cfg.threads; t++) expect_ready(t, 1, "empty queue at the end");
  endtask
endclass
