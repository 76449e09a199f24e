// Consumers of a producer dispatched at every offset

class pyr_test_load_consumer_sweep extends pyr_test_directed;
  int delay = 3;

  function new(pyr_tb_env env);
    super.new(env);
  endfunction

  function pyr_uop consumer_of(pyr_uop producer, int cls);
    if (cls == LOAD) return make_load(producer.thread, producer.dest_tag, -1, ANY_BANK, 1);
    return make(producer.thread, cls, producer.dest_tag);
  endfunction

  // Dispatch the producer, then one consumer offset cycles after its select
  //
  // Offset -1 puts the consumer in the producer's own group. Kinds 0 to 3 are
  // an ALU, a multiply, a load that hits and a load that misses.
  task sweep_one(int kind, int offset, output int write);
    int thread = (offset + 1) % cfg.threads;
    int consumer_class = (offset + 1) % 3;
    pyr_uop producer;
    pyr_uop consumer;
    int select;

    if (kind < 2) producer = make(thread, kind);
    else producer = make_load(thread, -1, -1, ANY_BANK, kind == 2, delay);
    if (offset < 0) begin
      consumer = consumer_of(producer, consumer_class);
      dispatch({producer, consumer});
      select = now() + 1;
    end else begin
      dispatch({producer});
      select = now() + 1;
      wait_until(select + offset - 1);
      consumer = consumer_of(producer, consumer_class);
      dispatch_at(select + offset, {consumer});
    end
    settle($sformatf("load_consumer_sweep offset %0d", offset));

    reached(issued_at(producer, select + 3), $sformatf("producer %s", where(producer)));
    if (kind == 3) begin
      write = fill_write_cycle(producer);
      expect_that(write == fill_cycle(producer) + fill_lag(), $sformatf(
                  "fill taken at %0d and written at %0d", fill_cycle(producer), write));
    end else begin
      write = producer.issue_cycle + cfg.latency(producer.cls);
    end
    expect_that(
        consumer.issued && consumer.completed && consumer.issue_cycle >= write, $sformatf(
        "offset %0d: consumer after the producer's write at %0d: %s", offset, write, where(consumer)
        ));
    write -= select;
  endtask

  virtual task body();
    string names[4] = '{"ALU", "multiply", "load hit", "load miss"};

    for (int kind = 0; kind < 4; kind++) begin
      int last;
      int write;
      if (kind == 3) last = 3 + cfg.lat_load + delay + fill_lag() + 2;
      else last = 3 + cfg.latency(kind) + 2;
      phase($sformatf("%s producer, consumer offsets -1 to %0d", names[kind], last));
      for (int offset = -1; offset <= last; offset++) sweep_one(kind, offset, write);
      reached(last > write, $sformatf(
              "%s: sweep reaches past the write at select + %0d", names[kind], write));
    end
  endtask
endclass
