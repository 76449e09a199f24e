// Three writes meet in one bank, resolved by the hold

class pyr_test_write_triple_hold extends pyr_test_directed;
  function new(pyr_tb_env env);
    super.new(env);
  endfunction

  // Check a write completed directly on its port's lane
  function void expect_direct(pyr_uop u, string name);
    expect_that(u.complete_lane == u.issue_port && u.complete_cycle == u.issue_cycle + cfg.latency(
                u.cls) + 1, $sformatf("%s written directly: %s", name, where(u)));
  endfunction

  virtual task body();
    int bank = $urandom_range(cfg.banks - 1);
    int start;
    int write;
    pyr_uop load;
    pyr_uop multiply;
    pyr_uop alu;

    if (cfg.write_ports != 2 || !(cfg.lat_alu < cfg.lat_mul && cfg.lat_mul < cfg.lat_load)) begin
      fail("this scenario needs two write ports per bank and rising latencies");
      return;
    end

    // Select a load, a multiply and an ALU micro-op so their writes meet
    load = make_load(0, -1, -1, bank, 1);
    phase($sformatf("load, multiply and ALU writes aimed at bank %0d", bank));
    dispatch({load});
    start = now();
    write = start + 4 + cfg.lat_load;
    wait_until(write - 5 - cfg.lat_mul);
    multiply = make(1 % cfg.threads, MUL, -1, -1, bank);
    dispatch_at(write - 4 - cfg.lat_mul, {multiply});
    wait_until(write - 5 - cfg.lat_alu);
    alu = make(2 % cfg.threads, ALU, -1, -1, bank);
    dispatch_at(write - 4 - cfg.lat_alu, {alu});
    settle("write_triple_hold");

    reached(
        load.issue_cycle + cfg.lat_load == write && multiply.issue_cycle + cfg.lat_mul == write &&
            alu.issue_cycle + cfg.lat_alu == write,
        $sformatf(
        "three results in bank %0d at %0d (load %s, multiply %s, alu %s)",
        bank,
        write,
        where(
            load
        ),
        where(
            multiply
        ),
        where(
            alu
        )
        ));
    expect_direct(load, "load");
    expect_direct(multiply, "multiply");
    expect_that(
        alu.complete_lane == cfg.issue_width + alu.issue_port && alu.complete_cycle == write + 2,
        $sformatf("ALU held one cycle and completed on its hold lane: %s", where(alu)));
    expect_that(events("write", start, now()) == 0, "no write kill");
    expect_that(events("kills", start, now()) == 0, "no kill of any kind");
  endtask
endclass
