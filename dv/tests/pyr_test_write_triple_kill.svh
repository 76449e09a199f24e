// Both write slots full, so the last claim is killed

class pyr_test_write_triple_kill extends pyr_test_directed;
  function new(pyr_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    int bank = $urandom_range(cfg.banks - 1);
    int start;
    int write;
    pyr_uop load[2];
    pyr_uop multiply[2];
    pyr_uop alu;
    pyr_uop writers[$];

    if (cfg.write_ports != 2 || cfg.lat_mul + 1 != cfg.lat_load || cfg.lat_alu + 2 > cfg.lat_load)
    begin
      fail("this scenario needs two write ports per bank and the default latencies");
      return;
    end

    // Fill the bank's slots in two write cycles with loads and multiplies
    phase($sformatf("two loads and two multiplies fill bank %0d for two cycles", bank));
    load[0] = make_load(0, -1, -1, bank, 1);
    dispatch({load[0]});
    start = now();
    write = start + 4 + cfg.lat_load;
    load[1] = make_load(1 % cfg.threads, -1, -1, bank, 1);
    multiply[0] = make(2 % cfg.threads, MUL, -1, -1, bank);
    dispatch_at(start + 1, {load[1], multiply[0]});
    multiply[1] = make(3 % cfg.threads, MUL, -1, -1, bank);
    dispatch_at(start + 2, {multiply[1]});

    // The ALU write finds both cycles full
    wait_until(write - 5 - cfg.lat_alu);
    alu = make(0, ALU, -1, -1, bank);
    dispatch_at(write - 4 - cfg.lat_alu, {alu});
    settle("write_triple_kill");

    writers = {load[0], multiply[0], load[1], multiply[1]};
    foreach (writers[i]) begin
      int cycle = write + i / 2;
      pyr_uop u = writers[i];
      reached(u.issue_cycle + cfg.latency(u.cls) == cycle, $sformatf(
              "result in bank %0d at %0d: %s", bank, cycle, where(u)));
      expect_that(u.complete_lane == u.issue_port && u.complete_cycle == cycle + 1, $sformatf(
                  "written directly: %s", where(u)));
    end
    expect_that(!issued_at(alu, write - cfg.lat_alu), $sformatf(
                "ALU killed, not issued at %0d: %s", write - cfg.lat_alu, where(alu)));
    expect_that(events("write", start, now()) >= 1, $sformatf(
                "%0d write kills", events("write", start, now())));
    expect_that(alu.issued && alu.completed && alu.issue_cycle > write - cfg.lat_alu, $sformatf(
                "ALU reissued: %s", where(alu)));
  endtask
endclass
