// Bypass and kills around two-beat reads

class pyr_test_two_beat_bypass extends pyr_test_directed;
  int bank;
  int tags [$];

  function new(pyr_tb_env env);
    super.new(env);
  endfunction

  // Producer result arriving around a two-beat consumer's read beats
  task late_result(int cls, int offset);
    pyr_uop producer;
    pyr_uop consumer;
    int select;

    producer = make(0, cls, -1, -1, bank);
    if (offset == 0) begin
      consumer = make(0, ALU, producer.dest_tag, tags[0]);
      dispatch({producer, consumer});
      select = now() + 1;
    end else begin
      dispatch({producer});
      select = now() + 1;
      wait_until(select + offset - 2);
      consumer = make(0, ALU, producer.dest_tag, tags[0]);
      dispatch_at(select + offset - 1, {consumer});
    end
    settle("two_beat_bypass");

    reached(issued_at(producer, select + 3), $sformatf("producer %s", where(producer)));
    expect_that(
        consumer.completed && port_quiet(consumer.issue_port, consumer.issue_cycle - 1), $sformatf(
        "two-beat consumer dispatched %0d cycles after its producer: %s", offset, where(consumer)));
    if (offset == 0)
      reached(consumer.issue_cycle == producer.issue_cycle + cfg.latency(cls) + 1, $sformatf(
              "result at %0d falls between the read beats and the issue port at %0d",
              producer.issue_cycle + cfg.latency(
                  cls
              ),
              consumer.issue_cycle
              ));
  endtask

  // Two-beat ALU killed for its read after its broadcast
  task killed_two_beat();
    pyr_uop older;
    pyr_uop killed;
    pyr_uop consumers[$];
    int select;

    older  = make(0, ALU, tags[1]);
    killed = make(0, ALU, tags[0], tags[2], other_bank(bank));
    phase("two-beat ALU loses the bank's read port");
    dispatch({older, killed});
    select = now() + 1;
    for (int cycle = select; cycle <= select + 2; cycle++) begin
      consumers.push_back(make(0, ALU, killed.dest_tag));
      dispatch_at(cycle, {consumers[$]});
    end
    settle("two_beat_bypass");

    reached(issued_at(older, select + 3), $sformatf("older reader %s", where(older)));
    reached(!issued_at(killed, select + 4) && events("read", select + 1, select + 2) >= 1,
            $sformatf("two-beat ALU killed for a read port: %s", where(killed)));
    foreach (consumers[i])
      expect_that(
          consumers[i].issued && consumers[i].issue_cycle >= killed.issue_cycle + cfg.lat_alu,
          $sformatf(
          "consumer dispatched at select + %0d waits for the reissue: %s", i, where(consumers[i])));
  endtask

  virtual task body();
    bank = $urandom_range(cfg.banks - 1);
    if (cfg.read_ports != 1) begin
      fail("this scenario needs banks of one read port");
      return;
    end
    bank_sources(0, bank, 3, tags);
    for (int cls = ALU; cls <= MUL; cls++) begin
      phase($sformatf("class %0d producer, two-beat consumer at offsets 0 to 5", cls));
      for (int offset = 0; offset <= 5; offset++) late_result(cls, offset);
    end
    killed_two_beat();
  endtask
endclass
