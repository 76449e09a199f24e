// Progress guard while the thread's oldest micro-op waits on a missing load

class pyr_test_guard_missing_load extends pyr_test_directed;
  function new(pyr_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    int bank = $urandom_range(cfg.banks - 1);
    int victim = cfg.threads - 1;
    int bound = progress_bound();
    int delay = 30;
    pyr_uop gate;
    pyr_uop slow;
    pyr_uop waiting;
    pyr_uop target;
    pyr_uop group[$];
    int select;
    int resolved;
    int written;
    int offered;
    int limit;

    if (cfg.threads < 4) begin
      fail("this scenario needs four threads");
      return;
    end
    bank_sources(bank, 12, flood_tags);
    for (int t = 0; t < victim; t++) flood_threads.push_back(t);

    // Gate everything on one missed load, as in progress_collide
    gate = make_load(victim, -1, -1, bank, 0, 24);
    phase($sformatf("gate load of thread %0d misses; colliders read bank %0d", victim, bank));
    dispatch({gate});
    select = now() + 1;
    wait_until(select + cfg.lat_load + 3);

    // The thread's oldest micro-op waits on a second load that will miss
    slow = make_load(victim, gate.dest_tag, -1, ANY_BANK, 0, delay);
    waiting = make(victim, ALU, slow.dest_tag);
    dispatch({slow, waiting});
    for (int i = 0; i < 5; i++) begin
      flood_group(group, gate.dest_tag);
      dispatch(group);
    end
    target = make(victim, ALU, gate.dest_tag, flood_tags[0]);
    dispatch({target});

    while (fill_cycle(gate) < 0 && now() < select + 400) wait_cycles(1);
    start_flood();
    limit = now() + 4 * bound + delay + 200;
    while (!(target.issued && waiting.completed) && now() < limit) wait_cycles(1);
    phase($sformatf(
          "target issued at %0d, waiting micro-op completed at %0d",
          target.issue_cycle,
          waiting.complete_cycle
          ));
    stop_flood();
    settle("guard_missing_load", 3000);

    resolved = slow.issue_cycle + cfg.lat_load - 2;
    written  = fill_write_cycle(slow);
    offered  = slow.issue_cycle + cfg.lat_load + delay;
    reached(slow.load_hit == 0 && written > resolved, $sformatf(
            "second load missed, resolved at %0d, fill written at %0d", resolved, written));
    reached(events("guard", resolved, written) > 0, $sformatf(
            "guard held select for %0d cycles between the miss and the fill write",
            events(
                "guard", resolved, written
            )
            ));
    expect_that(fill_cycle(slow) >= offered && fill_cycle(slow) - offered <= bound, $sformatf(
                "fill offered at %0d taken at %0d", offered, fill_cycle(slow)));
    expect_that(waiting.completed && waiting.issue_cycle >= written, $sformatf(
                "micro-op on the missing load: %s", where(waiting)));
    expect_that(target.completed, $sformatf("target: %s", where(target)));
  endtask
endclass
