// Flush in the select cycle of a younger micro-op

class pyr_test_flush_at_select extends pyr_test_directed;
  function new(pyr_tb_env env);
    super.new(env);
  endfunction

  // Select micro-ops of every class in one cycle, flushing thread 0 then or not
  task select_group(bit flushed);
    pyr_uop older;
    pyr_uop victims[$];
    pyr_uop others[$];
    pyr_uop group[$];
    int select;
    string label = flushed ? "flush at select" : "without a flush";

    older   = make(0, ALU);
    victims = {make(0, ALU), make(0, MUL), make_load(0, -1, -1, ANY_BANK, 1)};
    others  = {make(1, ALU), make(2, ALU), make_load(3 % cfg.threads, -1, -1, ANY_BANK, 1)};
    group   = {older, victims[0], others[0], victims[1], others[1], victims[2], others[2]};
    phase(label);
    dispatch(group);
    select = now() + 1;
    if (flushed) flush_at(select, 0, older.rob);
    settle("flush_at_select");

    reached(issued_at(older, select + 3), $sformatf("%s: older micro-op %s", label, where(older)));
    foreach (others[i])
      expect_that(issued_at(others[i], select + 3) && others[i].completed, $sformatf(
                  "%s: other thread issues as selected: %s", label, where(others[i])));
    foreach (victims[i]) begin
      if (flushed)
        expect_that(issue_count(0, victims[i].rob, select, now()) == 0 && !victims[i].completed,
                    $sformatf(
                    "%s: class %0d micro-op of thread 0 never issues", label, victims[i].cls));
      else
        reached(issued_at(victims[i], select + 3), $sformatf(
                "%s: class %0d micro-op selected at %0d: %s",
                label,
                victims[i].cls,
                select,
                where(
                    victims[i]
                )
                ));
    end
  endtask

  virtual task body();
    if (cfg.threads < 4) begin
      fail("this scenario needs four threads");
      return;
    end
    select_group(0);
    for (int round = 0; round < 3; round++) select_group(1);

    // Reuse the freed entries with other threads' traffic; the final check
    // finds any micro-op lost on the way
    phase("random traffic on threads 1 to 3");
    env.traffic.thread_mask = 'he;
    traffic(1);
    wait_cycles(400);
    traffic(0);
    settle("flush_at_select");
  endtask
endclass
