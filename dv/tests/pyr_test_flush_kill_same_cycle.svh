// Flush in the cycle of a conflict kill

class pyr_test_flush_kill_same_cycle extends pyr_test_directed;
  int tags[8][$];

  function new(pyr_tb_env env);
    super.new(env);
  endfunction

  // Run the conflict once, with a flush offset cycles after select or none
  task conflict(int offset);
    pyr_uop blocker[2];
    pyr_uop older;
    pyr_uop victim;
    pyr_uop younger;
    pyr_uop other;
    int select;
    string label = (offset < 0) ? "without a flush" : $sformatf("flush at select + %0d", offset);

    // The victim loses the bank; two consumers land in the following group
    blocker[0] = make(1, ALU, tags[1][0], tags[1][1]);
    blocker[1] = make(2, ALU, tags[2][0], tags[2][1]);
    older = make(0, ALU);
    victim = make(0, ALU, tags[0][0]);
    younger = make(0, ALU, older.dest_tag);
    other = make(1, ALU, blocker[0].dest_tag);
    phase($sformatf("conflict %s", label));
    dispatch({blocker[0], blocker[1], older, victim, younger, other});
    select = now() + 1;
    if (offset >= 0) begin
      wait_until(select + offset - 1);
      flush_at(select + offset, 0, older.rob);
    end
    settle("flush_kill_same_cycle");

    reached(issued_at(blocker[0], select + 3) && issued_at(blocker[1], select + 3) && issued_at(
            older, select + 3), $sformatf("%s: read port winners issue", label));
    if (offset < 0) begin
      reached(!issued_at(victim, select + 3) && events("read", select + 1, select + 2) >= 1,
              $sformatf("victim killed for a read port: %s", where(victim)));
      reached(!issued_at(younger, select + 4) && !issued_at(other, select + 4),
              "both consumers killed in the following group");
      expect_that(victim.completed && younger.completed && other.completed,
                  "every killed micro-op reissues and completes");
      return;
    end
    expect_that(issue_count(0, victim.rob, select, now()) == 0 && !victim.completed, $sformatf(
                "%s: killed victim is flushed, never issues or completes", label));
    expect_that(issue_count(0, younger.rob, select + 1, now()) == 0 && !younger.completed,
                $sformatf("%s: younger consumer of the flushed thread never issues", label));
    expect_that(other.issued && other.completed, $sformatf(
                "%s: other thread's consumer reissues: %s", label, where(other)));
  endtask

  virtual task body();
    int bank = $urandom_range(cfg.banks - 1);
    if (cfg.read_ports != 4 || cfg.threads < 3) begin
      fail("this scenario needs four read ports per bank and three threads");
      return;
    end
    for (int t = 0; t < 3; t++) bank_sources(t, bank, (t == 0) ? 1 : 2, tags[t]);

    // Show the kill first, then flush around it; offset 2 is the kill cycle
    conflict(-1);
    for (int offset = 1; offset <= 3; offset++) conflict(offset);
  endtask
endclass
