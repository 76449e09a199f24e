// Consumers of a producer dispatched at every offset

class pyr_test_load_consumer_sweep extends pyr_test_directed;
  int fill_lag;
  int delay = 3;

  function new(pyr_tb_env env);
    super.new(env);
  endfunction

  // Dispatch the producer, then one consumer offset cycles after its select
  //
  // Offset -1 puts the consumer in the producer's own group.
  task sweep_one(int kind, int offset, output int write);
    int producer_thread = offset & 1;
    int consumer_thread = (offset >> 1) % cfg.threads;
    int consumer_class = (offset + 1) % 3;
    pyr_uop producer;
    pyr_uop consumer;
    int select;

    case (kind)
      0: producer = make(producer_thread % cfg.threads, ALU);
      1: producer = make(producer_thread % cfg.threads, MUL);
      default:
      producer = make_load(producer_thread % cfg.threads, -1, -1, ANY_BANK, kind == 2, delay);
    endcase
    if (offset < 0) begin
      consumer = (consumer_class == LOAD) ?
          make_load(consumer_thread, producer.dest_tag, -1, ANY_BANK, 1) :
          make(consumer_thread, consumer_class, producer.dest_tag);
      dispatch({producer, consumer});
      select = now() + 1;
    end else begin
      dispatch({producer});
      select = now() + 1;
      wait_until(select + offset - 1);
      consumer = (consumer_class == LOAD) ?
          make_load(consumer_thread, producer.dest_tag, -1, ANY_BANK, 1) :
          make(consumer_thread, consumer_class, producer.dest_tag);
      dispatch_at(select + offset, {consumer});
    end
    settle($sformatf("load_consumer_sweep offset %0d", offset));

    reached(issued_at(producer, select + 3), $sformatf("producer %s", where(producer)));
    write = (kind == 3) ? fill_write_cycle(producer) :
        producer.issue_cycle + cfg.latency(producer.cls);
    expect_that(
        consumer.issued && consumer.completed && consumer.issue_cycle >= write, $sformatf(
        "offset %0d: consumer after the producer's write at %0d: %s", offset, write, where(consumer)
        ));
    write -= select;
  endtask

  virtual task body();
    string  names[4] = '{"ALU", "multiply", "load hit", "load miss"};
    pyr_uop load;

    // Measure the fill write delay from a lone miss
    load = make_load(0, -1, -1, ANY_BANK, 0, delay);
    dispatch({load});
    settle("load_consumer_sweep");
    fill_lag = fill_write_cycle(load) - fill_cycle(load);
    reached(fill_cycle(load) >= 0 && fill_lag > 0, $sformatf(
            "fill written %0d cycles after it was taken", fill_lag));

    for (int kind = 0; kind < 4; kind++) begin
      int last;
      int write;
      if (kind == 3) last = 3 + cfg.lat_load + delay + fill_lag + 2;
      else last = 3 + cfg.latency(kind) + 2;
      phase($sformatf("%s producer, consumer offsets -1 to %0d", names[kind], last));
      for (int offset = -1; offset <= last; offset++) sweep_one(kind, offset, write);
      reached(last > write, $sformatf(
              "%s: sweep reaches past the write at select + %0d", names[kind], write));
    end
  endtask
endclass
