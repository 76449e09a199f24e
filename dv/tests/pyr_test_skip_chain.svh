// Back-to-back ALU chains on the bypass

class pyr_test_skip_chain extends pyr_test_directed;
  localparam int LINKS = 6;

  function new(pyr_tb_env env);
    super.new(env);
  endfunction

  // Two chains behind a missed load, chain A writing the bank that chain B reads
  //
  // Every operand of chain A comes off the bypass and takes no read port, so
  // the one read of chain B in that bank never meets a second reader. The
  // chains are dispatched once the load has resolved, so that each group is
  // split over both ports.
  //
  // With one read port per bank, the head of chain B is a two-beat read when
  // the load's destination shares a bank with its other source. The beat is
  // fixed at dispatch from the source banks, so the fill serving that operand
  // does not save it, and chain B then starts one cycle after chain A.
  task chains(int bank, int gate_bank);
    int tags[$];
    int other = (bank + 1) % cfg.banks;
    pyr_uop gate;
    pyr_uop chain[2][LINKS];
    int select;
    bit head_beats;
    int start;
    int first;
    int last;
    int read_kills;
    int group_kills;
    string heads;

    bank_sources(0, bank, 1, tags);
    phase($sformatf(
          "chain A writes bank %0d, chain B reads tag %0d there, load writes bank %0d",
          bank,
          tags[0],
          gate_bank
          ));
    gate = make_load(0, -1, -1, gate_bank, 0, 30);
    dispatch({gate});
    select = now() + 1;
    wait_until(select + 8);
    for (int link = 0; link < LINKS; link++) begin
      int source[2];
      foreach (source[c]) source[c] = (link == 0) ? gate.dest_tag : chain[c][link-1].dest_tag;
      chain[0][link] = make(0, ALU, source[0], -1, bank);
      chain[1][link] = make(0, ALU, source[1], tags[0], other);
      dispatch({chain[0][link], chain[1][link]});
    end
    settle("skip_chain");

    // Predict the head of chain B from its source banks
    head_beats = cfg.read_ports == 1 && gate.dest_tag != tags[0] &&
        cfg.bank(gate.dest_tag) == cfg.bank(tags[0]);
    start = chain[0][0].issue_cycle - chain[1][0].issue_cycle;
    heads = $sformatf("%s and %s", where(chain[0][0]), where(chain[1][0]));

    // Both chains run side by side on the two ports, one link per cycle each
    reached(fill_cycle(gate) >= 0, $sformatf("gate load missed: %s", where(gate)));
    if (gate_bank == bank && cfg.read_ports == 1)
      reached(head_beats, $sformatf("two-beat head of chain B: %s", heads));
    expect_that(chain[0][0].issued && chain[1][0].issued && start == (head_beats ? -1 : 0),
                $sformatf("chain B starts %0d cycles after chain A: %s", -start, heads));
    if (head_beats)
      expect_that(port_quiet(chain[1][0].issue_port, chain[1][0].issue_cycle - 1), $sformatf(
                  "port of chain B quiet before its two-beat head: %s", heads));
    for (int link = 1; link < LINKS; link++) begin
      foreach (chain[c])
      expect_that(
          chain[c][link].issued
                && chain[c][link].issue_cycle == chain[c][link-1].issue_cycle + cfg.lat_alu,
          $sformatf("chain %0d link %0d follows its producer: %s", c, link, where(chain[c][link])));
    end

    // No operand of either chain loses a read port
    first = chain[0][0].issue_cycle - 4;
    last  = chain[1][LINKS-1].issue_cycle + 1;
    if (chain[0][LINKS-1].issue_cycle + 1 > last) last = chain[0][LINKS-1].issue_cycle + 1;
    read_kills  = events("read", first, last);
    group_kills = events("group", first, last);
    expect_that(read_kills == 0 && group_kills == 0, $sformatf(
                "%0d read kills and %0d following-group kills in cycles %0d to %0d",
                read_kills,
                group_kills,
                first,
                last
                ));
    foreach (chain[c])
      foreach (chain[c][link])
        expect_that(chain[c][link].completed, $sformatf(
                    "chain %0d link %0d completes: %s", c, link, where(chain[c][link])));
  endtask

  virtual task body();
    if (cfg.bypass_skip == 0 || cfg.lat_alu != 1 || cfg.issue_width != 2 || cfg.threads != 1) begin
      fail("this scenario needs bypass skip, single-cycle ALU, one thread and two issue ports");
      return;
    end

    // Place the load's destination in chain B's read bank, then away from both chains
    for (int bank = 0; bank < cfg.banks; bank++) begin
      chains(bank, bank);
      chains(bank, (bank + 2) % cfg.banks);
    end
  endtask
endclass
