// Write hold against younger writes of the same group

class pyr_test_write_hold_order extends pyr_test_directed;
  function new(pyr_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    int bank = $urandom_range(cfg.banks - 1);
    int load_ports[$];
    int mul_ports[$];
    pyr_uop first[2];
    pyr_uop multiply;
    pyr_uop load[2];
    int select;
    int write;
    int kills;

    class_ports(LOAD, load_ports);
    class_ports(MUL, mul_ports);
    if (cfg.write_ports != 2 || cfg.lat_mul + 1 != cfg.lat_load || load_ports.size() < 2 ||
        mul_ports[0] == load_ports[0] || mul_ports[0] == load_ports[1]) begin
      fail("this scenario needs two write ports, two load ports and LAT_LOAD = LAT_MUL + 1");
      return;
    end

    // Fill the multiply's write cycle in the bank with two loads
    foreach (first[i]) first[i] = make_load(i % cfg.threads, -1, -1, bank, 1);
    dispatch({first[0], first[1]});
    select = now() + 1;
    write = select + 1 + 3 + cfg.lat_mul;

    // Hold the multiply into the cycle that two younger loads of its group write
    multiply = make(2 % cfg.threads, MUL, -1, -1, bank);
    foreach (load[i]) load[i] = make_load((3 + i) % cfg.threads, -1, -1, bank, 1);
    phase($sformatf(
          "bank %0d: two loads write at %0d, then a multiply and two loads of one group meet at %0d",
          bank,
          write,
          write + 1
          ));
    dispatch_at(select, {multiply, load[0], load[1]});
    settle("write_hold_order");

    foreach (first[i])
      reached(written(first[i], select + 3, 0), $sformatf(
              "first loads written directly: %s", where(first[i])));

    // Check the hold rank. A held write comes after every write of the group
    // that falls in its later cycle without a hold, younger ones too, so both
    // loads take that cycle and the multiply is killed.
    kills = events("write", select + 3, select + 3);
    expect_that(kills == 1, $sformatf("%0d write kills in the group's read cycle", kills));
    expect_that(!issued_at(multiply, select + 4), $sformatf(
                "multiply killed, not issued in the group's cycle: %s", where(multiply)));
    expect_that(written(load[0], select + 4, 0), $sformatf(
                "older load written directly: %s", where(load[0])));
    expect_that(written(load[1], select + 4, 0), $sformatf(
                "younger load written directly: %s", where(load[1])));
  endtask

  // Issued in a cycle and written from the result port or the hold register
  function bit written(pyr_uop u, int issue, bit held);
    int lane = held ? cfg.issue_width + u.issue_port : u.issue_port;
    int write = issue + cfg.latency(u.cls) + int'(held);
    return issued_at(u, issue) && u.complete_lane == lane && u.complete_cycle == write + 1;
  endfunction
endclass
