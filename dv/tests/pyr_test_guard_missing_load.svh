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
    pyr_uop slow;
    pyr_uop waiting;
    pyr_uop target;
    int resolved;
    int written;
    int offered;
    int limit;

    if (cfg.threads < 4) begin
      fail("this scenario needs four threads");
      return;
    end

    // The victim's oldest micro-op waits on a second load that will miss
    collide_prepare(bank, victim);
    slow = make_load(victim, gates[victim].dest_tag, -1, ANY_BANK, 0, delay);
    waiting = make(victim, ALU, slow.dest_tag);
    target = make(victim, ALU, gates[victim].dest_tag, flood_tags[victim][0]);
    phase("victim queues a missing load, its consumer and the target");
    dispatch({slow, waiting, target});

    collide_start(victim);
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
