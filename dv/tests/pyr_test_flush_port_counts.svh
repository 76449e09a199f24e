// Port binding after many flushes at select

class pyr_test_flush_port_counts extends pyr_test_flush_base;
  int flushed_by_class[3];

  function new(pyr_tb_env env);
    super.new(env);
  endfunction

  // A class the port carries, drawn at random
  function int random_class(int port);
    int carried[$];
    for (int cls = ALU; cls <= LOAD; cls++) if (cfg.port_mask[port][cls]) carried.push_back(cls);
    return carried[$urandom_range(carried.size()-1)];
  endfunction

  // A full group of random threads, flushing one thread's share at select
  task storm_round();
    pyr_uop group[$];
    pyr_uop first;
    int thread = $urandom_range(cfg.threads - 1);
    int select;
    for (int slot = 0; slot < cfg.issue_width; slot++) begin
      int owner = ($urandom_range(1) == 0) ? thread : $urandom_range(cfg.threads - 1);
      int cls = random_class($urandom_range(cfg.issue_width - 1));
      if (cls == LOAD) group.push_back(make_load(owner, -1, -1, ANY_BANK, 1));
      else group.push_back(make(owner, cls));
      if (owner == thread && first == null) first = group[$];
    end
    dispatch_within(group, 40, "flush storm");
    select = now() + 1;
    if (first == null) return;
    flush_at(select, thread, rob_before(first));
    foreach (group[i]) if (group[i].removed) flushed_by_class[group[i].cls]++;
  endtask

  // Groups into an empty queue must bind by the fewest queued micro-ops
  task check_binding(int classes[$], string what);
    pyr_uop group[$];
    int ports[$];
    bit bound = 1;
    string seen = "";
    foreach (classes[i]) begin
      int thread = $urandom_range(cfg.threads - 1);
      if (classes[i] == LOAD) group.push_back(make_load(thread, -1, -1, ANY_BANK, 1));
      else group.push_back(make(thread, classes[i]));
    end
    bind_ports(group, ports);
    dispatch(group);
    settle("flush_port_counts");
    foreach (group[i]) begin
      bound &= group[i].issue_port == ports[i];
      seen = {seen, $sformatf(" %0d/%0d", group[i].issue_port, ports[i])};
    end
    expect_that(bound, $sformatf(
                "%s binds as into an empty queue, port seen/expected:%s", what, seen));
  endtask

  virtual task body();
    int rounds = 300;
    int window = 400;
    int classes[$];
    int start;

    // Flush at select on every port, many times
    phase($sformatf("%0d groups with one thread's micro-ops flushed at select", rounds));
    for (int round = 0; round < rounds; round++) begin
      storm_round();
      if (round % 50 == 49)
        phase($sformatf(
              "%0d rounds, flushed ALU %0d, multiply %0d, load %0d",
              round + 1,
              flushed_by_class[ALU],
              flushed_by_class[MUL],
              flushed_by_class[LOAD]
              ));
    end
    settle("flush_port_counts");
    for (int cls = ALU; cls <= LOAD; cls++)
      reached(flushed_by_class[cls] > 20, $sformatf(
              "%0d micro-ops of class %0d flushed at select", flushed_by_class[cls], cls));

    // Exact binding into the empty queue
    for (int slot = 0; slot < cfg.issue_width; slot++) classes.push_back(port_class(slot));
    check_binding(classes, "one micro-op per port");
    for (int cls = ALU; cls <= LOAD; cls++) begin
      classes = {};
      for (int slot = 0; slot < cfg.issue_width; slot++) classes.push_back(cls);
      check_binding(classes, $sformatf("full group of class %0d", cls));
    end
    for (int round = 0; round < 4; round++) begin
      classes = {};
      for (int slot = 0; slot < cfg.issue_width; slot++)
      classes.push_back(random_class($urandom_range(cfg.issue_width - 1)));
      check_binding(classes, $sformatf("mixed group %0d", round));
    end

    // Random traffic must reach every port
    phase($sformatf("random traffic for %0d cycles", 2 * window));
    traffic(1);
    wait_cycles(window);
    start = now();
    wait_cycles(window);
    traffic(0);
    settle("flush_port_counts");
    for (int p = 0; p < cfg.issue_width; p++)
      expect_that(port_issues(p, start, start + window) > window / 20, $sformatf(
                  "port %0d (mask %0d) issued %0d micro-ops in cycles %0d..%0d",
                  p,
                  cfg.port_mask[p],
                  port_issues(
                      p, start, start + window
                  ),
                  start,
                  start + window
                  ));
  endtask
endclass
