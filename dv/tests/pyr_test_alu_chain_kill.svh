// Conflict kill inside back-to-back ALU chains

class pyr_test_alu_chain_kill extends pyr_test_directed;
  function new(pyr_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    int bank = $urandom_range(cfg.banks - 1);
    int tags[8][$];
    pyr_uop chain[3][4];
    pyr_uop mul_head;
    pyr_uop mul_reader;
    pyr_uop group[$];
    int thread[3];
    int select;

    if (cfg.threads < 4 || cfg.read_ports != 4) begin
      fail("this scenario needs four threads and four read ports per bank");
      return;
    end
    for (int t = 0; t < 4; t++) bank_sources(t, bank, (t == 3) ? 2 : 1, tags[t]);

    // Chains run in threads 1, 2 and 0; thread 3 adds two multiplies
    thread = '{1, 2, 0};
    foreach (thread[c]) chain[c][0] = make(thread[c], ALU);
    mul_head   = make(3, MUL);
    mul_reader = make(3, MUL, tags[3][0], tags[3][1]);

    // The second links read the bank after the multiply, so the last one loses
    foreach (thread[c])
      chain[c][1] = make(thread[c], ALU, chain[c][0].dest_tag, tags[thread[c]][0]);
    group = {
      chain[0][0],
      chain[1][0],
      chain[2][0],
      mul_head,
      mul_reader,
      chain[0][1],
      chain[1][1],
      chain[2][1]
    };
    phase($sformatf("three ALU chains, bank %0d read by five operands at the second link", bank));
    dispatch(group);
    select = now() + 1;

    group  = {};
    for (int link = 2; link < 4; link++) begin
      foreach (thread[c]) begin
        chain[c][link] = make(thread[c], ALU, chain[c][link-1].dest_tag);
        group.push_back(chain[c][link]);
      end
    end
    dispatch_at(select, group);
    settle("alu_chain_kill");

    // Heads and the multiplies issue as selected
    foreach (thread[c])
      reached(issued_at(chain[c][0], select + 3), $sformatf("head %s", where(chain[c][0])));
    reached(issued_at(mul_head, select + 3), $sformatf("multiply %s", where(mul_head)));
    reached(issued_at(mul_reader, select + 4) && issued_at(chain[0][1], select + 4) && issued_at(
            chain[1][1], select + 4), $sformatf("read port winners issue at %0d", select + 4));

    // The losing link is killed, its following group too
    reached(!issued_at(chain[2][1], select + 4), $sformatf(
            "thread %0d second link killed: %s", thread[2], where(chain[2][1])));
    expect_that(events("read", select + 1, select + 3) >= 1, $sformatf(
                "%0d read kills", events("read", select + 1, select + 3)));
    foreach (thread[c])
      expect_that(
          !issued_at(chain[c][2], select + 5), $sformatf(
          "third link of thread %0d is in the killed group: %s", thread[c], where(chain[c][2])));
    expect_that(events("group", select + 2, select + 4) >= 3, $sformatf(
                "%0d following-group kills", events("group", select + 2, select + 4)));

    // Wakeups of the killed links are withdrawn
    foreach (thread[c])
      expect_that(!issued_at(chain[c][3], select + 6), $sformatf(
                  "fourth link of thread %0d waits: %s", thread[c], where(chain[c][3])));

    // Every link issues once, after its producer
    foreach (thread[c]) begin
      for (int link = 1; link < 4; link++)
      expect_that(
          chain[c][link].issued && chain[c][link].issue_cycle >
                    chain[c][link-1].issue_cycle && chain[c][link].completed,
          $sformatf("link %0d %s", link, where(chain[c][link])));
    end
  endtask
endclass
