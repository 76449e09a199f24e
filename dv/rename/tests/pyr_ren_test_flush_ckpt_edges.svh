// Flushes at the edges of checkpointed groups and inside one without

class pyr_ren_test_flush_ckpt_edges extends pyr_ren_test_directed;
  function new(pyr_ren_env env);
    super.new(env);
  endfunction

  // Flush at rob, check the bound, then rename readers and writers of every register
  task flush_then_traffic(int rob, string what, int most = -1);
    int f;
    int bound;
    pyr_ren_group last;
    flush(0, rob);
    f = now();
    bound = recovery_bound(0, rob, f);
    phase($sformatf("%s: flush in %0d at rob 0x%0h, bound F + %0d", what, f, rob, bound - f));
    if (most >= 0)
      expect_that(bound - f <= most, $sformatf("%s: bound F + %0d within F + %0d", what,
                                               bound - f, most));
    void'(offer_reads(0));
    void'(offer_writes(-1, 0, 2));
    last = offer_reads(0);
    expect_recovery(0, f, bound, what);
    wait_shown(last);
    settle();
  endtask

  // Rename a plain group, the checkpointed group and a younger one
  task checkpointed(int ckpt_slot, output pyr_ren_group branch);
    pyr_ren_group younger;
    void'(offer_writes(-1, 0, 0));
    branch = offer_writes(-1, 0, 6, cfg.width, ckpt_slot);
    younger = offer_writes(-1, 0, 4);
    wait_shown(younger);
    expect_ckpt(branch);
  endtask

  virtual task body();
    pyr_ren_group branch;
    pyr_ren_group missed;
    pyr_ren_group plain;
    phase("boot thread 0");
    boot(0);
    auto_execute(1, 0, 3);

    phase("flush at the first slot of a checkpointed group");
    checkpointed(cfg.width - 1, branch);
    flush_then_traffic(branch.uops[0].rob, "first slot", 3);

    phase("flush at the last slot of a checkpointed group");
    checkpointed(0, branch);
    flush_then_traffic(branch.uops[cfg.width-1].rob, "last slot", 3);

    phase("flush at the slot before a checkpointed group");
    checkpointed(1, branch);
    flush_then_traffic(cfg.rob_add(branch.uops[0].rob, -1), "slot before", 3);

    // Take every checkpoint, so the next branch group is renamed without one
    phase("flush inside a group renamed without a checkpoint");
    for (int c = 0; c < cfg.ckpts; c++) void'(offer_writes(-1, 0, 3 * c, 1, 0));
    missed = offer_writes(-1, 0, 9, cfg.width, 0);
    plain = offer_writes(-1, 0, 13);
    wait_shown(plain);
    expect_ckpt(missed);
    flush_then_traffic(missed.uops[cfg.width/2].rob, "missed group");

    phase("flush inside a group that asked for no checkpoint");
    void'(offer_writes(-1, 0, 1, cfg.width, 2));
    plain = offer_writes(-1, 0, 11);
    void'(offer_writes(-1, 0, 17));
    wait_shown(tracked[$]);
    flush_then_traffic(plain.uops[cfg.width/2].rob, "plain group", 4);
  endtask
endclass
