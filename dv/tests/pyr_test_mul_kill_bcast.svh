// Multiply killed in its broadcast cycle

class pyr_test_mul_kill_bcast extends pyr_test_directed;
  function new(pyr_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    int bank = $urandom_range(cfg.banks - 1);
    int tags[8][$];
    pyr_uop blocker[2];
    pyr_uop multiply;
    pyr_uop waiting;
    pyr_uop late;
    pyr_uop consumers[$];
    int select;

    if (cfg.read_ports != 4 || cfg.threads < 3) begin
      fail("this scenario needs four read ports per bank and three threads");
      return;
    end
    for (int t = 0; t < 3; t++) bank_sources(t, bank, (t == 0) ? 1 : 2, tags[t]);

    // Two older micro-ops take the four read ports of the bank
    blocker[0] = make(1, ALU, tags[1][0], tags[1][1]);
    blocker[1] = make(2, ALU, tags[2][0], tags[2][1]);
    multiply = make(0, MUL, tags[0][0]);
    waiting = make(0, ALU, multiply.dest_tag);
    phase($sformatf("multiply reads bank %0d after four older operands", bank));
    dispatch({blocker[0], blocker[1], multiply, waiting});
    select = now() + 1;

    // Dispatch a second consumer in the cycle the kill and the broadcast meet
    wait_until(select + 1);
    late = make(0, ALU, multiply.dest_tag);
    dispatch_at(select + 2, {late});
    settle("mul_kill_bcast");

    reached(issued_at(blocker[0], select + 3) && issued_at(blocker[1], select + 3),
            "both blockers hold the read ports");
    reached(!issued_at(multiply, select + 3), $sformatf("multiply killed: %s", where(multiply)));
    expect_that(events("read", select + 1, select + 2) >= 1, "read kill counted");
    expect_that(!issued_at(waiting, select + 6), $sformatf(
                "no consumer issue from the cancelled broadcast at %0d", select + 6));
    consumers = {waiting, late};
    foreach (consumers[i]) begin
      pyr_uop consumer = consumers[i];
      expect_that(
          consumer.issued && consumer.issue_cycle >= multiply.issue_cycle + cfg.lat_mul, $sformatf(
          "consumer after the reissued multiply (%s, multiply %s)", where(consumer), where(multiply)
          ));
    end
  endtask
endclass
