// Sources naming their own slot's destination

class pyr_ren_test_src_own_dest extends pyr_ren_test_directed;
  function new(pyr_ren_env env);
    super.new(env);
  endfunction

  // Check one group against the mapping held before it
  task run_group(pyr_ren_uop uops[$], string what);
    pyr_ren_uop writers[];
    pyr_ren_group g;
    pyr_ren_shown seen;
    map_before(0, writers);
    offer(0, uops, g);
    wait_shown(g);
    expect_sources(g, writers, what);
    seen = shown_of(g);
    if (seen == null) return;

    // Check that no source sees the tag of its own slot
    foreach (g.uops[i]) begin
      for (int s = 0; s < 2; s++) begin
        if (!g.uops[i].src_valid[s] || !g.uops[i].dest_valid) continue;
        expect_that(seen.src_tag[i][s] != seen.dest_tag[i], $sformatf(
                    "%s: slot %0d src%0d differs from its own destination", what, i, s));
      end
    end
  endtask

  virtual task body();
    pyr_ren_uop uops[$];
    keep_shown();
    phase("boot thread 0");
    boot(0);

    // Name r7 in both sources and the destination, then chain r7 and r8
    phase("own destination in slot 0 and after an earlier writer");
    uops = {op(7, 7, 7), op(7, 8, 8), op(8, -1, 8)};
    for (int i = 3; i < cfg.width; i++) begin
      bit odd = i % 2 == 1;
      uops.push_back(op(odd ? 7 : 8, 9, odd ? 7 : 9));
    end
    run_group(uops, "mixed group");
    auto_execute(1);
    auto_commit(1);
    wait_idle();
    auto_execute(0);
    auto_commit(0);

    // Read and write one register in each slot, with no earlier writer
    phase("own destination in every slot");
    uops.delete();
    for (int i = 0; i < cfg.width; i++) uops.push_back(op(i + 1, -1, i + 1));
    run_group(uops, "own registers");

    // Repeat over mappings not yet written
    phase("own destination over unwritten tags");
    uops.delete();
    for (int i = 0; i < cfg.width; i++) uops.push_back(op(-1, i + 1, i + 1));
    run_group(uops, "unwritten mappings");
    auto_execute(1);
    auto_commit(1);
    wait_idle();
  endtask
endclass
