// Consumers dispatched around their producer's conflict kill

class pyr_test_kill_dispatch_match extends pyr_test_directed;
  int tags[8][$];

  function new(pyr_tb_env env);
    super.new(env);
  endfunction

  // Kill a producer of one class and dispatch a consumer in every cycle around it
  task kill_producer(int cls);
    pyr_uop blocker[2];
    pyr_uop producer;
    pyr_uop consumers[$];
    int dispatched[$];
    int select;
    int kill;

    blocker[0] = make(1, ALU, tags[1][0], tags[1][1]);
    blocker[1] = make(2, ALU, tags[2][0], tags[2][1]);
    producer   = make(0, cls, tags[0][0]);
    consumers.push_back(make(0, ALU, producer.dest_tag));
    phase($sformatf("class %0d producer killed for a read port", cls));
    dispatch({blocker[0], blocker[1], producer, consumers[0]});
    select = now() + 1;
    kill   = select + 2;
    dispatched.push_back(select - 1);

    // Dispatch from the producer's select to the cycle after the kill
    for (int cycle = select; cycle <= kill + 1; cycle++) begin
      pyr_uop consumer = make(0, ALU, producer.dest_tag);
      dispatch_at(cycle, {consumer});
      consumers.push_back(consumer);
      dispatched.push_back(cycle);
    end
    settle("kill_dispatch_match");

    reached(issued_at(blocker[0], select + 3) && issued_at(blocker[1], select + 3),
            "both blockers hold the read ports");
    reached(!issued_at(producer, select + 3) && events("read", select + 1, select + 2) >= 1,
            $sformatf("producer killed for a read port: %s", where(producer)));
    foreach (consumers[i])
      expect_that(
          consumers[i].issued && consumers[i].issue_cycle >= producer.issue_cycle + cfg.latency(cls
          ), $sformatf(
          "consumer dispatched at kill %0d waits for the reissue: %s",
          dispatched[i] - kill,
          where(
              consumers[i]
          )
          ));
  endtask

  virtual task body();
    int bank = $urandom_range(cfg.banks - 1);
    if (cfg.read_ports != 4 || cfg.threads < 4) begin
      fail("this scenario needs four read ports per bank and four threads");
      return;
    end
    for (int t = 0; t < 3; t++) bank_sources(t, bank, (t == 0) ? 1 : 2, tags[t]);
    kill_producer(ALU);
    kill_producer(MUL);
  endtask
endclass
