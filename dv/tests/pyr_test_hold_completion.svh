// Held write and the next direct write of one port

class pyr_test_hold_completion extends pyr_test_directed;
  function new(pyr_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    int width = cfg.issue_width;
    int bank = $urandom_range(cfg.banks - 1);
    int alu_ports[$];
    int start;
    int write;
    pyr_uop load;
    pyr_uop multiply;
    pyr_uop held;
    pyr_uop next;
    pyr_uop readers[$];
    pyr_uop group[$];

    class_ports(ALU, alu_ports);
    if (cfg.write_ports != 2 || alu_ports.size() < 2 ||
        !(cfg.lat_alu < cfg.lat_mul && cfg.lat_mul < cfg.lat_load)) begin
      fail("this scenario needs two write ports per bank, two ALU ports and rising latencies");
      return;
    end

    // Fill the bank's two slots of one write cycle
    load = make_load(0, -1, -1, bank, 1);
    phase($sformatf("load and multiply fill bank %0d, an ALU write is held", bank));
    dispatch({load});
    start = now();
    write = start + 4 + cfg.lat_load;
    wait_until(write - 5 - cfg.lat_mul);
    multiply = make(1 % cfg.threads, MUL, -1, -1, bank);
    dispatch_at(write - 4 - cfg.lat_mul, {multiply});

    // The held ALU takes the first port and its readers the other ALU ports,
    // so the last micro-op binds to the first port again and follows it. Every
    // other write goes to a bank of its own, so only the held one waits.
    wait_until(write - 5 - cfg.lat_alu);
    held = make(2 % cfg.threads, ALU, -1, -1, bank);
    group.push_back(held);
    for (int i = 1; i < alu_ports.size(); i++) begin
      readers.push_back(make(held.thread, ALU, held.dest_tag, -1, (bank + i) % cfg.banks));
      group.push_back(readers[$]);
    end
    next = make(0, ALU, -1, -1, (bank + alu_ports.size()) % cfg.banks);
    group.push_back(next);
    dispatch_at(write - 4 - cfg.lat_alu, group);
    settle("hold_completion");

    reached(
        held.issue_cycle + cfg.lat_alu == write && held.complete_lane == width + held.issue_port,
        $sformatf("held write: %s", where(held)));
    reached(next.issue_port == held.issue_port && next.issue_cycle == held.issue_cycle + 1,
            $sformatf("next result on the same port one cycle later: %s", where(next)));
    expect_that(
        held.complete_cycle == write + 2 && next.complete_cycle == write + 2 &&
                next.complete_lane == next.issue_port,
        $sformatf(
        "both complete at %0d on lanes %0d and %0d",
        write + 2,
        width + held.issue_port,
        held.issue_port
        ));
    expect_that(lane_valid(width + held.issue_port, write + 2) && lane_valid(
                held.issue_port, write + 2), "both lanes valid in the same cycle");
    foreach (readers[i])
      expect_that(readers[i].issued && readers[i].completed, $sformatf(
                  "reader of the held value: %s", where(readers[i])));
  endtask
endclass
