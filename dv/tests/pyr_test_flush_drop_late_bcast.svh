// Tag of a micro-op flushed at its select, reused in the next cycle

class pyr_test_flush_drop_late_bcast extends pyr_test_flush_base;
  int pair[$];
  int offsets[$];

  function new(pyr_tb_env env);
    super.new(env);
  endfunction

  // Cycles from select to the tag broadcast
  function int bcast_offset(int cls, bit two_beat);
    return cfg.latency(cls) - 1 + int'(two_beat);
  endfunction

  function string offset_list();
    string text = "";
    foreach (offsets[i]) begin
      if (i > 0) text = {text, ", "};
      text = {text, $sformatf("select + %0d", offsets[i])};
    end
    return text;
  endfunction

  // Select a victim in cycle c and flush it then, or not for the control round
  //
  // With the flush, a multiply takes the victim's tag at c+1 in slot 0 with a
  // consumer in slot 1, and a second consumer follows at c+2. Both consumers
  // must wait for the multiply, whatever the victim broadcast.
  task drop(int cls, bit two_beat, bit flushed);
    pyr_uop victim;
    pyr_uop producer;
    pyr_uop consumer;
    pyr_uop late;
    int select;
    int tag;
    int last;
    string label = $sformatf(
        "class %0d%s victim, broadcast at select + %0d, %s",
        cls,
        choose(
            two_beat, " two-beat", ""
        ),
        bcast_offset(
            cls, two_beat
        ),
        choose(
            flushed, "flushed at select", "not flushed"
        )
    );

    if (two_beat) victim = make(0, cls, pair[0], pair[1]);
    else victim = make(0, cls);
    tag = victim.dest_tag;
    phase(label);
    dispatch({victim});
    select = now() + 1;
    if (!flushed) begin
      settle("flush_drop_late_bcast");
      reached(issued_at(victim, select + 3 + int'(two_beat)), $sformatf(
              "%s: selected at %0d, %s", label, select, where(victim)));
      return;
    end
    flush_at(select, 0, rob_before(victim));

    // Reuse the tag at once
    producer = uop_tags(0, MUL, -1, -1, next_dest_arch(0), tag);
    consumer = make(0, ALU, tag);
    dispatch_at(select + 1, {producer, consumer});
    late = make(0, ALU, tag);
    dispatch_at(select + 2, {late});
    settle("flush_drop_late_bcast");
    last = now();

    // The producer took the victim's ROB id, so that id issues and completes once
    expect_that(issue_count(0, victim.rob, select, last) == 1 && completion_count(
                0, victim.rob, select, last) == 1 && producer.issued, $sformatf(
                "%s: victim never issues or completes, its ROB id and tag %0d go to %s",
                label,
                tag,
                where(
                    producer
                )
                ));
    expect_that(consumer.completed && consumer.issue_cycle >= producer.issue_cycle + cfg.lat_mul,
                $sformatf("%s: consumer dispatched beside the producer: %s", label, where(consumer)
                ));
    expect_that(late.completed && late.issue_cycle >= producer.issue_cycle + cfg.lat_mul, $sformatf(
                "%s: consumer dispatched a cycle later: %s", label, where(late)));
  endtask

  virtual task body();
    int bank = $urandom_range(cfg.banks - 1);
    bit late_seen = 0;

    if (cfg.read_ports == 1) bank_sources(0, bank, 2, pair);

    // Every victim kind the build has, each shown first without a flush
    for (int cls = ALU; cls <= MUL; cls++) begin
      for (int beats = 1; beats <= ((cfg.read_ports == 1) ? 2 : 1); beats++) begin
        bit two_beat = beats == 2;
        offsets.push_back(bcast_offset(cls, two_beat));
        late_seen |= bcast_offset(cls, two_beat) == 1;
        drop(cls, two_beat, 0);
        for (int round = 0; round < 2; round++) drop(cls, two_beat, 1);
      end
    end
    phase($sformatf("victim broadcasts covered: %s", offset_list()));
    if (!late_seen) phase("note: no victim on this build broadcasts one cycle after its select");
  endtask
endclass
