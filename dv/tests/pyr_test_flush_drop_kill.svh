// Micro-op flushed at its select that would be killed in arbitration

class pyr_test_flush_drop_kill extends pyr_test_flush_base;
  int tags[8][$];

  function new(pyr_tb_env env);
    super.new(env);
  endfunction

  // Kills of each kind counted for cycles from..to
  function string kill_counts(int from, int to);
    return $sformatf(
        "read %0d, write %0d, group %0d, miss %0d",
        events(
            "read", from, to
        ),
        events(
            "write", from, to
        ),
        events(
            "group", from, to
        ),
        events(
            "miss", from, to
        )
    );
  endfunction

  // Victim in the group after a read conflict
  //
  // Two blockers and a loser read one bank in a group selected at c-1. The
  // victim of thread 0 and a micro-op of thread 1 are selected at c, so both
  // are in arbitration at c+1, where the conflict kills the following group.
  // A new micro-op is dispatched at c+1.
  task after_conflict(bit flushed);
    pyr_uop blocker[2];
    pyr_uop loser;
    pyr_uop victim;
    pyr_uop follower;
    pyr_uop newcomer;
    pyr_uop watched[$];
    int first;
    int select;
    int last;
    int group_kills = flushed ? 1 : 2;
    string label = choose(
        flushed, "following group, victim flushed at select", "following group, not flushed"
    );

    blocker[0] = make(1, ALU, tags[1][0], tags[1][1]);
    blocker[1] = make(2, ALU, tags[2][0], tags[2][1]);
    loser = make(3, ALU, tags[3][0]);
    phase(label);
    dispatch({blocker[0], blocker[1], loser});
    first = now() + 1;
    victim = make(0, ALU);
    follower = make(1, ALU);
    dispatch_at(first, {victim, follower});
    select = first + 1;
    if (flushed) flush_at(select, 0, rob_before(victim));
    else wait_until(select);
    newcomer = make(2, ALU);
    dispatch_at(select + 1, {newcomer});
    watched = {blocker[0], blocker[1], loser, victim, follower, newcomer};
    wait_done(watched, label);
    last = now();

    reached(issued_at(blocker[0], first + 3) && issued_at(blocker[1], first + 3) && !issued_at(
            loser, first + 3), $sformatf("%s: loser killed for a read port, %s", label, where(loser)
            ));
    reached(!issued_at(follower, select + 3) && follower.completed, $sformatf(
            "%s: follower killed in the following group, %s", label, where(follower)));
    expect_that(events("read", select + 1, select + 1) == 1 && events(
                "group", select + 1, select + 1) == group_kills && events("kills", first, select + 3
                ) == 1 + group_kills, $sformatf(
                "%s: kills of cycle %0d are read 1, group %0d, and none around them (seen %s, %0d in %0d..%0d)",
                label,
                select + 1,
                group_kills,
                kill_counts(
                    select + 1, select + 1
                ),
                events(
                    "kills", first, select + 3
                ),
                first,
                select + 3
                ));
    if (flushed)
      expect_that(issue_count(0, victim.rob, select, last) == 0 && completion_count(
                  0, victim.rob, select, last) == 0, $sformatf(
                  "%s: victim never issues or completes", label));
    else expect_that(victim.completed, $sformatf("%s: victim reissues, %s", label, where(victim)));
    expect_that(
        issue_count(2, newcomer.rob, select + 1, last) == 1 && newcomer.completed, $sformatf(
        "%s: micro-op dispatched at %0d issues once, %s", label, select + 1, where(newcomer)));
  endtask

  // Victim that carries the bit of a load whose miss is applied at c+1
  //
  // The load is selected at s and misses, a link is selected at s+4 and the
  // victim behind it at s+5 = c. At c+1 the miss kills the link in its read
  // stage and the victim in arbitration. The flush keeps the load and the
  // link, or the load only, or nothing is flushed.
  task after_miss(int kept);
    pyr_uop load;
    pyr_uop link;
    pyr_uop victim;
    pyr_uop newcomer;
    pyr_uop watched[$];
    int select;
    int flush;
    int applied;
    int last;
    int miss_kills = (kept < 0) ? 2 : (kept == 2) ? 1 : 0;
    string label = choose(
        kept < 0,
        "miss, not flushed",
        $sformatf(
            "miss, flush at the victim's select keeps %0d", kept)
    );

    load   = make_load(0, -1, -1, ANY_BANK, 0, 2);
    link   = make(0, ALU, load.dest_tag);
    victim = make(0, ALU, link.dest_tag);
    phase(label);
    dispatch({load, link, victim});
    select  = now() + 1;
    flush   = select + cfg.lat_load + 1;
    applied = select + cfg.lat_load + 2;
    if (kept > 0) begin
      wait_until(flush - 1);
      flush_at(flush, 0, (kept == 2) ? link.rob : load.rob);
    end else begin
      wait_until(flush);
    end
    newcomer = make(1, ALU);
    dispatch_at(flush + 1, {newcomer});
    watched = {load, link, victim, newcomer};
    wait_done(watched, label);
    last = now();

    reached(issued_at(load, select + 3) && load.load_hit == 0, $sformatf(
            "%s: load %s", label, where(load)));
    expect_that(events("miss", applied, applied) == miss_kills && events(
                "kills", select, applied + 2) == miss_kills, $sformatf(
                "%s: %0d miss kills at %0d and no others (seen %s at %0d, %0d in %0d..%0d)",
                label,
                miss_kills,
                applied,
                kill_counts(
                    applied, applied
                ),
                applied,
                events(
                    "kills", select, applied + 2
                ),
                select,
                applied + 2
                ));
    if (kept < 0) begin
      reached(events("selected", flush, flush) == 1 && !issued_at(victim, flush + 3), $sformatf(
              "%s: victim selected at %0d and killed, %s", label, flush, where(victim)));
    end else begin
      expect_that(issue_count(0, victim.rob, select, last) == 0 && completion_count(
                  0, victim.rob, select, last) == 0, $sformatf(
                  "%s: victim never issues or completes", label));
    end
    expect_that(issue_count(1, newcomer.rob, flush + 1, last) == 1 && newcomer.completed, $sformatf(
                "%s: micro-op dispatched at %0d issues once, %s", label, flush + 1, where(newcomer)
                ));
    expect_that(load.completed && (kept == 1 || link.completed), $sformatf(
                "%s: load and kept link complete", label));
  endtask

  virtual task body();
    int bank = $urandom_range(cfg.banks - 1);
    if (cfg.read_ports != 4 || cfg.threads < 4) begin
      fail("this scenario needs four read ports per bank and four threads");
      return;
    end
    for (int t = 1; t < 4; t++) bank_sources(t, bank, (t == 3) ? 1 : 2, tags[t]);

    after_conflict(0);
    for (int round = 0; round < 3; round++) after_conflict(1);
    after_miss(-1);
    for (int round = 0; round < 2; round++) begin
      after_miss(2);
      after_miss(1);
    end
  endtask
endclass
