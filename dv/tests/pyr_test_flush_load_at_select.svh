// Loads flushed at their select, then loads that must still speculate

class pyr_test_flush_load_at_select extends pyr_test_flush_base;
  int load_ports[$];

  function new(pyr_tb_env env);
    super.new(env);
  endfunction

  // One load per load port in each of several cycles, each with a dependent
  //
  // A hit's dependent must be selected on the load's speculative broadcast,
  // so it issues LAT_LOAD cycles after the load. A miss's dependent must wait
  // for the fill. Returns the number of hits that woke their dependent early.
  task load_train(int cycles, int miss_every, string what, output int early, output int hits);
    pyr_uop loads[$];
    pyr_uop dependents[$];
    pyr_uop watched[$];
    int start;
    early = 0;
    hits  = 0;
    phase($sformatf("%s: %0d cycles of %0d loads with dependents", what, cycles, load_ports.size()
          ));
    for (int cycle = 0; cycle < cycles; cycle++) begin
      pyr_uop group[$];
      for (int n = 0; n < load_ports.size(); n++) begin
        int thread = 1 + (cycle + n) % (cfg.threads - 1);
        bit hit = 1;
        if (miss_every > 0) hit = loads.size() % miss_every != miss_every - 1;
        loads.push_back(make_load(thread, -1, -1, ANY_BANK, hit, 3));
        group.push_back(loads[$]);
      end
      for (int n = 0; n < load_ports.size(); n++) begin
        dependents.push_back(make(group[n].thread, ALU, group[n].dest_tag));
        group.push_back(dependents[$]);
      end
      if (cycle == 0) begin
        dispatch(group);
        start = now();
      end else begin
        dispatch_at(start + cycle, group);
      end
    end
    watched = loads;
    foreach (dependents[i]) watched.push_back(dependents[i]);
    wait_done(watched, what);

    foreach (loads[i]) begin
      pyr_uop load = loads[i];
      pyr_uop dependent = dependents[i];
      expect_that(load.completed && dependent.completed, $sformatf(
                  "%s: load %s, dependent %s", what, where(load), where(dependent)));
      if (load.load_hit == 1) begin
        hits++;
        if (dependent.issue_cycle == load.issue_cycle + cfg.lat_load) early++;
      end else begin
        expect_that(
            dependent.issue_cycle > fill_cycle(load), $sformatf(
            "%s: dependent after the fill at %0d, %s", what, fill_cycle(load), where(dependent)));
      end
    end
  endtask

  function int thread_issues(int thread, int from, int to);
    int count = 0;
    foreach (issue_log[i]) begin
      if (issue_log[i].cycle >= from && issue_log[i].cycle <= to && issue_log[i].thread == thread)
        count++;
    end
    return count;
  endfunction

  // Loads of thread 0 selected and flushed in one cycle, gap cycles apart
  task flush_round(int gap, ref int removed);
    pyr_uop group[$];
    pyr_uop dependent;
    int select;
    foreach (load_ports[n]) group.push_back(make_load(0, -1, -1, ANY_BANK, 1));
    dependent = make(0, ALU, group[0].dest_tag);
    group.push_back(dependent);
    dispatch(group);
    select = now() + 1;
    flush_at(select, 0, rob_before(group[0]));
    foreach (group[i]) begin
      if (group[i].removed) removed++;
    end
    wait_cycles(gap);
  endtask

  virtual task body();
    int rounds = 12 * cfg.load_ports * 4;
    int removed = 0;
    int early;
    int hits;
    int first;
    if (cfg.threads < 2) begin
      fail("this scenario needs two threads");
      return;
    end
    class_ports(LOAD, load_ports);

    // Speculation before the flushes
    load_train(8, 0, "before the flushes", early, hits);
    reached(
        early == hits && hits > 0, $sformatf(
        "%0d of %0d hits woke their dependent %0d cycles after the load", early, hits, cfg.lat_load
        ));

    // Selected loads flushed in every broadcast slot, with other loads between
    phase($sformatf("%0d rounds of loads flushed at select", rounds));
    first = now();
    for (int round = 0; round < rounds; round++) begin
      flush_round(round % 5, removed);
      if (round % 8 == 7)
        load_train(1, 2, $sformatf("between flushes, round %0d", round), early, hits);
    end
    settle("flush_load_at_select");
    expect_that(thread_issues(0, first, now()) == 0 && removed == rounds * (load_ports.size() + 1),
                $sformatf(
                "%0d loads and dependents of thread 0 flushed at select, %0d of them issued",
                removed,
                thread_issues(
                    0, first, now()
                )
                ));

    // Loads must still speculate and resolve
    load_train(8, 0, "after the flushes", early, hits);
    expect_that(early == hits && hits > 0, $sformatf(
                "after the flushes, %0d of %0d hits woke their dependent %0d cycles after the load",
                early,
                hits,
                cfg.lat_load
                ));
    load_train(8, 3, "misses after the flushes", early, hits);
    expect_that(early == hits && hits > 0, $sformatf(
                "with misses, %0d of %0d hits woke their dependent %0d cycles after the load",
                early,
                hits,
                cfg.lat_load
                ));
  endtask
endclass
