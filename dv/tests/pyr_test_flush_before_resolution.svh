// Flush between a load's broadcast and its resolution

class pyr_test_flush_before_resolution extends pyr_test_directed;
  function new(pyr_tb_env env);
    super.new(env);
  endfunction

  // Remove a missing load after its broadcast and hand its tag on at once
  task remove_load(int offset, int reuse_thread);
    pyr_uop older;
    pyr_uop load;
    pyr_uop woken;
    pyr_uop producer;
    pyr_uop consumer;
    pyr_uop late;
    int select;
    int flush;
    int tag;
    string label = $sformatf(
        "flush at select + %0d, tag reused by thread %0d", offset, reuse_thread
    );

    older = make(0, ALU);
    load  = make_load(0, -1, -1, ANY_BANK, 0, 4);
    woken = make(0, ALU, load.dest_tag);
    tag   = load.dest_tag;
    phase(label);
    dispatch({older, load, woken});
    select = now() + 1;
    flush  = select + offset;
    wait_until(flush - 1);
    flush_at(flush, 0, older.rob);

    // Reuse the removed load's tag in the next cycle, with a consumer behind it
    producer = uop_tags(reuse_thread, ALU, -1, -1, next_dest_arch(reuse_thread), tag);
    consumer = make(reuse_thread, ALU, producer.dest_tag);
    dispatch_at(flush + 1, {producer, consumer});
    late = make(reuse_thread, ALU, producer.dest_tag);
    dispatch_at(flush + 2, {late});
    settle("flush_before_resolution");

    reached(
        load.issue_cycle == select + 3 && flush > select + cfg.lat_load - 1 &&
            flush <= select + 1 + cfg.lat_load,
        $sformatf("%s: load issued at %0d, flushed after its broadcast", label, load.issue_cycle));
    expect_that(!load.completed && !woken.completed,
                "removed load and its consumer never complete");
    expect_that(producer.issue_cycle == flush + 5, $sformatf(
                "new producer of tag %0d issues at %0d: %s", tag, flush + 5, where(producer)));
    expect_that(consumer.issue_cycle == producer.issue_cycle + cfg.lat_alu, $sformatf(
                "its consumer is not disturbed by the late miss: %s", where(consumer)));
    expect_that(late.issued && late.completed, $sformatf("later consumer: %s", where(late)));
  endtask

  virtual task body();
    if (cfg.threads < 2) begin
      fail("this scenario needs two threads");
      return;
    end
    for (int offset = cfg.lat_load; offset <= cfg.lat_load + 1; offset++) begin
      remove_load(offset, 1);
      remove_load(offset, 0);
    end
  endtask
endclass
