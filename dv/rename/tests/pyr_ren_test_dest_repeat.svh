// Several slots of a group writing one register

class pyr_ren_test_dest_repeat extends pyr_ren_test_directed;
  localparam int MAIN = 3;
  localparam int OTHER = 4;

  function new(pyr_ren_env env);
    super.new(env);
  endfunction

  // Slots read MAIN and write it, except every third, which writes OTHER
  function automatic pyr_ren_group offer_repeat(output pyr_ren_uop writers[]);
    pyr_ren_uop uops[$];
    for (int i = 0; i < cfg.width; i++)
      uops.push_back(op(MAIN, OTHER, (i % 3 == 1) ? OTHER : MAIN));
    map_before(0, writers);
    return offer_at(-1, 0, uops);
  endfunction

  task take_repeat(output pyr_ren_group g, output pyr_ren_uop writers[]);
    g = offer_repeat(writers);
    while (!g.done) @(env.cycle_end);
    expect_that(g.taken, $sformatf("group %s taken", g.describe()));
  endtask

  // Check that a reader of both registers sees the youngest writer that stays
  task expect_mapping(pyr_ren_uop main_writer, pyr_ren_uop other_writer, string what);
    pyr_ren_group reader;
    pyr_ren_shown seen;
    reader = offer_at(-1, 0, {op(MAIN, OTHER, -1)});
    wait_shown(reader);
    seen = shown_of(reader);
    if (seen == null) begin
      fail($sformatf("%s: reader not shown", what));
      return;
    end
    expect_that(seen.src_tag[0][0] == main_writer.dest_tag, $sformatf(
                "%s: r%0d maps to tag %0d, expected %0d",
                what, MAIN, seen.src_tag[0][0], main_writer.dest_tag));
    expect_that(seen.src_tag[0][1] == other_writer.dest_tag, $sformatf(
                "%s: r%0d maps to tag %0d, expected %0d",
                what, OTHER, seen.src_tag[0][1], other_writer.dest_tag));
  endtask

  function automatic pyr_ren_uop youngest(pyr_ren_group g, int areg, int last_slot);
    for (int i = last_slot; i >= 0; i--) if (g.uops[i].dest_areg == areg) return g.uops[i];
    return null;
  endfunction

  virtual task body();
    pyr_ren_group kept;
    pyr_ren_group dropped[2];
    pyr_ren_group split;
    pyr_ren_uop kept_map[];
    pyr_ren_uop map_a[];
    pyr_ren_uop map_b[];
    pyr_ren_uop split_map[];
    pyr_ren_commit_req request;
    pyr_ren_group taken[$];
    int tags[$];
    int free_count = 0;
    int groups;
    keep_shown();
    phase("boot thread 0");
    boot(0);

    // Take up to three groups, as the log allows, with nothing written between them
    groups = (3 * cfg.width <= cfg.in_flight_limit()) ? 3 : 2;
    phase($sformatf("%0d groups writing r3 and r4 in several slots", groups));
    take_repeat(kept, kept_map);
    take_repeat(dropped[0], map_a);
    if (groups == 3) take_repeat(dropped[1], map_b);
    wait_shown(dropped[groups-2]);
    expect_sources(kept, kept_map, "first group");
    expect_sources(dropped[0], map_a, "second group");
    if (groups == 3) expect_sources(dropped[1], map_b, "third group");

    // Commit the first and flush the others
    auto_execute(1, 0, 3);
    request = commit_at(-1, 0, cfg.width);
    while (!request.done) @(env.cycle_end);
    phase("flush the younger groups at the last commit");
    flush(0, kept.uops[cfg.width-1].rob);
    expect_mapping(youngest(kept, MAIN, cfg.width - 1), youngest(kept, OTHER, cfg.width - 1),
                   "after the flush");

    // Remove the last slot of a group, whose old tag is a slot that stays
    phase("flush inside a group");
    take_repeat(split, split_map);
    wait_shown(split);
    expect_sources(split, split_map, "split group");
    wait_cycles(1);
    flush(0, split.uops[cfg.width-2].rob);
    expect_mapping(youngest(split, MAIN, cfg.width - 2), youngest(split, OTHER, cfg.width - 2),
                   "after the flush inside the group");

    // Commit what is left and count the free tags in the model
    auto_commit(1);
    wait_idle();
    auto_commit(0);
    auto_execute(0);
    foreach (env.model.tag_state[tag]) if (env.model.tag_state[tag] == env.model.FREE) free_count++;
    expect_that(free_count == cfg.free_depth(), $sformatf(
                "model holds %0d free tags after draining, %0d after reset",
                free_count, cfg.free_depth()));

    // Check that the engine gives each of them once
    phase("fill the engine");
    fill_groups(taken);
    group_tags(taken, tags);
    expect_that(tags.size() == fill_expected(), $sformatf(
                "fill took %0d tags, expected %0d", tags.size(), fill_expected()));
    expect_that(tags.unique().size() == tags.size(), $sformatf(
                "fill took %0d distinct tags", tags.unique().size()));
  endtask
endclass
