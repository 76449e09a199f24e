// A second flush during the release walk of the first

class pyr_ren_test_flush_nested extends pyr_ren_test_directed;
  function new(pyr_ren_env env);
    super.new(env);
  endfunction

  // Fill the thread's log, thirteen groups at most
  task fill(output pyr_ren_group groups[$], input int ckpt_slot = -1);
    int count = cfg.in_flight_limit() - cfg.width;
    if (cfg.free_depth() - 2 * cfg.width < count) count = cfg.free_depth() - 2 * cfg.width;
    count = count / cfg.width - 1;
    if (count > 13) count = 13;
    groups.delete();
    for (int n = 0; n < count; n++)
      groups.push_back(offer_writes(-1, 0, 5 * n, cfg.width, (n == 0) ? ckpt_slot : -1));
    wait_shown(groups[$]);
  endtask

  // Check that the first walk still runs in the cycle of the second flush
  function void expect_walking(int first, int second, int removed, string what);
    int shortest = first + 1 + (removed + 2 * cfg.width - 1) / (2 * cfg.width);
    expect_that(second <= shortest, $sformatf(
                "%s: second flush in F + %0d, first walk of %0d entries runs to F + %0d at least",
                what,
                second - first,
                removed,
                shortest - first
                ));
    expect_that(sample_at(second + 1).perf_walk[0], $sformatf(
                "%s: perf_walk[0] reports the walk in the second flush cycle", what));
  endfunction

  // Rename every register again, then fill the engine so that every released tag is given again
  task check_tags(string what);
    pyr_ren_group last = offer_reads(0);
    wait_shown(last);
    phase($sformatf("%s: fill the engine to reuse the released tags", what));
    env.fill_check();
    wait_idle();
    settle();
  endtask

  virtual task body();
    pyr_ren_group groups[$];
    pyr_ren_group renamed[$];
    int f1;
    int f2;
    int r1;
    int r2;
    int removed;
    int bound;
    phase("boot thread 0");
    boot(0);
    auto_execute(1, 0, 3);

    // Flush again at a micro-op older than the first flush
    phase("second flush older than the first");
    fill(groups);
    r1 = groups[1].uops[cfg.width-1].rob;
    r2 = groups[0].uops[cfg.width/2].rob;
    removed = (groups.size() - 2) * cfg.width;
    flush(0, r1);
    f1 = now();
    bound = recovery_bound(0, r1, f1);
    void'(flush_at(f1 + 3, 0, r2));
    wait_until(f1 + 3);
    f2 = now();
    bound = recovery_bound(0, r2, f2);
    phase($sformatf("flushes in %0d and %0d, bound F + %0d", f1, f2, bound - f2));
    wait_cycles(1);
    expect_walking(f1, f2, removed, "older");
    expect_recovery(0, f2, bound, "older second flush");
    check_tags("older");

    // Rename again during the walk, then flush at a new micro-op
    phase("second flush younger than the first");
    fill(groups, 0);
    expect_ckpt(groups[0]);
    r1 = groups[0].uops[cfg.width-1].rob;
    removed = (groups.size() - 1) * cfg.width;
    flush(0, r1);
    f1 = now();
    bound = recovery_bound(0, r1, f1);
    renamed.delete();
    renamed.push_back(offer_writes(-1, 0, 7));
    renamed.push_back(offer_writes(-1, 0, 19));
    expect_recovery(0, f1, bound, "first flush");
    wait_shown(renamed[0]);
    r2 = renamed[0].uops[1].rob;
    flush(0, r2);
    f2 = now();
    bound = recovery_bound(0, r2, f2);
    phase($sformatf("flushes in %0d and %0d, the second at rob 0x%0h, bound F + %0d", f1, f2, r2,
                    bound - f2));
    expect_that(cfg.rob_distance(r1, r2) < cfg.in_flight_limit() && r2 != r1,
                "second flush names a micro-op younger than the first");
    wait_cycles(1);
    expect_walking(f1, f2, removed, "younger");
    expect_recovery(0, f2, bound, "younger second flush");
    check_tags("younger");
  endtask
endclass
