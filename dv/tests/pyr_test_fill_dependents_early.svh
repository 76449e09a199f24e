// Fill dependents at the first two select cycles

class pyr_test_fill_dependents_early extends pyr_test_directed;
  function new(pyr_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    int alu_ports[$];
    int mul_ports[$];
    int load_ports[$];
    pyr_uop load;
    pyr_uop first[$];
    pyr_uop second;
    pyr_uop group[$];
    int select;
    int write;

    class_ports(ALU, alu_ports);
    class_ports(MUL, mul_ports);
    class_ports(LOAD, load_ports);
    load = make_load(0, -1, -1, ANY_BANK, 0, 8);
    phase("missed load; dependents wait for its fill");
    dispatch({load});
    select = now() + 1;

    // Dispatch after the miss, so only the fill's broadcast can wake them
    wait_until(select + cfg.lat_load + 3);
    foreach (alu_ports[i]) first.push_back(make(0, ALU, load.dest_tag));
    if (mul_ports.size() > 0 && !cfg.port_mask[mul_ports[0]][ALU])
      first.push_back(make(0, MUL, load.dest_tag));
    if (load_ports.size() > 0 && !cfg.port_mask[load_ports[0]][ALU])
      first.push_back(make_load(0, load.dest_tag, -1, ANY_BANK, 1));
    second = make(0, ALU, load.dest_tag);
    group  = first;
    group.push_back(second);
    dispatch_at(select + cfg.lat_load + 4, group);
    settle("fill_dependents_early");

    write = fill_write_cycle(load);
    reached(write > select + cfg.lat_load + 4 + FILL_LEAD, $sformatf(
            "fill written at %0d, after the dependents were queued", write));
    foreach (first[i])
      expect_that(issued_at(first[i], write + 4 - FILL_LEAD), $sformatf(
                  "selected one cycle after the fill's broadcast: %s", where(first[i])));
    expect_that(issued_at(second, write + 5 - FILL_LEAD
                ) && second.issue_port == first[0].issue_port, $sformatf(
                "selected two cycles after the fill's broadcast: %s", where(second)));
    expect_that(events("kills", select, now()) == 0, "no kill");
  endtask
endclass
