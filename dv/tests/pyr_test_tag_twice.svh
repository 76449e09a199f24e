// One tag read twice

class pyr_test_tag_twice extends pyr_test_directed;
  function new(pyr_tb_env env);
    super.new(env);
  endfunction

  // Dispatch a group and return its select cycle
  task run_group(pyr_uop group[$], output int select);
    dispatch(group);
    select = now() + 1;
    settle("tag_twice");
  endtask

  virtual task body();
    int bank = $urandom_range(cfg.banks - 1);
    int count = cfg.read_ports;
    int owned[8][$];
    int tags[$];
    int alu_ports[$];
    pyr_uop group[$];
    int select;

    class_ports(ALU, alu_ports);
    if (alu_ports.size() < count + 1) begin
      fail($sformatf("the build has %0d ALU ports, %0d needed", alu_ports.size(), count + 1));
      return;
    end
    phase($sformatf("writing %0d source tags in bank %0d", count, bank));
    for (int t = 0; t < cfg.threads; t++) begin
      int slots = (count - t + cfg.threads - 1) / cfg.threads;
      if (slots > 0) bank_sources(t, bank, slots, owned[t]);
    end
    for (int i = 0; i < count; i++) tags.push_back(owned[i%cfg.threads][i/cfg.threads]);

    // Fill the bank exactly, each micro-op naming its own tag twice
    for (int i = 0; i < count; i++) group.push_back(make(i % cfg.threads, ALU, tags[i], tags[i]));
    phase($sformatf("%0d micro-ops on %0d read ports", count, cfg.read_ports));
    run_group(group, select);
    reached(events("selected", select, select) == count, $sformatf(
            "%0d micro-ops selected together at %0d", count, select));
    foreach (group[i])
      expect_that(issued_at(group[i], select + 3), $sformatf("no read kill: %s", where(group[i])));
    expect_that(events("kills", select, select + 3) == 0, "no kill of any kind");

    // Name the first tag twice more; it shares the first read only with READ_SHARE
    group = {};
    for (int i = 0; i < count; i++) group.push_back(make(i % cfg.threads, ALU, tags[i], tags[i]));
    group.push_back(make(0, ALU, tags[0], tags[0]));
    phase($sformatf("%0d micro-ops with a repeated tag, READ_SHARE %0d", count + 1, cfg.read_share
          ));
    run_group(group, select);
    reached(events("selected", select, select) == count + 1, $sformatf(
            "%0d micro-ops selected together at %0d", count + 1, select));
    for (int i = 0; i < count; i++)
      expect_that(issued_at(group[i], select + 3), $sformatf("no read kill: %s", where(group[i])));
    if (cfg.read_share != 0) begin
      expect_that(issued_at(group[count], select + 3), $sformatf(
                  "shared read: %s", where(group[count])));
      expect_that(events("read", select, select + 3) == 0, "no read kill");
    end else begin
      expect_that(!issued_at(group[count], select + 3), $sformatf(
                  "no sharing, youngest killed: %s", where(group[count])));
      expect_that(events("read", select, select + 3) == 1, "one read kill");
    end
  endtask
endclass
