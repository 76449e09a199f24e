// Flush of the guarded thread during the guard

class pyr_test_guard_flush extends pyr_test_directed;
  function new(pyr_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    int bank = $urandom_range(cfg.banks - 1);
    int victim = cfg.threads - 1;
    int bound = progress_bound();
    pyr_uop target;
    pyr_uop after;
    int ready;
    int flush;
    int limit;

    if (cfg.threads < 4) begin
      fail("this scenario needs four threads");
      return;
    end
    collide_prepare(bank, victim);
    target = make(victim, ALU, gates[victim].dest_tag, flood_tags[victim][0]);
    dispatch({target});

    // Flush the target's thread in the cycle after a guard cycle is seen,
    // from the cycle its gate's fill is broadcast
    collide_start(victim);
    ready = fill_cycle(gates[victim]) + fill_lag() - FILL_LEAD;
    limit = now() + 4 * bound + 100;
    while (!(now() >= ready && env.perf_now.guard != 0) && !target.issued && now() < limit)
      wait_cycles(1);
    reached(!target.issued && env.perf_now.guard != 0, $sformatf(
            "guard seen at %0d with the target waiting since %0d", now(), ready));
    if (target.issued || env.perf_now.guard == 0) begin
      stop_flood();
      settle("guard_flush", 3000);
      return;
    end
    flush = now() + 1;
    phase($sformatf("flushing thread %0d behind rob 0x%0h at %0d", victim, gates[victim].rob, flush
          ));
    flush_at(flush, victim, gates[victim].rob);

    // The thread goes on with a new micro-op
    after = make(victim, ALU, flood_tags[victim][1]);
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
