// Fills of loads without a destination

class pyr_test_fill_no_dest extends pyr_test_directed;
  function new(pyr_tb_env env);
    super.new(env);
  endfunction

  // A load without a destination whose fill names a chosen tag
  //
  // The tag field of a load without a destination is never driven at
  // dispatch, so setting it here only changes the tag the load unit puts on
  // the fill.
  function pyr_uop load_naming(int thread, int tag, int source, int fill_delay);
    pyr_uop load = uop_tags(thread, LOAD, source);
    if (load == null) return null;
    load.dest_tag = tag;
    force_load(thread, load.rob, 0, fill_delay);
    return load;
  endfunction

  virtual task body();
    int bank = $urandom_range(cfg.banks - 1);
    int held[$];
    pyr_uop load;
    pyr_uop reader;
    pyr_uop producer;
    pyr_uop waiting;
    int write;
    int taken;
    int producer_taken;

    // Name a written register, then read it after the fill is written
    bank_sources(0, bank, 2, held);
    load = load_naming(0, held[0], held[1], 6);
    phase($sformatf("load without a destination misses, its fill names written tag %0d", held[0]));
    dispatch({load});
    settle("fill_no_dest written tag");
    write = fill_write_cycle(load);
    reached(load.load_hit == 0 && fill_cycle(load) > 0, $sformatf(
            "fill naming tag %0d taken at %0d", held[0], fill_cycle(load)));
    expect_that(write > 0, $sformatf("load completes on the fill lane: %s", where(load)));
    reader = make(0, ALU, held[0]);
    dispatch({reader});
    settle("fill_no_dest reader");
    expect_that(reader.completed && reader.issue_cycle > write, $sformatf(
                "reader of tag %0d after the fill write at %0d: %s", held[0], write, where(reader)
                ));

    // Name the destination of a load still waiting for its own fill
    producer = make_load(0, held[1], -1, ANY_BANK, 0, 60);
    waiting = make(0, ALU, producer.dest_tag);
    load = load_naming(0, producer.dest_tag, held[1], 4);
    phase($sformatf(
          "fill of a load without a destination names tag %0d, whose own fill comes later",
          producer.dest_tag
          ));
    dispatch({producer, waiting, load});
    settle("fill_no_dest pending tag");
    write = fill_write_cycle(producer);
    taken = fill_cycle(load);
    producer_taken = fill_cycle(producer);
    reached(taken > 0 && taken < producer_taken, $sformatf(
            "fill naming tag %0d taken at %0d, its producer's fill at %0d",
            producer.dest_tag,
            taken,
            producer_taken
            ));
    expect_that(fill_write_cycle(load) > 0, $sformatf(
                "load completes on the fill lane: %s", where(load)));
    expect_that(waiting.completed && waiting.issue_cycle >= write, $sformatf(
                "consumer of tag %0d after its producer's fill write at %0d: %s",
                producer.dest_tag,
                write,
                where(
                    waiting
                )
                ));
  endtask
endclass
