// A flush meeting a commit or an offered group of its thread in one cycle

class pyr_ren_test_flush_commit_rename extends pyr_ren_test_directed;
  function new(pyr_ren_env env);
    super.new(env);
  endfunction

  // Wait until every micro-op of a group has executed
  task wait_executed(pyr_ren_group g);
    foreach (g.uops[i]) while (!g.uops[i].executed) @(env.cycle_end);
    wait_cycles(1);
  endtask

  // Commit count micro-ops and flush at rob in the same cycle
  task commit_and_flush(int count, int rob, string what);
    int f = now() + 2;
    int bound;
    pyr_ren_group last;
    pyr_ren_commit_req done = commit_at(f, 0, count);
    void'(flush_at(f, 0, rob));
    wait_until(f);
    expect_that(done.done, $sformatf("%s: commit of %0d driven in the flush cycle", what, count));
    bound = recovery_bound(0, rob, f);
    phase($sformatf("%s: commit and flush in %0d, bound F + %0d", what, f, bound - f));
    last = offer_reads(0);
    expect_recovery(0, f, bound, what);
    wait_shown(last);
    settle();
  endtask

  virtual task body();
    pyr_ren_group first;
    pyr_ren_group second;
    pyr_ren_group third;
    pyr_ren_group dropped;
    pyr_ren_group next;
    int f;
    int bound;
    phase("boot thread 0");
    boot(0);
    auto_execute(1, 0, 2);

    // Restore from the committed map while this cycle's commit moves into it
    phase("commit of the oldest group, flush inside the next one");
    first = offer_writes(-1, 0, 0);
    second = offer_writes(-1, 0, 3);
    third = offer_writes(-1, 0, 6);
    wait_shown(third);
    wait_executed(first);
    commit_and_flush(cfg.width, second.uops[1].rob, "flush after a commit");

    phase("commit of a group and a flush naming its last micro-op");
    first = offer_writes(-1, 0, 5);
    second = offer_writes(-1, 0, 1);
    wait_shown(second);
    wait_executed(first);
    commit_and_flush(cfg.width, first.uops[cfg.width-1].rob, "flush at the micro-op committed");

    phase("partial commit, flush at the last committed micro-op");
    first = offer_writes(-1, 0, 9);
    second = offer_writes(-1, 0, 2);
    wait_shown(second);
    wait_executed(first);
    commit_and_flush(2, first.uops[1].rob, "flush at a partial commit");

    phase("commit, flush and a group of the flushed thread in one cycle");
    first = offer_writes(-1, 0, 4, cfg.width, 0);
    second = offer_writes(-1, 0, 8);
    wait_shown(second);
    wait_executed(first);
    f = now() + 2;
    void'(commit_at(f, 0, 1));
    void'(flush_at(f, 0, first.uops[0].rob));
    dropped = offer_at(f, 0, {op(0, -1, 1, 1), op(1, 2, 3)});
    wait_until(f + 1);
    bound = recovery_bound(0, first.uops[0].rob, f);
    expect_that(ready_in(f, 0), "thread 0 ready in the flush cycle, so the group is offered");
    expect_that(dropped.dropped && !dropped.taken, "group offered in the flush cycle dropped");
    expect_that(sample_at(f + 1).perf_renamed == 0, $sformatf(
                "perf_renamed %0d for the flush cycle", sample_at(f + 1).perf_renamed));
    expect_that(!sample_at(f + 1).perf_ckpt_miss, "no checkpoint miss for the dropped group");

    // Check ids and checkpoints of the next groups as if nothing was offered
    expect_recovery(0, f, bound, "flush with an offered group");
    next = offer_writes(-1, 0, 12, cfg.width, 0);
    void'(offer_reads(0));
    wait_shown(tracked[$]);
    expect_that(next.uops[0].rob == cfg.rob_add(first.uops[0].rob, 1), $sformatf(
                "next group starts at rob 0x%0h", next.uops[0].rob));
    expect_ckpt(next);
    for (int c = 0; c < cfg.ckpts; c++) void'(offer_writes(-1, 0, c, 1, 0));
    wait_shown(tracked[$]);
    wait_cycles(2);
    for (int i = tracked.size() - cfg.ckpts; i < tracked.size(); i++) expect_ckpt(tracked[i]);
    settle();
  endtask
endclass
