// Entry of a micro-op flushed at its select, reused while its load misses

class pyr_test_flush_drop_reuse_entry extends pyr_test_flush_base;
  int others[$];

  function new(pyr_tb_env env);
    super.new(env);
  endfunction

  // A load that misses and a victim at the given depth behind it
  //
  // The victim is selected in cycle c on the load's speculative wakeup, at c =
  // select + 3 + depth. Depth 1 meets the miss on the load port at c+1, depth 2
  // the miss applied at c+1. The flush keeps the load and the links before the
  // victim. A full group of other threads is dispatched at c+1 into the entries
  // left free.
  task chain(int depth, bit flushed, bit tight = 0);
    pyr_uop load;
    pyr_uop links[$];
    pyr_uop victim;
    pyr_uop kept;
    pyr_uop newcomers[$];
    pyr_uop group[$];
    pyr_uop watched[$];
    int select;
    int flush;
    int last;
    string label = $sformatf(
        "victim at depth %0d, %0d entries held by other threads, %s",
        depth,
        queue_held,
        choose(
            flushed, "flushed at select", "not flushed"
        )
    );

    load = make_load(0, -1, -1, ANY_BANK, 0, 2);
    group.push_back(load);
    for (int i = 1; i < depth; i++) begin
      links.push_back(make(0, ALU, group[$].dest_tag));
      group.push_back(links[$]);
    end
    kept   = group[$];
    victim = make(0, ALU, kept.dest_tag);
    group.push_back(victim);
    phase(label);
    dispatch_within(group, 20, label);
    select = now() + 1;
    flush  = select + cfg.lat_load - 1 + depth;
    if (flushed) begin
      wait_until(flush - 1);
      flush_at(flush, 0, kept.rob);
    end else begin
      wait_until(flush);
    end

    // Take the free entries with a full group of the other threads
    for (int slot = 0; slot < cfg.issue_width; slot++) begin
      int thread = others[slot%others.size()];
      int cls = port_class(slot);
      if (cls == LOAD) newcomers.push_back(make_load(thread, -1, -1, ANY_BANK, 1));
      else newcomers.push_back(make(thread, cls));
    end
    dispatch_at(flush + 1, newcomers);
    watched = group;
    foreach (newcomers[i]) watched.push_back(newcomers[i]);
    wait_done(watched, label);
    last = now();

    reached(issued_at(load, select + 3) && load.load_hit == 0, $sformatf(
            "%s: load %s", label, where(load)));
    foreach (links[i])
      reached(!issued_at(links[i], select + cfg.lat_load + 3 + i), $sformatf(
              "%s: link %0d killed by the miss, %s", label, i + 1, where(links[i])));
    if (!flushed) begin
      reached(
          !issued_at(victim, flush + 3) && events("miss", flush + 1, flush + 2) >= depth, $sformatf(
          "%s: victim selected at %0d and killed by the miss, %s", label, flush, where(victim)));
      return;
    end
    if (tight)
      reached(held_at[flush+2] == cfg.iq_entries - 1, $sformatf(
              "%s: the group dispatched at %0d leaves one entry free, %0d held at %0d",
              label,
              flush + 1,
              held_at[flush+2],
              flush + 2
              ));
    expect_that(issue_count(0, victim.rob, select, last) == 0 && completion_count(
                0, victim.rob, select, last) == 0, $sformatf(
                "%s: flushed victim never issues or completes", label));
    foreach (newcomers[i])
      expect_that(
          issue_count(newcomers[i].thread, newcomers[i].rob, flush + 1, last
          ) == 1 && newcomers[i].completed, $sformatf(
          "%s: micro-op dispatched at %0d issues once, %s", label, flush + 1, where(newcomers[i])));
    expect_that(load.completed && load.complete_lane == 2 * cfg.issue_width, $sformatf(
                "%s: load completes from its fill, %s", label, where(load)));
  endtask

  virtual task body();
    int start;
    if (cfg.threads < 4) begin
      fail("this scenario needs four threads");
      return;
    end
    others = {1, 2, 3};

    // Other threads fill the queue with micro-ops that wait on their gates
    gate_loads(others);
    start = cfg.iq_entries - 2 * cfg.issue_width;
    crowd(others, start, "crowding the queue");
    wait_cycles(2);
    chain(2, 0);

    // Leave W + spare entries free at c+1, spare going down to one. Thread 0
    // holds depth entries in cycle c and gives back the victim's. Dispatch
    // ready in c+1 need not count the entry the flush frees in c, so one
    // entry stays free after the group at c+1 in the last rounds.
    for (int spare = 4; spare >= 1; spare--) begin
      int held = cfg.iq_entries - cfg.issue_width - spare;
      for (int depth = 2; depth >= 1; depth--) begin
        int wanted = held - depth + 1;
        if (wanted < queue_held) continue;
        crowd(others, wanted - queue_held, "crowding the queue");
        wait_cycles(2);
        chain(depth, 1, spare == 1);
      end
    end
    release_gates(others);
    for (int t = 0; t < cfg.threads; t++) expect_ready(t, 1, "empty queue");
  endtask
endclass
