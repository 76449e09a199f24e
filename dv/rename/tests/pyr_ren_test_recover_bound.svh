// Recovery time after flushes with and without a usable checkpoint

class pyr_ren_test_recover_bound extends pyr_ren_test_directed;
  function new(pyr_ren_env env);
    super.new(env);
  endfunction

  // Flush now at rob, check the bound and read every register again
  task flush_and_check(int rob, string what, int most = -1);
    int f;
    int bound;
    pyr_ren_group reader;
    flush(0, rob);
    f = now();
    bound = recovery_bound(0, rob, f);
    phase($sformatf("%s: flush in %0d at rob 0x%0h, %0d entries to redo, bound F + %0d", what,
                    f, rob, redo_entries(0, rob, f), bound - f));
    if (most >= 0)
      expect_that(bound - f <= most, $sformatf("%s: bound F + %0d within F + %0d", what,
                                               bound - f, most));
    reader = offer_reads(0);
    expect_recovery(0, f, bound, what);
    wait_shown(reader);
  endtask

  virtual task body();
    pyr_ren_group groups[$];
    pyr_ren_group branch;
    pyr_ren_group missed;
    int in_flight = cfg.in_flight_limit() - cfg.width;
    int deep;
    int plain;
    int f1;
    int f2;
    int r1;
    int r2;
    int bound;
    phase("boot thread 0");
    boot(0);
    auto_execute(1, 0, 3);

    // Size the long redo within the log and the free list
    deep = in_flight;
    if (cfg.free_depth() - 2 * cfg.width < deep) deep = cfg.free_depth() - 2 * cfg.width;
    deep = deep / cfg.width - 1;

    // Flush inside a group that took a checkpoint, ready by F + 3
    phase("flush at a checkpointed group");
    void'(offer_writes(-1, 0, 0));
    branch = offer_writes(-1, 0, 5, cfg.width, cfg.width / 2);
    void'(offer_writes(-1, 0, 10));
    groups.push_back(offer_writes(-1, 0, 15));
    wait_shown(groups[$]);
    expect_ckpt(branch);
    flush_and_check(branch.uops[cfg.width-1].rob, "at the last slot of a checkpointed group", 3);
    settle();

    // Take every checkpoint with one-slot branches, then miss one
    phase($sformatf("take all %0d checkpoints, then miss one", cfg.ckpts));
    groups.delete();
    for (int c = 0; c < cfg.ckpts; c++) groups.push_back(offer_writes(-1, 0, c, 1, 0));
    plain = (in_flight - cfg.ckpts) / cfg.width - 2;
    if (plain > 3) plain = 3;
    for (int n = 0; n < plain; n++) void'(offer_writes(-1, 0, 7 * n + 1));
    missed = offer_writes(-1, 0, 20, cfg.width, 1);
    void'(offer_writes(-1, 0, 3));
    wait_shown(missed);
    wait_cycles(2);
    foreach (groups[i]) expect_ckpt(groups[i]);
    expect_ckpt(missed);
    flush_and_check(missed.uops[cfg.width-1].rob, "at a group that missed a checkpoint");
    settle();

    // Flush with no checkpoint, so the redo starts at the committed map
    phase("flush far from the committed map");
    groups.delete();
    for (int n = 0; n < deep; n++) groups.push_back(offer_writes(-1, 0, 5 * n));
    wait_shown(groups[$]);
    wait_cycles(1);
    flush_and_check(groups[groups.size()-2].uops[1].rob, "without a checkpoint");
    settle();

    // Flush again, older, two cycles into a long redo
    phase("nested flush during recovery");
    groups.delete();
    for (int n = 0; n < deep; n++) groups.push_back(offer_writes(-1, 0, 3 * n));
    wait_shown(groups[$]);
    wait_cycles(1);
    r1 = groups[groups.size()-2].uops[0].rob;
    r2 = groups[1].uops[cfg.width-1].rob;
    flush(0, r1);
    f1 = now();
    bound = recovery_bound(0, r1, f1);
    void'(flush_at(f1 + 2, 0, r2));
    wait_until(f1 + 2);
    f2 = now();
    phase($sformatf("flushes in %0d (bound F + %0d) and %0d", f1, bound - f1, f2));
    expect_that(bound > f2, "the second flush falls inside the first recovery");
    bound = recovery_bound(0, r2, f2);
    void'(offer_reads(0));
    expect_recovery(0, f2, bound, "nested flush");
    for (int c = f1 + 1; c <= f2; c++)
      if (ready_in(c, 0)) fail($sformatf("s_ren_ready[0] high in cycle %0d between flushes", c));
    settle();
  endtask
endclass
