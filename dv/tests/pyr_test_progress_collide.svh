// Three threads collide with a fourth thread's oldest ready micro-op

class pyr_test_progress_collide extends pyr_test_directed;
  function new(pyr_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    int bank = $urandom_range(cfg.banks - 1);
    int victim = cfg.threads - 1;
    int bound = progress_bound();
    pyr_uop gate;
    pyr_uop target;
    pyr_uop group[$];
    int select;
    int ready;
    int limit;
    int waited;

    if (cfg.threads < 4) begin
      fail("this scenario needs four threads");
      return;
    end
    bank_sources(bank, 12, flood_tags);
    for (int t = 0; t < victim; t++) flood_threads.push_back(t);

    // Hold older colliders and the target behind one missed load, so they
    // become ready together when its fill is broadcast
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
    phase(
        $sformatf(
        "target t%0d rob 0x%0h queued behind %0d colliders", victim, target.rob, 5 * cfg.issue_width
        ));

    // Keep younger colliders coming from the fill on
    while (fill_cycle(gate) < 0 && now() < select + 400) wait_cycles(1);
    start_flood();
    limit = now() + 4 * bound + 100;
    while (!target.issued && now() < limit) wait_cycles(1);
    phase($sformatf(
          "target issued at %0d, stopping after %0d colliding groups",
          target.issue_cycle,
          flood_groups
          ));
    stop_flood();
    settle("progress_collide", 3000);

    ready  = fill_write_cycle(gate) - FILL_LEAD;
    waited = target.issue_cycle - ready;
    reached(gate.completed && ready > select, $sformatf("target ready from %0d", ready));
    reached(events("guard", ready, target.issue_cycle) > 0, $sformatf(
            "progress guard held select for %0d cycles while the target waited",
            events(
                "guard", ready, target.issue_cycle
            )
            ));
    expect_that(target.issued && waited <= bound, $sformatf(
                "target reached its issue port %0d cycles after it was ready, bound %0d (%s)",
                waited,
                bound,
                where(
                    target
                )
                ));
    phase($sformatf(
          "while it waited: %0d selected, %0d read kills, %0d following-group kills",
          events(
              "selected", ready, target.issue_cycle
          ),
          events(
              "read", ready, target.issue_cycle
          ),
          events(
              "group", ready, target.issue_cycle
          )
          ));
  endtask
endclass
