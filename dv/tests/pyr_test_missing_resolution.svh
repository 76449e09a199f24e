// Recovery from a load resolution the load unit leaves off

// The load unit breaks its rule here, so the top-level port checker's
// env_ldres_present assertion is turned off for this test by its name.
class pyr_test_missing_resolution extends pyr_test_directed;
  int taken_as_hit;

  function new(pyr_tb_env env);
    super.new(env);
  endfunction

  // Tell the reference model that each left-off resolution counts as a hit
  local task resolve_silenced();
    forever begin
      @(env.cycle_end);
      while (env.loads.silenced.size() > 0) begin
        pyr_load_op op = env.loads.silenced.pop_front();
        if (op.uop != null && op.uop.removed) continue;
        env.ref_model.load_resolution(op.thread, op.rob, 1);
        taken_as_hit++;
      end
    end
  endtask

  // Consumer outcomes
  function bit on_result(pyr_uop load, pyr_uop consumer);
    return consumer.completed && consumer.issue_cycle == load.issue_cycle + cfg.lat_load;
  endfunction

  function bit after_fill(pyr_uop load, pyr_uop consumer);
    int write = fill_write_cycle(load);
    return write > 0 && consumer.completed && consumer.issue_cycle >= write;
  endfunction

  // Silent loads on every load port in four cycles running, each with a consumer
  task silent_round(output pyr_uop loads[$], output pyr_uop consumers[$]);
    int ports [$];
    int first;
    class_ports(LOAD, ports);
    loads = {};
    consumers = {};
    for (int round = 0; round < 4; round++) begin
      pyr_uop group[$];
      foreach (ports[i]) begin
        pyr_uop load = make(0, LOAD);
        env.loads.force_silent(0, load.rob, 1);
        loads.push_back(load);
        group.push_back(load);
      end
      foreach (ports[i]) begin
        pyr_uop consumer = make(0, ALU, loads[loads.size()-ports.size()+i].dest_tag);
        consumers.push_back(consumer);
        group.push_back(consumer);
      end
      if (round == 0) begin
        dispatch(group);
        first = now();
      end else begin
        dispatch_at(first + round, group);
      end
    end
    settle("missing_resolution silent loads");
  endtask

  // Loads that all hit or all miss on every load port, each with a consumer
  task normal_round(bit hit, output pyr_uop loads[$], output pyr_uop consumers[$]);
    int ports [$];
    int first;
    class_ports(LOAD, ports);
    loads = {};
    consumers = {};
    for (int round = 0; round < 8; round++) begin
      pyr_uop group[$];
      foreach (ports[i]) begin
        pyr_uop load = make_load(0, -1, -1, ANY_BANK, hit, 3);
        loads.push_back(load);
        group.push_back(load);
      end
      foreach (ports[i]) begin
        pyr_uop consumer = make(0, ALU, loads[loads.size()-ports.size()+i].dest_tag);
        consumers.push_back(consumer);
        group.push_back(consumer);
      end
      if (round == 0) begin
        dispatch(group);
        first = now();
      end else begin
        dispatch_at(first + round, group);
      end
    end
    settle($sformatf("missing_resolution loads that %s", hit ? "hit" : "miss"));
  endtask

  virtual task body();
    pyr_uop loads[$];
    pyr_uop consumers[$];
    pyr_uop flushed;
    pyr_uop after;
    pyr_uop slot;
    pyr_uop slow;
    pyr_uop waiting;
    pyr_uop reuse;
    int select;
    int load_ports[$];
    int residues[int][int];
    int thread;
    int start;
    int kills;
    bit same_slot;

    fork
      resolve_silenced();
    join_none

    // Every speculation slot of every load port gets a load without a resolution
    phase("loads without a hit or miss on every load port, four cycles running");
    silent_round(loads, consumers);
    foreach (loads[i]) begin
      bit direct = loads[i].completed && loads[i].complete_lane == loads[i].issue_port;
      if (loads[i].issued) begin
        residues[cfg.load_index(loads[i].issue_port)][loads[i].issue_cycle%4] = 1;
      end
      expect_that(direct, $sformatf("load completes from its result lane: %s", where(loads[i])));
      expect_that(on_result(loads[i], consumers[i]), $sformatf(
                  "consumer issues on the load's result: %s", where(consumers[i])));
    end
    class_ports(LOAD, load_ports);
    foreach (load_ports[i]) begin
      reached(residues.exists(i) && residues[i].size() == 4, $sformatf(
              "load port %0d issued loads without a resolution in four cycles running", i));
    end
    reached(taken_as_hit == loads.size(), $sformatf(
            "%0d resolutions left off, %0d loads", taken_as_hit, loads.size()));

    // A consumer still waits when a load that misses takes the silent load's slot
    slot = make(0, LOAD);
    env.loads.force_silent(0, slot.rob, 1);
    slow = make_load(0, -1, -1, ANY_BANK, 0, 20);
    waiting = make(0, ALU, slot.dest_tag, slow.dest_tag);
    phase("consumer of a load without a resolution waits while a miss reuses its slot");
    dispatch({slot, slow, waiting});
    select = now() + 1;
    reuse  = make_load(0, -1, -1, ANY_BANK, 0, 2);
    dispatch_at(select + 3, {reuse});
    settle("missing_resolution slot reuse");
    same_slot = issued_at(slot, select + 3) && issued_at(reuse, select + 7);
    same_slot &= slot.issue_port == reuse.issue_port;
    reached(same_slot, $sformatf(
            "load that misses four cycles after the silent load on its port: %s", where(reuse)));
    expect_that(after_fill(slow, waiting), $sformatf(
                "consumer issues after the fill of its other source: %s", where(waiting)));

    // A load without a resolution that a flush removes first
    thread  = (cfg.threads > 1) ? 1 : 0;
    flushed = make(thread, LOAD);
    env.loads.force_silent(thread, flushed.rob, 1);
    after = make(thread, ALU, flushed.dest_tag);
    phase($sformatf("thread %0d: load without a resolution, flushed after its issue", thread));
    dispatch({flushed, after});
    wait_until(now() + 4);
    flush_at(now() + 1, thread, cfg.rob_previous(flushed.rob));
    settle("missing_resolution flushed load");
    reached(flushed.issued, $sformatf("flushed load %s", where(flushed)));
    expect_that(!flushed.completed && !after.issued,
                "flushed load and its consumer never complete");

    // Later loads still wake their consumers early and resolve
    phase("loads that hit on every load port, eight cycles running");
    normal_round(1, loads, consumers);
    foreach (loads[i]) begin
      expect_that(on_result(loads[i], consumers[i]), $sformatf(
                  "consumer of a hit issues on the load's result: %s", where(consumers[i])));
    end
    phase("loads that miss on every load port, eight cycles running");
    start = now();
    normal_round(0, loads, consumers);
    foreach (loads[i]) begin
      expect_that(after_fill(loads[i], consumers[i]), $sformatf(
                  "consumer of a miss issues after the fill: %s", where(consumers[i])));
    end
    kills = events("miss", start, now());
    expect_that(kills >= loads.size(), $sformatf(
                "%0d miss kills for %0d consumers woken by a load that missed", kills, loads.size()
                ));
  endtask
endclass
