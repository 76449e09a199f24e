// All sixteen sources in one bank

class pyr_test_bank_all_sixteen extends pyr_test_directed;
  function new(pyr_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    int bank = $urandom_range(cfg.banks - 1);
    int width = cfg.issue_width;
    int tags[8][$];
    int alu_ports[$];
    int ports[$];
    pyr_uop group[$];
    int first_group;
    int winners;
    int select;
    int last;
    int selected;
    int kills;

    // Write two tags in the bank for every slot of each thread
    phase($sformatf("writing %0d source tags in bank %0d", 2 * width, bank));
    for (int t = 0; t < cfg.threads; t++) begin
      int slots = (width - t + cfg.threads - 1) / cfg.threads;
      if (slots > 0) bank_sources(t, bank, 2 * slots, tags[t]);
    end

    // Build one ALU micro-op per slot, two distinct bank sources each
    for (int i = 0; i < width; i++) begin
      int t = i % cfg.threads;
      group.push_back(make(t, ALU, tags[t].pop_front(), tags[t].pop_front()));
    end
    bind_ports(group, ports);
    class_ports(ALU, alu_ports);
    first_group = (alu_ports.size() < width) ? alu_ports.size() : width;
    winners = cfg.read_ports / 2;

    dispatch(group);
    select = now() + 1;
    phase($sformatf(
          "group dispatched, first select expected at %0d with %0d micro-ops", select, first_group
          ));
    settle("bank_all_sixteen");
    last = now();

    // Check the first select group against the read port rule
    reached(events("selected", select, select) == first_group, $sformatf(
            "%0d micro-ops selected together at %0d", first_group, select));
    for (int i = 0; i < first_group; i++) begin
      if (i < winners)
        expect_that(
            issued_at(group[i], select + 3) && group[i].issue_port == ports[i], $sformatf(
            "slot %0d holds a read port and issues at %0d (%s)", i, select + 3, where(group[i])));
      else
        expect_that(!issued_at(group[i], select + 3), $sformatf(
                    "slot %0d is killed for a read port (%s)", i, where(group[i])));
    end

    // The following group is killed whole
    expect_that(issues_in(select + 4) == 0, $sformatf("nothing issues at %0d", select + 4));

    // Every micro-op issues once, and every extra select is a kill
    foreach (group[i]) expect_that(group[i].issued && group[i].completed, where(group[i]));
    selected = events("selected", select, last);
    kills = events("kills", select, last);
    expect_that(selected - width == kills, $sformatf(
                "%0d selected for %0d micro-ops, %0d kills counted", selected, width, kills));
    expect_that(events("read", select, last) >= first_group - winners, $sformatf(
                "%0d read kills", events("read", select, last)));
    expect_that(width == first_group || events("group", select, last) >= 1, $sformatf(
                "%0d following-group kills", events("group", select, last)));
    expect_that(events("write", select, last) == 0 && events("miss", select, last) == 0,
                "no write or miss kills");
  endtask
endclass
