// No guard for micro-ops with a source still waiting on a fill

class pyr_test_guard_unsettled_source extends pyr_test_directed;
  function new(pyr_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    int delay = cfg.guard_wait + 40;
    int bank = $urandom_range(cfg.banks - 1);
    int held[$];
    pyr_uop load;
    pyr_uop half;
    pyr_uop producer;
    pyr_uop reader;
    int resolved;
    int written;

    bank_sources(0, bank, 1, held);

    // The oldest queued micro-op has one written source and one on a miss
    load = make_load(0, -1, -1, ANY_BANK, 0, delay);
    half = make(0, ALU, held[0], load.dest_tag);
    phase($sformatf(
          "one source written, the other on a load whose fill comes after %0d cycles", delay));
    dispatch({load, half});
    settle("guard_unsettled_source one source");
    resolved = load.issue_cycle + cfg.lat_load - 2;
    written  = fill_write_cycle(load);
    reached(load.load_hit == 0 && written - resolved > cfg.guard_wait, $sformatf(
            "load missed at %0d, fill written at %0d", resolved, written));
    expect_that(events("guard", resolved, written) == 0, $sformatf(
                "%0d guard cycles while only a half-ready micro-op waited",
                events(
                    "guard", resolved, written
                )
                ));
    expect_that(half.completed && half.issue_cycle >= written, $sformatf(
                "half-ready micro-op after the fill: %s", where(half)));

    // The older micro-op waits on both sources, the younger on it and a written tag
    load = make_load(0, -1, -1, ANY_BANK, 0, delay);
    producer = make(0, ALU, load.dest_tag, load.dest_tag);
    reader = make(0, ALU, held[0], producer.dest_tag);
    phase("a micro-op with both sources on the miss, then one reading it and a written tag");
    dispatch({load, producer, reader});
    settle("guard_unsettled_source two levels", delay + 1500);
    resolved = load.issue_cycle + cfg.lat_load - 2;
    written  = fill_write_cycle(load);
    reached(load.load_hit == 0 && written - resolved > cfg.guard_wait, $sformatf(
            "load missed at %0d, fill written at %0d", resolved, written));
    expect_that(events("guard", resolved, written) == 0, $sformatf(
                "%0d guard cycles while its readers waited", events("guard", resolved, written)));
    expect_that(producer.completed && producer.issue_cycle >= written, $sformatf(
                "micro-op on the fill: %s", where(producer)));
    expect_that(reader.completed && reader.issue_cycle >= producer.issue_cycle + cfg.lat_alu,
                $sformatf("its reader: %s", where(reader)));
  endtask
endclass
