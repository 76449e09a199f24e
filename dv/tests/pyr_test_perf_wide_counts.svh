// Event counts at the issue width

class pyr_test_perf_wide_counts extends pyr_test_directed;
  // Planned micro-ops of the write scenario, in dispatch order. The offset is
  // the select cycle relative to the victims', and the bank flag marks a
  // destination in the victims' bank.
  int plan_offset[$];
  int plan_class[$];
  bit plan_in_bank[$];
  int plan_port[$];
  int plan_outcome[$];
  pyr_uop plan_uop[$];

  // Fills taken in these cycles, relative to the victims' select
  int fill_takes[$];

  localparam int DIRECT = 0;
  localparam int HELD = 1;
  localparam int KILLED = 2;

  function new(pyr_tb_env env);
    super.new(env);
  endfunction

  // Largest counts the interface allows
  //
  // The oldest micro-op of a group always gets its read ports. With four
  // read ports the second one does too, because at most three operands of the
  // group come before its last one.
  function int read_limit();
    return cfg.issue_width - ((cfg.read_ports >= 4) ? 2 : 1);
  endfunction

  // With two write ports, the hold cycle of a micro-op of the longest latency
  // has one earlier claim at most (the fill claimed in its select cycle), so
  // the oldest such micro-op keeps a slot. A full group holds one whenever a
  // port carries that class alone. Two-beat reads shift writes by a cycle, so
  // builds that have them keep the limit at W.
  function int write_limit();
    if (cfg.write_ports == 1 || cfg.read_ports == 1) return cfg.issue_width;
    for (int p = 0; p < cfg.issue_width; p++) begin
      bit longest_only = 1;
      for (int cls = 0; cls < 3; cls++)
      if (cfg.port_mask[p][cls] && cfg.latency(cls) != cfg.lat_max()) longest_only = 0;
      if (longest_only) return cfg.issue_width - 1;
    end
    return cfg.issue_width;
  endfunction

  // Read port rule applied to one group, in age order
  function int read_kills(pyr_uop group[$]);
    int used[int];
    bit counted[int];
    int kills = 0;
    foreach (group[i]) begin
      bit lost = 0;
      for (int s = 0; s < 2; s++) begin
        int tag = group[i].src_tag[s];
        if (!group[i].src_valid[s]) continue;
        if (s == 1 && group[i].src_valid[0] && group[i].src_tag[0] == tag) continue;
        if (cfg.read_share != 0 && counted.exists(tag)) continue;
        counted[tag] = 1;
        if (!used.exists(cfg.bank(tag))) used[cfg.bank(tag)] = 0;
        used[cfg.bank(tag)]++;
        if (used[cfg.bank(tag)] > cfg.read_ports) lost = 1;
      end
      if (lost) kills++;
    end
    return kills;
  endfunction

  // Destination banks away from the victims' bank, in turn
  function int spare_bank(int avoid, int index);
    return (avoid + 1 + index % (cfg.banks - 1)) % cfg.banks;
  endfunction

  // Read conflicts of a full group, then its following group
  task read_phase(int bank);
    int width = cfg.issue_width;
    int per_slot = (cfg.read_ports == 1) ? 1 : 2;
    int tags[8][$];
    pyr_uop victims[$];
    pyr_uop followers[$];
    int expected;
    int select;
    int survivors;

    // Write the source tags of every thread in one bank
    phase($sformatf("writing %0d source tags in bank %0d", per_slot * width, bank));
    for (int t = 0; t < cfg.threads; t++) begin
      int slots = (width - t + cfg.threads - 1) / cfg.threads;
      if (slots > 0) bank_sources(t, bank, per_slot * slots, tags[t]);
    end

    // Fill every issue port, every operand in the bank
    for (int slot = 0; slot < width; slot++) begin
      int t = slot % cfg.threads;
      int first = tags[t].pop_front();
      int second = (per_slot == 2) ? tags[t].pop_front() : -1;
      int cls = port_class(slot);
      if (cls == LOAD) victims.push_back(make_load(t, first, second, ANY_BANK, 1));
      else victims.push_back(make(t, cls, first, second));
    end

    // Follow with independent micro-ops on every issue port
    for (int slot = 0; slot < width; slot++) begin
      int cls = port_class(slot);
      int t = slot % cfg.threads;
      if (cls == LOAD) followers.push_back(make_load(t, -1, -1, spare_bank(bank, slot), 1));
      else followers.push_back(make(t, cls, -1, -1, spare_bank(bank, slot)));
    end
    expected = read_kills(victims);
    reached(expected == read_limit(), $sformatf(
            "read rule gives %0d kills for the group, the largest the interface allows is %0d",
            expected,
            read_limit()
            ));

    phase($sformatf(
          "%0d micro-ops read bank %0d, %0d expected to lose a read port", width, bank, expected));
    dispatch(victims);
    select = now() + 1;
    dispatch_at(select, followers);
    settle("perf_wide_counts read phase");

    // Check both groups, and the losers and followers killed in the read cycle
    selects_full(select);
    survivors = 0;
    foreach (victims[i]) if (issued_at(victims[i], select + 3)) survivors++;
    expect_that(survivors == width - expected, $sformatf(
                "%0d of %0d issue at %0d", survivors, width, select + 3));
    foreach (followers[i])
      expect_that(!issued_at(followers[i], select + 4), $sformatf(
                  "follower in the killed group: %s", where(followers[i])));
    expect_counts(select + 2, expected, 0, width, 0, "read phase");
    foreach (victims[i])
      expect_that(victims[i].completed, $sformatf("victim completes: %s", where(victims[i])));
    foreach (followers[i])
      expect_that(followers[i].completed, $sformatf("follower completes: %s", where(followers[i])));
  endtask

  // Issued in a cycle and written from the result port or the hold register
  function bit written(pyr_uop u, int issue, bit held);
    int lane = held ? cfg.issue_width + u.issue_port : u.issue_port;
    int write = issue + cfg.latency(u.cls) + int'(held);
    return issued_at(u, issue) && u.complete_lane == lane && u.complete_cycle == write + 1;
  endfunction

  // Whole groups selected in two cycles
  function void selects_full(int select);
    for (int cycle = select; cycle <= select + 1; cycle++) begin
      int count = events("selected", cycle, cycle);
      reached(count == cfg.issue_width, $sformatf(
              "perf_selected counts %0d at %0d, expected %0d", count, cycle, cfg.issue_width));
    end
  endfunction

  // Compare the kill counts of one cycle with the expected ones
  function void expect_counts(int cycle, int read, int write, int group, int miss, string what);
    int seen[4];
    seen = '{
        events("read", cycle, cycle),
        events("write", cycle, cycle),
        events("group", cycle, cycle),
        events("miss", cycle, cycle)
    };
    expect_that(seen[0] == read && seen[1] == write && seen[2] == group && seen[3] == miss,
                $sformatf(
                "%s: kills of cycle %0d are read %0d write %0d group %0d miss %0d, expected %0d %0d %0d %0d",
                what,
                cycle,
                seen[0],
                seen[1],
                seen[2],
                seen[3],
                read,
                write,
                group,
                miss
                ));
  endfunction

  // Write scenario plans
  function void plan_add(int offset, int cls, bit in_bank);
    plan_offset.push_back(offset);
    plan_class.push_back(cls);
    plan_in_bank.push_back(in_bank);
  endfunction

  function void plan_victims();
    for (int p = 0; p < cfg.issue_width; p++) plan_add(0, port_class(p), 1);
  endfunction

  // Ports, latencies and bank ports a plan was drawn up for
  function bit build_is(int width, bit [23:0] classes, int alu, int mul, int load, int reads,
                        int writes);
    if (cfg.issue_width != width || cfg.read_ports != reads || cfg.write_ports != writes) return 0;
    if (cfg.lat_alu != alu || cfg.lat_mul != mul || cfg.lat_load != load) return 0;
    for (int p = 0; p < width; p++) if (cfg.port_mask[p] != int'(classes[3*p+:3])) return 0;
    return 1;
  endfunction

  // Earlier writes fill the victims' write cycles and hold cycles
  //
  // Each plan keeps result ports apart and leaves no earlier micro-op killed.
  // The fill write lag is that of fill_lag().
  function bit choose_plan();
    if (build_is(8, 24'o44211111, 1, 3, 4, 4, 2)) begin
      // Pairs of loads fill the ALU cycles and the multiply's write cycle, and
      // the last pair overflows into its hold cycle beside a fill. Keep an
      // earlier micro-op from holding into a cycle that a younger one of its
      // group writes directly, because the block kills it there instead of
      // holding it (write_hold_order).
      fill_takes = {-3, -2, -1};
      for (int offset = -3; offset <= -1; offset++) begin
        plan_add(offset, LOAD, 1);
        plan_add(offset, LOAD, 1);
      end
      plan_victims();
      for (int p = 0; p < cfg.issue_width; p++) plan_add(1, port_class(p), 0);
      return 1;
    end
    if (build_is(2, 24'o53, 1, 3, 4, 1, 1)) begin
      // A fill and a multiply take the single slot of both ALU cycles. The
      // follower on port 0 is a multiply, because an ALU would meet the
      // earlier multiply's result.
      fill_takes = {-6};
      plan_add(-1, MUL, 1);
      plan_victims();
      plan_add(1, MUL, 0);
      plan_add(1, ALU, 0);
      return 1;
    end
    if (build_is(4, 24'o4311, 1, 5, 3, 2, 2)) begin
      // Multiplies on port 2 and loads fill the four cycles with three fills.
      // ALU micro-ops on ports 0 and 1 keep the queue balanced, so that the
      // third victim ALU binds to port 2.
      fill_takes = {-6, -4, -3};
      plan_add(-3, ALU, 0);
      plan_add(-3, ALU, 0);
      plan_add(-3, MUL, 1);
      for (int offset = -2; offset <= -1; offset++) begin
        plan_add(offset, ALU, 0);
        plan_add(offset, ALU, 0);
        plan_add(offset, MUL, 1);
        plan_add(offset, LOAD, 1);
      end
      plan_victims();
      plan_add(1, ALU, 0);
      plan_add(1, ALU, 0);
      plan_add(1, MUL, 0);
      plan_add(1, LOAD, 0);
      return 1;
    end
    return 0;
  endfunction

  // Port binding of the plan
  //
  // An entry is queued from its dispatch, the cycle before its select, to
  // the end of its read stage, two cycles after its select.
  function void bind_plan();
    plan_port = {};
    foreach (plan_offset[i]) begin
      int best = -1;
      int queued[8];
      foreach (queued[p]) queued[p] = 0;
      for (int j = 0; j < i; j++) begin
        if (plan_offset[j] == plan_offset[i] || plan_offset[j] + 2 >= plan_offset[i] - 1)
          queued[plan_port[j]]++;
      end
      for (int p = 0; p < cfg.issue_width; p++) begin
        if (cfg.port_mask[p][plan_class[i]] && (best < 0 || queued[p] < queued[best])) best = p;
      end
      plan_port.push_back(best);
    end
  endfunction

  // Issue ports and result ports of the plan never meet
  function bit plan_ports_apart();
    foreach (plan_offset[i]) begin
      for (int j = 0; j < i; j++) begin
        int result_i = plan_offset[i] + cfg.latency(plan_class[i]);
        int result_j = plan_offset[j] + cfg.latency(plan_class[j]);
        if (plan_port[i] != plan_port[j]) continue;
        if (plan_offset[i] == plan_offset[j] || result_i == result_j) return 0;
      end
    end
    return 1;
  endfunction

  // Write slot rule applied to the victims' bank
  //
  // Fills claim in the cycle after they are taken, groups in their
  // arbitration cycle and in age order. A loser takes the next cycle's slot
  // if one is free. Write cycles are relative to the victims' select.
  function void claim_slots();
    int claims[int];
    int next_fill = 0;
    int arbitration;
    plan_outcome = {};
    foreach (plan_offset[i]) plan_outcome.push_back(DIRECT);
    foreach (plan_offset[i]) begin
      int write;
      arbitration = plan_offset[i] + 1;
      while (next_fill < fill_takes.size() && fill_takes[next_fill] + 1 <= arbitration) begin
        int cycle = fill_takes[next_fill] + fill_lag();
        if (!claims.exists(cycle)) claims[cycle] = 0;
        claims[cycle]++;
        next_fill++;
      end
      if (!plan_in_bank[i]) continue;
      write = plan_offset[i] + 3 + cfg.latency(plan_class[i]);
      if (!claims.exists(write)) claims[write] = 0;
      if (!claims.exists(write + 1)) claims[write+1] = 0;
      if (claims[write] < cfg.write_ports) begin
        claims[write]++;
      end else if (claims[write+1] < cfg.write_ports) begin
        claims[write+1]++;
        plan_outcome[i] = HELD;
      end else begin
        plan_outcome[i] = KILLED;
      end
    end
  endfunction

  // Write conflicts of a full group, then its following group
  task write_phase(int bank);
    int width = cfg.issue_width;
    int expected = 0;
    int early_kills = 0;
    int select;
    int offset;
    pyr_uop fills[$];
    pyr_uop group[$];

    if (!choose_plan()) begin
      fail("no write plan for this build, only default, t1b4 and t2b8 have one");
      return;
    end

    // Apply the binding and write slot rules to the plan
    bind_plan();
    claim_slots();
    foreach (plan_offset[i]) begin
      if (plan_offset[i] == 0 && plan_outcome[i] == KILLED) expected++;
      if (plan_offset[i] < 0 && plan_outcome[i] == KILLED) early_kills++;
    end
    reached(plan_ports_apart() && early_kills == 0,
            "plan keeps ports apart and kills no earlier micro-op");
    reached(expected == write_limit(), $sformatf(
            "write rule gives %0d kills for the group, the largest the interface allows is %0d",
            expected,
            write_limit()
            ));

    // Dispatch missed loads whose fills are taken at the planned cycles
    select = now() + 30;
    phase($sformatf(
          "bank %0d: %0d fills, %0d earlier micro-ops, victims selected at %0d, %0d to be killed",
          bank,
          fill_takes.size(),
          plan_offset.size() - 2 * width,
          select,
          expected
          ));
    foreach (fill_takes[i]) begin
      int dispatched = select - 22 + i;
      int delay = select + fill_takes[i] - (dispatched + 4 + cfg.lat_load);
      if (delay < 0) fail($sformatf("fill %0d cannot be taken at %0d", i, select + fill_takes[i]));
      fills.push_back(make_load(i % cfg.threads, -1, -1, bank, 0, delay));
    end
    foreach (fills[i]) dispatch_at(select - 22 + i, {fills[i]});

    // Dispatch the earlier micro-ops, victims and followers, one group per cycle
    foreach (plan_offset[i]) begin
      int t = i % cfg.threads;
      int dest = plan_in_bank[i] ? bank : spare_bank(bank, i);
      if (plan_class[i] == LOAD) plan_uop.push_back(make_load(t, -1, -1, dest, 1));
      else plan_uop.push_back(make(t, plan_class[i], -1, -1, dest));
    end
    offset = plan_offset[0];
    foreach (plan_offset[i]) begin
      group.push_back(plan_uop[i]);
      if (i + 1 == plan_offset.size() || plan_offset[i+1] != offset) begin
        dispatch_at(select + offset - 1, group);
        group = {};
        if (i + 1 < plan_offset.size()) offset = plan_offset[i+1];
      end
    end
    settle("perf_wide_counts write phase");

    // Check the setup against the plan
    foreach (fills[i])
      reached(fill_cycle(fills[i]) == select + fill_takes[i], $sformatf(
              "fill taken at %0d, planned %0d", fill_cycle(fills[i]), select + fill_takes[i]));
    foreach (plan_offset[i]) begin
      pyr_uop u = plan_uop[i];
      int issue = select + plan_offset[i] + 3;
      bit held = plan_outcome[i] == HELD;
      string how = held ? "held" : "direct";
      if (plan_offset[i] < 0) begin
        reached(issued_at(u, issue) && u.issue_port == plan_port[i], $sformatf(
                "earlier write on port %0d at %0d: %s", plan_port[i], issue, where(u)));
        if (plan_in_bank[i])
          expect_that(written(u, issue, held), $sformatf(
                      "%s write in bank %0d: %s", how, bank, where(u)));
      end else begin
        expect_that(u.issue_port == plan_port[i], $sformatf(
                    "bound to port %0d: %s", plan_port[i], where(u)));
      end
    end
    selects_full(select);
    early_kills = events("kills", select - 24, select + 1);
    expect_that(early_kills == 0, $sformatf(
                "no kills before the victims' read cycle, %0d counted", early_kills));

    // Check the victims and followers killed in the read cycle
    foreach (plan_offset[i]) begin
      pyr_uop u = plan_uop[i];
      if (plan_offset[i] == 0 && plan_outcome[i] == KILLED)
        expect_that(!issued_at(u, select + 3), $sformatf("victim killed: %s", where(u)));
      if (plan_offset[i] == 0 && plan_outcome[i] == HELD)
        expect_that(written(u, select + 3, 1), $sformatf("victim held: %s", where(u)));
      if (plan_offset[i] == 1)
        expect_that(!issued_at(u, select + 4), $sformatf("follower killed: %s", where(u)));
      expect_that(u.completed, $sformatf("completes: %s", where(u)));
    end
    expect_counts(select + 2, 0, expected, width, 0, "write phase");
  endtask

  virtual task body();
    int bank = $urandom_range(cfg.banks - 1);
    phase($sformatf(
          "largest counts: selected %0d, read %0d, write %0d, group %0d",
          cfg.issue_width,
          read_limit(),
          write_limit(),
          cfg.issue_width
          ));

    // Use another bank for the writes, because the source tags fill the read bank
    read_phase(bank);
    write_phase(other_bank(bank));
  endtask
endclass
