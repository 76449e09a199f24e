// Multiply woken by a load that misses

class pyr_test_mul_on_missing_load extends pyr_test_directed;
  function new(pyr_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    pyr_uop load;
    pyr_uop multiply;
    pyr_uop waiting;
    pyr_uop late;
    pyr_uop consumers[$];
    int select;
    int speculative;

    load = make_load(0, -1, -1, ANY_BANK, 0, 6);
    multiply = make(0, MUL, load.dest_tag);
    waiting = make(0, ALU, multiply.dest_tag);
    phase("missing load, multiply on it, consumer of the multiply");
    dispatch({load, multiply, waiting});
    select = now() + 1;
    speculative = select + cfg.lat_load;

    // Dispatch a second consumer in the cycle the miss is applied
    wait_until(speculative + 1);
    late = make(0, ALU, multiply.dest_tag);
    dispatch_at(speculative + 2, {late});
    settle("mul_on_missing_load");

    reached(issued_at(load, select + 3), $sformatf("load %s", where(load)));
    reached(events("selected", speculative, speculative) == 1, $sformatf(
            "multiply selected on the load's broadcast at %0d", speculative));
    expect_that(!issued_at(multiply, speculative + 3), $sformatf(
                "multiply killed by the miss: %s", where(multiply)));
    expect_that(events("miss", speculative + 1, speculative + 3) >= 1, "miss kill counted");
    expect_that(load.complete_lane == 2 * cfg.issue_width, $sformatf(
                "load completes on the fill lane: %s", where(load)));
    expect_that(multiply.issued && multiply.issue_cycle > fill_cycle(load), $sformatf(
                "multiply reissued after the fill at %0d: %s", fill_cycle(load), where(multiply)));
    expect_that(!issued_at(waiting, speculative + 6), $sformatf(
                "no consumer issue from the cancelled broadcast at %0d", speculative + 6));
    consumers = {waiting, late};
    foreach (consumers[i]) begin
      pyr_uop consumer = consumers[i];
      expect_that(consumer.issued && consumer.issue_cycle >= multiply.issue_cycle + cfg.lat_mul,
                  $sformatf("consumer after the reissued multiply: %s", where(consumer)));
    end
  endtask
endclass
