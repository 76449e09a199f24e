// Two-beat load and a fill in one bank

class pyr_test_two_beat_fill extends pyr_test_directed;
  function new(pyr_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    int bank = $urandom_range(cfg.banks - 1);
    int delay = 4;
    int tags[$];
    int start;
    int taken;
    int write;
    pyr_uop miss;
    pyr_uop load;

    if (cfg.read_ports != 1 || cfg.write_ports != 1) begin
      fail("this scenario needs banks of one read and one write port");
      return;
    end
    bank_sources(0, bank, 2, tags);

    // Check the fill write delay on a lone miss
    miss = make_load(0, -1, -1, bank, 0, delay);
    phase("lone missed load");
    dispatch({miss});
    settle("two_beat_fill");
    reached(fill_cycle(miss) >= 0 && fill_write_cycle(miss) >= 0, $sformatf(
            "fill taken at %0d and written at %0d", fill_cycle(miss), fill_write_cycle(miss)));
    expect_that(fill_write_cycle(miss) - fill_cycle(miss) == fill_lag(), $sformatf(
                "fill written %0d cycles after it was taken", fill_lag()));

    // Aim a two-beat load's write at the fill's write in the same bank
    miss = make_load(0, -1, -1, bank, 0, delay);
    dispatch({miss});
    start = now();
    taken = start + 4 + cfg.lat_load + delay;
    write = taken + fill_lag();
    phase($sformatf("fill expected at %0d, written at %0d in bank %0d", taken, write, bank));
    wait_until(write - 6 - cfg.lat_load);
    load = make_load(0, tags[0], tags[1], bank, 1);
    dispatch_at(write - 5 - cfg.lat_load, {load});
    settle("two_beat_fill");

    reached(fill_cycle(miss) == taken && fill_write_cycle(miss) == write, $sformatf(
            "fill taken at %0d and written at %0d", fill_cycle(miss), fill_write_cycle(miss)));
    reached(load.issue_cycle + cfg.lat_load == write, $sformatf(
            "two-beat load's result meets the fill's write: %s", where(load)));
    expect_that(port_quiet(load.issue_port, load.issue_cycle - 1),
                "no micro-op on the two-beat load's port in the cycle before it");
    expect_that(
        load.complete_lane == cfg.issue_width + load.issue_port && load.complete_cycle == write + 2,
        $sformatf("fill keeps its slot, the load is held one cycle: %s", where(load)));
    expect_that(events("write", start, now()) == 0, "no write kill");
  endtask
endclass
