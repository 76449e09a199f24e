// Miss kills of two whole groups in one cycle

class pyr_test_miss_kill_count extends pyr_test_directed;
  function new(pyr_tb_env env);
    super.new(env);
  endfunction

  // One dependent of the load on every issue port
  function void dependent_group(pyr_uop load, output pyr_uop group[$]);
    group = {};
    for (int slot = 0; slot < cfg.issue_width; slot++) begin
      int cls = port_class(slot);
      if (cls == LOAD) group.push_back(make_load(0, load.dest_tag, -1, ANY_BANK, 1));
      else group.push_back(make(0, cls, load.dest_tag));
    end
  endfunction

  virtual task body();
    int width = cfg.issue_width;
    int saturated = (1 << $clog2(width + 1)) - 1;
    int expected = 2 * width;
    pyr_uop load;
    pyr_uop first[$];
    pyr_uop second[$];
    pyr_uop dependents[$];
    int select;
    int applied;
    int first_select;
    int killed;

    // Dependents on every port in two groups, so each port has two
    load = make_load(0, -1, -1, ANY_BANK, 0, 8);
    dependent_group(load, first);
    dependent_group(load, second);
    phase($sformatf("a load that misses and %0d dependents, two on every issue port", expected));
    dispatch({load});
    select = now() + 1;
    dispatch_at(select, first);
    dispatch_at(select + 1, second);
    settle("miss_kill_count");

    // The first group goes at the load's broadcast, the second a cycle later,
    // and the miss applied three cycles after the broadcast kills both
    first_select = select + cfg.lat_load;
    applied = select + cfg.lat_load + 2;
    dependents = {first, second};
    killed = 0;
    foreach (dependents[i]) begin
      if (issue_count(0, dependents[i].rob, first_select + 3, first_select + 4) == 0) killed++;
    end
    reached(issued_at(load, select + 3) && load.load_hit == 0, $sformatf("load %s", where(load)));
    reached(events("selected", first_select, first_select) == width && events(
            "selected", first_select + 1, first_select + 1) == width, $sformatf(
            "%0d dependents selected at %0d and %0d", 2 * width, first_select, first_select + 1));
    reached(killed == expected, $sformatf(
            "%0d of %0d dependents kept off their issue ports", killed, expected));
    expect_that(events("read", applied, applied) + events("write", applied, applied) + events(
                "group", applied, applied) == 0, "no conflict kills in the miss cycle");
    expect_that(events("miss", applied, applied) == expected, $sformatf(
                "perf_kill_miss counts %0d kills of cycle %0d, expected %0d (a %0d-bit count saturates at %0d)",
                events(
                    "miss", applied, applied
                ),
                applied,
                expected,
                $clog2(
                    width + 1
                ),
                saturated
                ));
    foreach (dependents[i])
      expect_that(dependents[i].completed && dependents[i].issue_cycle > fill_cycle(load),
                  $sformatf("dependent reissued after the fill: %s", where(dependents[i])));
  endtask
endclass
