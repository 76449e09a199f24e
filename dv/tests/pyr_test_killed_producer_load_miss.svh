// Killed producer whose woken dependent is a load that misses

class pyr_test_killed_producer_load_miss extends pyr_test_directed;
  function new(pyr_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    int bank = $urandom_range(cfg.banks - 1);
    int tags[8][$];
    pyr_uop blocker[2];
    pyr_uop producer;
    pyr_uop load;
    pyr_uop consumer;
    int select;

    if (cfg.read_ports != 4 || cfg.threads < 3) begin
      fail("this scenario needs four read ports per bank and three threads");
      return;
    end
    for (int t = 0; t < 3; t++) bank_sources(t, bank, (t == 0) ? 1 : 2, tags[t]);

    // Two older micro-ops take the bank's read ports from the producer
    blocker[0] = make(1, ALU, tags[1][0], tags[1][1]);
    blocker[1] = make(2, ALU, tags[2][0], tags[2][1]);
    producer = make(0, ALU, tags[0][0]);
    load = make_load(0, producer.dest_tag, -1, ANY_BANK, 0, 5);
    consumer = make(0, ALU, load.dest_tag);
    phase($sformatf("producer loses bank %0d, its woken load misses", bank));
    dispatch({blocker[0], blocker[1], producer, load, consumer});
    select = now() + 1;
    settle("killed_producer_load_miss");

    reached(issued_at(blocker[0], select + 3) && issued_at(blocker[1], select + 3),
            "both blockers hold the read ports");
    reached(!issued_at(producer, select + 3), $sformatf("producer killed: %s", where(producer)));
    reached(events("selected", select + 1, select + 1) == 1, $sformatf(
            "load selected at %0d on the producer's broadcast", select + 1));
    expect_that(!issued_at(load, select + 4), "load killed in the following group");
    expect_that(events("read", select + 1, select + 2) >= 1, "read kill counted");
    expect_that(events("group", select + 1, select + 3) >= 1, "following-group kill counted");
    expect_that(load.issued && load.issue_cycle >= producer.issue_cycle + cfg.lat_alu, $sformatf(
                "load reissued after the producer (%s, producer %s)", where(load), where(producer)
                ));
    expect_that(load.completed && load.complete_lane == 2 * cfg.issue_width && load.load_hit == 0,
                $sformatf("load missed and completed through its fill: %s", where(load)));
    expect_that(consumer.issued && consumer.issue_cycle > fill_cycle(load), $sformatf(
                "consumer after the fill at %0d: %s", fill_cycle(load), where(consumer)));
  endtask
endclass
