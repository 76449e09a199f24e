// Fill and two fixed-latency writes in one bank

class pyr_test_fill_write_contention extends pyr_test_directed;
  function new(pyr_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    int bank = $urandom_range(cfg.banks - 1);
    int delay = 6;
    int start;
    int taken;
    int write;
    pyr_uop load;
    pyr_uop multiply;
    pyr_uop alu;

    if (!(cfg.lat_alu < cfg.lat_mul)) begin
      fail("this scenario needs a multiply slower than the ALU");
      return;
    end

    // Check the fill write delay on a lone miss
    load = make_load(0, -1, -1, bank, 0, delay);
    phase("lone missed load");
    dispatch({load});
    settle("fill_write_contention");
    reached(fill_cycle(load) >= 0 && fill_write_cycle(load) >= 0, $sformatf(
            "fill taken at %0d and written at %0d", fill_cycle(load), fill_write_cycle(load)));
    expect_that(fill_write_cycle(load) - fill_cycle(load) == fill_lag(), $sformatf(
                "fill written %0d cycles after it was taken", fill_lag()));

    // Aim a multiply and an ALU result at the fill's write cycle
    load = make_load(0, -1, -1, bank, 0, delay);
    dispatch({load});
    start = now();
    taken = start + 4 + cfg.lat_load + delay;
    write = taken + fill_lag();
    phase($sformatf(
          "fill expected at %0d and written at %0d in bank %0d, %0d write ports",
          taken,
          write,
          bank,
          cfg.write_ports
          ));
    wait_until(write - 5 - cfg.lat_mul);
    multiply = make(1 % cfg.threads, MUL, -1, -1, bank);
    dispatch_at(write - 4 - cfg.lat_mul, {multiply});
    wait_until(write - 5 - cfg.lat_alu);
    alu = make(2 % cfg.threads, ALU, -1, -1, bank);
    dispatch_at(write - 4 - cfg.lat_alu, {alu});
    settle("fill_write_contention");

    reached(fill_cycle(load) == taken && fill_write_cycle(load) == write, $sformatf(
            "fill taken at %0d and written at %0d", fill_cycle(load), fill_write_cycle(load)));
    reached(multiply.issue_cycle + cfg.lat_mul == write, $sformatf(
            "multiply result at the fill's write: %s", where(multiply)));

    // Two write ports: the multiply writes beside the fill, the ALU is held
    if (cfg.write_ports == 2) begin
      reached(alu.issue_cycle + cfg.lat_alu == write, $sformatf(
              "ALU result at the fill's write: %s", where(alu)));
      expect_that(
          multiply.complete_lane == multiply.issue_port && multiply.complete_cycle == write + 1,
          $sformatf("multiply written directly: %s", where(multiply)));
      expect_that(
          alu.complete_lane == cfg.issue_width + alu.issue_port && alu.complete_cycle == write + 2,
          $sformatf("ALU held one cycle: %s", where(alu)));
      expect_that(events("write", start, now()) == 0, "no write kill");
      return;
    end

    // One write port: the multiply is held, the ALU finds both cycles taken
    expect_that(
        multiply.complete_lane == cfg.issue_width + multiply.issue_port &&
                multiply.complete_cycle == write + 2,
        $sformatf("multiply held one cycle: %s", where(multiply)));
    expect_that(!issued_at(alu, write - cfg.lat_alu) && events("write", start, now()) >= 1,
                $sformatf(
                "ALU killed for a write slot, %0d write kills: %s",
                events(
                    "write", start, now()
                ),
                where(
                    alu
                )
                ));
    expect_that(alu.issued && alu.completed, $sformatf("ALU reissued: %s", where(alu)));
  endtask
endclass
