// Flush of the guarded thread during the guard

class pyr_test_guard_flush extends pyr_test_directed;
  function new(pyr_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    int bank = $urandom_range(cfg.banks - 1);
    int victim = cfg.threads - 1;
    int bound = progress_bound();
    pyr_uop gate;
    pyr_uop target;
    pyr_uop after;
    pyr_uop group[$];
    int select;
    int flush;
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
    for (int i = 0; i < 5; i++) begin
      flood_group(group, gate.dest_tag);
      dispatch(group);
    end
    target = make(victim, ALU, gate.dest_tag, flood_tags[0]);
    dispatch({target});

    // Flush the target's thread in the cycle after a guard cycle is seen
    while (fill_cycle(gate) < 0 && now() < select + 400) wait_cycles(1);
    start_flood();
    limit = now() + 4 * bound + 100;
    while (!(gate.completed && env.perf_now.guard != 0) && !target.issued && now() < limit)
      wait_cycles(1);
    reached(!target.issued && env.perf_now.guard != 0, $sformatf(
            "guard seen at %0d with the target waiting", now()));
    flush = now() + 1;
    phase($sformatf("flushing thread %0d behind rob 0x%0h at %0d", victim, gate.rob, flush));
    flush_at(flush, victim, gate.rob);

    // The thread goes on with a new micro-op
    after = make(victim, ALU, flood_tags[1]);
    dispatch({after});
    while (!after.completed && now() < limit) wait_cycles(1);
    stop_flood();
    settle("guard_flush", 3000);

    expect_that(!target.issued && !target.completed, "flushed target never issues or completes");
    expect_that(events("guard", flush - 1, flush - 1) > 0, $sformatf(
                "guard active in cycle %0d, the cycle before the flush", flush - 1));
    expect_that(after.completed && after.issue_cycle - after.dispatch_cycle <= bound, $sformatf(
                "thread %0d continues: %s", victim, where(after)));
    phase($sformatf(
          "guard cycles after the flush: %0d in the next %0d cycles",
          events(
              "guard", flush, flush + bound
          ),
          bound
          ));
  endtask
endclass
