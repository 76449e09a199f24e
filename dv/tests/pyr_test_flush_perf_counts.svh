// Event counts of a flush cycle

class pyr_test_flush_perf_counts extends pyr_test_flush_base;
  int tags[8][$];

  function new(pyr_tb_env env);
    super.new(env);
  endfunction

  // Compare the counts of one cycle with the expected ones, -1 for any
  function void expect_counts(int cycle, int selected, int read, int write, int group, int miss,
                              string what);
    string kinds[5] = '{"selected", "read", "write", "group", "miss"};
    int expected[5] = '{selected, read, write, group, miss};
    string seen = "";
    string wanted = "";
    bit match = 1;
    foreach (kinds[k]) begin
      int count = events(kinds[k], cycle, cycle);
      seen = {seen, $sformatf(" %s %0d", kinds[k], count)};
      if (expected[k] < 0) continue;
      wanted = {wanted, $sformatf(" %s %0d", kinds[k], expected[k])};
      match &= count == expected[k];
    end
    expect_that(match, $sformatf(
                "%s: counts of cycle %0d are%s, expected%s", what, cycle, seen, wanted));
  endfunction

  // A full group selected in the flush cycle, half of it removed
  task at_select(bit flushed);
    pyr_uop group[$];
    pyr_uop first;
    int select;
    int removed = 0;
    string what = choose(flushed, "select in the flush cycle", "select without a flush");
    for (int slot = 0; slot < cfg.issue_width; slot++) begin
      int thread = (slot % 2 == 0) ? 0 : 1 + (slot / 2) % (cfg.threads - 1);
      int cls = port_class(slot);
      if (cls == LOAD) group.push_back(make_load(thread, -1, -1, ANY_BANK, 1));
      else group.push_back(make(thread, cls));
      if (thread == 0 && first == null) first = group[$];
    end
    phase(what);
    dispatch(group);
    select = now() + 1;
    if (flushed) flush_at(select, 0, rob_before(first));
    settle("flush_perf_counts");
    foreach (group[i]) begin
      if (group[i].removed) removed++;
      else reached(issued_at(group[i], select + 3), $sformatf("%s: %s", what, where(group[i])));
    end
    reached(removed == (flushed ? cfg.issue_width / 2 : 0), $sformatf(
            "%s: %0d micro-ops removed", what, removed));
    expect_counts(select, cfg.issue_width, 0, 0, 0, 0, what);
    expect_counts(select + 1, 0, 0, 0, 0, 0, what);
  endtask

  // Read conflict whose loser and following group meet the flush
  //
  // The loser is killed in its read cycle c, the group selected a cycle after
  // it in arbitration at c. The flush at c removes thread 0's share.
  task at_kill(int loser_thread, bit flushed);
    pyr_uop blocker[2];
    pyr_uop loser;
    pyr_uop follower[2];
    int first;
    int kill;
    int read_kills;
    int group_kills;
    string what = $sformatf(
        "read conflict loser of thread %0d, %s",
        loser_thread,
        choose(
            flushed, "flushed in its kill cycle", "not flushed"
        )
    );

    blocker[0] = make(1, ALU, tags[1][0], tags[1][1]);
    blocker[1] = make(2, ALU, tags[2][0], tags[2][1]);
    loser = make(loser_thread, ALU, tags[loser_thread][0]);
    phase(what);
    dispatch({blocker[0], blocker[1], loser});
    first = now() + 1;
    follower[0] = make(0, ALU);
    follower[1] = make(1, ALU);
    dispatch_at(first, {follower[0], follower[1]});
    kill = first + 2;
    if (flushed) begin
      wait_until(kill - 1);
      flush_at(kill, 0, rob_before((loser_thread == 0) ? loser : follower[0]));
    end
    settle("flush_perf_counts");

    reached(issued_at(blocker[0], first + 3) && issued_at(blocker[1], first + 3), $sformatf(
            "%s: blockers issue", what));
    reached(!issued_at(loser, first + 3), $sformatf("%s: loser killed, %s", what, where(loser)));

    // A removed micro-op is never counted as killed
    read_kills  = (flushed && loser_thread == 0) ? 0 : 1;
    group_kills = 0;
    foreach (follower[i]) begin
      if (!follower[i].removed && !issued_at(follower[i], first + 4)) group_kills++;
    end
    if (!(flushed && loser_thread == 0))
      reached(group_kills == (flushed ? 1 : 2), $sformatf(
              "%s: %0d followers killed in the following group", what, group_kills));
    expect_counts(kill, -1, read_kills, 0, group_kills, 0, what);
  endtask

  // Load misses applied in the flush cycle
  //
  // Thread 0 has a link and a victim behind its load, in the read and
  // arbitration stages when the miss is applied. Thread 1 has a dependent in
  // its read stage. The flush keeps thread 0's load only.
  task at_miss(bit flushed);
    pyr_uop load[2];
    pyr_uop link;
    pyr_uop victim;
    pyr_uop dependent;
    int select;
    int applied;
    string what = choose(flushed, "miss kills in the flush cycle", "miss kills without a flush");

    load[0] = make_load(0, -1, -1, ANY_BANK, 0, 2);
    load[1] = make_load(1, -1, -1, ANY_BANK, 0, 2);
    link = make(0, ALU, load[0].dest_tag);
    victim = make(0, ALU, link.dest_tag);
    dependent = make(1, ALU, load[1].dest_tag);
    phase(what);
    dispatch({load[0], load[1], link, victim, dependent});
    select  = now() + 1;
    applied = select + cfg.lat_load + 2;
    if (flushed) begin
      wait_until(applied - 1);
      flush_at(applied, 0, load[0].rob);
    end
    settle("flush_perf_counts");

    reached(issued_at(load[0], select + 3) && issued_at(load[1], select + 3
            ) && load[0].load_hit == 0 && load[1].load_hit == 0, $sformatf(
            "%s: both loads miss", what));
    reached(!issued_at(dependent, select + cfg.lat_load + 3), $sformatf(
            "%s: dependent of thread 1 killed, %s", what, where(dependent)));
    expect_counts(applied, -1, 0, 0, 0, flushed ? 1 : 3, what);
  endtask

  virtual task body();
    int bank = $urandom_range(cfg.banks - 1);
    if (cfg.read_ports != 4 || cfg.threads < 4) begin
      fail("this scenario needs four read ports per bank and four threads");
      return;
    end
    for (int t = 0; t < 4; t++) bank_sources(t, bank, (t == 1 || t == 2) ? 2 : 1, tags[t]);

    at_select(0);
    at_select(1);
    at_kill(3, 0);
    at_kill(3, 1);
    at_kill(0, 1);
    at_miss(0);
    at_miss(1);
  endtask
endclass
