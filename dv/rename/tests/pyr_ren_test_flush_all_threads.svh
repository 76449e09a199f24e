// Every thread flushed in consecutive cycles with long removed ranges

class pyr_ren_test_flush_all_threads extends pyr_ren_test_directed;
  function new(pyr_ren_env env);
    super.new(env);
  endfunction

  virtual task body();
    pyr_ren_group groups[8][$];
    int rob[8];
    int bound[8];
    int per_thread;
    int count;
    int start;
    for (int t = 0; t < cfg.threads; t++) begin
      phase($sformatf("boot thread %0d", t));
      boot(t);
    end
    auto_execute(1, 0, 3);

    // Fill each thread as far as the log and the free list allow
    per_thread = cfg.in_flight_limit() - cfg.width;
    if ((cfg.free_depth() - 2 * cfg.width) / cfg.threads < per_thread)
      per_thread = (cfg.free_depth() - 2 * cfg.width) / cfg.threads;
    count = per_thread / cfg.width;
    phase($sformatf("%0d groups of %0d on each of %0d threads", count, cfg.width, cfg.threads));
    for (int n = 0; n < count; n++) begin
      for (int t = 0; t < cfg.threads; t++)
        groups[t].push_back(offer_writes(-1, t, 3 * n + t, cfg.width, (n == 1 && t % 2 == 0) ? 0 : -1));
    end
    wait_shown(groups[cfg.threads-1][$], 2000);
    for (int t = 0; t < cfg.threads; t += 2) expect_ckpt(groups[t][1]);

    // Flush even threads at a checkpointed group and odd ones without, one a cycle
    start = now() + 2;
    for (int t = 0; t < cfg.threads; t++) begin
      rob[t] = groups[t][1].uops[cfg.width-1].rob;
      void'(flush_at(start + t, t, rob[t]));
    end
    wait_until(start + cfg.threads - 1);
    for (int t = 0; t < cfg.threads; t++) begin
      bound[t] = recovery_bound(t, rob[t], start + t);
      phase($sformatf("t%0d flushed in %0d, %0d micro-ops removed, bound F + %0d", t, start + t,
                      (count - 2) * cfg.width, bound[t] - start - t));
      void'(offer_reads(t));
    end
    for (int t = 0; t < cfg.threads; t++) expect_recovery(t, start + t, bound[t], "all threads");
    settle();
  endtask
endclass
