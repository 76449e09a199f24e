// Fills and loads take both write cycles of a load

class pyr_test_load_write_kill extends pyr_test_directed;
  function new(pyr_tb_env env);
    super.new(env);
  endfunction

  // Dispatch hit loads into one bank so their results arrive at a cycle
  task aim_loads(int bank, int count, int result, output pyr_uop loads[$]);
    loads = {};
    wait_until(result - 5 - cfg.lat_load);
    for (int i = 0; i < count; i++) loads.push_back(make_load(i % cfg.threads, -1, -1, bank, 1));
    dispatch_at(result - 4 - cfg.lat_load, loads);
  endtask

  virtual task body();
    int bank = $urandom_range(cfg.banks - 1);
    int delay = 6;
    int fills = cfg.write_ports + 1;
    int start;
    int taken;
    int write;
    pyr_uop missed[$];
    pyr_uop early[$];
    pyr_uop late[$];
    pyr_uop victim;
    int load_ports[$];

    class_ports(LOAD, load_ports);
    if (cfg.lat_load != cfg.lat_max() || load_ports.size() < cfg.write_ports) begin
      fail("this scenario needs the load as the slowest class and a load port per write port");
      return;
    end

    // Check the fill write delay on a lone miss
    missed.push_back(make_load(0, -1, -1, bank, 0, delay));
    phase("lone missed load");
    dispatch(missed);
    settle("load_write_kill");
    reached(
        fill_cycle(missed[0]) >= 0 && fill_write_cycle(missed[0]) >= 0, $sformatf(
        "fill taken at %0d and written at %0d", fill_cycle(missed[0]), fill_write_cycle(missed[0])
        ));
    expect_that(fill_write_cycle(missed[0]) - fill_cycle(missed[0]) == fill_lag(), $sformatf(
                "fill written %0d cycles after it was taken", fill_lag()));

    // Miss one load a cycle, so the fills claim consecutive write cycles
    missed = {};
    missed.push_back(make_load(0, -1, -1, bank, 0, delay));
    dispatch(missed);
    start = now();
    taken = start + 4 + cfg.lat_load + delay;
    write = taken + fill_lag();
    for (int i = 1; i < fills; i++) begin
      pyr_uop next = make_load(i % cfg.threads, -1, -1, bank, 0, delay);
      missed.push_back(next);
      dispatch_at(start + i, {next});
    end
    phase($sformatf(
          "%0d fills expected from %0d, written from %0d in bank %0d, %0d write ports",
          fills,
          taken,
          write,
          bank,
          cfg.write_ports
          ));

    // Aim two loads at the first fill's write
    //
    // With two write ports the younger one is held into the second fill's
    // cycle, which leaves one free slot in the third fill's cycle.
    if (cfg.write_ports == 2) aim_loads(bank, 2, write, early);

    // Aim the last group so its youngest load finds both write cycles full
    aim_loads(bank, cfg.write_ports, write + fills - 2, late);
    victim = late[late.size()-1];
    settle("load_write_kill");

    foreach (missed[i]) begin
      reached(fill_cycle(missed[i]) == taken + i && fill_write_cycle(missed[i]) == write + i,
              $sformatf(
              "fill %0d taken at %0d and written at %0d",
              i,
              fill_cycle(
                  missed[i]
              ),
              fill_write_cycle(
                  missed[i]
              )
              ));
    end
    foreach (early[i]) begin
      reached(early[i].issue_cycle + cfg.lat_load == write, $sformatf(
              "early load %0d result at %0d: %s", i, write, where(early[i])));
    end
    if (early.size() == 2) begin
      expect_that(
          early[0].complete_lane == early[0].issue_port && early[0].complete_cycle == write + 1,
          $sformatf("older early load written beside the fill: %s", where(early[0])));
      expect_that(
          early[1].complete_lane == cfg.issue_width + early[1].issue_port &&
                  early[1].complete_cycle == write + 2,
          $sformatf("younger early load held one cycle: %s", where(early[1])));
    end
    for (int i = 0; i + 1 < late.size(); i++) begin
      reached(late[i].issue_cycle + cfg.lat_load == write + 1, $sformatf(
              "late load %0d result at %0d: %s", i, write + 1, where(late[i])));
      expect_that(
          late[i].complete_lane == cfg.issue_width + late[i].issue_port &&
                  late[i].complete_cycle == write + 3,
          $sformatf("older late load held one cycle: %s", where(late[i])));
    end

    // Check the victim's write kill and its replay
    expect_that(
        !issued_at(victim, write + fills - 2 - cfg.lat_load), $sformatf(
        "victim load killed, not issued at %0d: %s", write + fills - 2 - cfg.lat_load, where(victim)
        ));
    expect_that(events("write", start, now()) == 1, $sformatf(
                "%0d write kills, one expected", events("write", start, now())));
    expect_that(events("read", start, now()) == 0, "no read kill");
    expect_that(
        victim.issued && victim.completed && victim.issue_cycle > write + fills - 2 - cfg.lat_load,
        $sformatf("victim load reissued and completed: %s", where(victim)));
  endtask
endclass
