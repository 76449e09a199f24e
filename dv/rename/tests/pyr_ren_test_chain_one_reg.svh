// Chain through one register

class pyr_ren_test_chain_one_reg extends pyr_ren_test_directed;
  localparam int AREG = 5;

  function new(pyr_ren_env env);
    super.new(env);
  endfunction

  // Every slot reads the register and writes it again
  function automatic pyr_ren_group offer_chain();
    pyr_ren_uop uops[$];
    for (int i = 0; i < cfg.width; i++) uops.push_back(op(AREG, -1, AREG));
    return offer_at(-1, 0, uops);
  endfunction

  // Slot 0 reads the writer before the group, every later slot the slot below
  function void expect_chain(pyr_ren_group g, pyr_ren_uop writers[], bit head_ready, string what);
    pyr_ren_shown seen = shown_of(g);
    int tags[$];
    expect_sources(g, writers, what);
    if (seen == null) return;
    expect_that(seen.src_ready[0][0] == head_ready, $sformatf(
                "%s: slot 0 ready %0d, expected %0d", what, seen.src_ready[0][0], head_ready));
    foreach (g.uops[i]) begin
      tags.push_back(seen.dest_tag[i]);
      expect_that(seen.dest_tag[i] != writer_tag(writers[AREG], 0, AREG), $sformatf(
                  "%s: slot %0d destination differs from the old mapping", what, i));
    end
    expect_that(tags.unique().size() == cfg.width, $sformatf(
                "%s: %0d distinct destination tags in %0d slots",
                what, tags.unique().size(), cfg.width));
  endfunction

  virtual task body();
    pyr_ren_uop first_map[];
    pyr_ren_uop second_map[];
    pyr_ren_uop third_map[];
    pyr_ren_group chain[3];
    pyr_ren_group reader;
    pyr_ren_shown seen;
    int last;
    keep_shown();
    phase("boot thread 0");
    boot(0);

    // Take two chains back to back, nothing written yet
    phase($sformatf("two chains of %0d slots through r%0d", cfg.width, AREG));
    map_before(0, first_map);
    chain[0] = offer_chain();
    while (!chain[0].done) @(env.cycle_end);
    map_before(0, second_map);
    chain[1] = offer_chain();
    while (!chain[1].done) @(env.cycle_end);
    wait_shown(chain[1]);
    expect_chain(chain[0], first_map, 1, "first chain");
    expect_chain(chain[1], second_map, 0, "second chain");

    // Write both chains
    auto_execute(1, 0, 2);
    for (int c = 0; c < 500 && !chain[1].uops[cfg.width-1].executed; c++) wait_cycles(1);
    expect_that(chain[1].uops[cfg.width-1].executed, "both chains written");

    // Commit the first chain to make log room on the narrow builds
    begin
      pyr_ren_commit_req request = commit_at(-1, 0, cfg.width);
      while (!request.done) @(env.cycle_end);
    end
    map_before(0, third_map);
    chain[2] = offer_chain();
    while (!chain[2].done) @(env.cycle_end);
    wait_shown(chain[2]);
    expect_chain(chain[2], third_map, 1, "third chain");

    // Commit the chains, then restore the committed map
    phase("commit the other chains");
    for (int k = 1; k < 3; k++) begin
      pyr_ren_commit_req request = commit_at(-1, 0, cfg.width);
      while (!request.done) @(env.cycle_end);
    end
    wait_cycles(2);
    last = chain[2].uops[cfg.width-1].rob;
    expect_that(env.model.last_cmt[0] == last, "every chain committed");
    flush(0, last);
    reader = offer_at(-1, 0, {op(AREG, -1, -1)});
    wait_shown(reader);
    seen = shown_of(reader);
    if (seen != null) begin
      expect_that(seen.src_tag[0][0] == chain[2].uops[cfg.width-1].dest_tag, $sformatf(
                  "after the commits r%0d maps to tag %0d, expected %0d",
                  AREG, seen.src_tag[0][0], chain[2].uops[cfg.width-1].dest_tag));
      expect_that(seen.src_ready[0][0], "committed tag is ready");
      expect_that(seen.rob[0] == cfg.rob_add(last, 1), "reader takes the id after the chains");
    end
    auto_commit(1);
    wait_idle();
    auto_commit(0);

    // Check that every old tag of the chains comes back once
    phase("fill the engine with the freed tags");
    begin
      pyr_ren_group taken[$];
      int tags[$];
      int freed[$];
      int lost = 0;
      auto_execute(0);
      freed.push_back(writer_tag(first_map[AREG], 0, AREG));
      foreach (chain[k]) foreach (chain[k].uops[i]) freed.push_back(chain[k].uops[i].dest_tag);
      void'(freed.pop_back());
      fill_groups(taken);
      group_tags(taken, tags);
      expect_that(tags.size() == fill_expected() && tags.unique().size() == tags.size(),
                  $sformatf("fill took %0d distinct tags of %0d, expected %0d",
                            tags.unique().size(), tags.size(), fill_expected()));
      if (fill_expected() == cfg.free_depth()) begin
        foreach (freed[i]) begin
          int hits[$] = tags.find_first_index(x) with (x == freed[i]);
          if (hits.size() == 0) lost++;
        end
        expect_that(lost == 0, $sformatf("%0d of %0d old tags of the chains given again",
                                         freed.size() - lost, freed.size()));
      end
    end
  endtask
endclass
