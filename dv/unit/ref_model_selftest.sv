// Reference model self-test

module ref_model_selftest;
  timeunit 1ns; timeprecision 1ps;
  import pyr_tb_pkg::*;

  pyr_tb_cfg cfg;
  pyr_ref_model model;
  bit [63:0] tag_value[int];
  int unsigned next_id = 1;
  int failures = 0;

  function automatic pyr_uop make_uop(int thread, int rob, int cls, int src0, int src1, int dest);
    pyr_uop u = new();
    u.id = next_id++;
    u.thread = thread;
    u.rob = rob;
    u.opcode = 'h40 + rob;
    u.cls = cls;
    u.src_valid[0] = src0 >= 0;
    u.src_tag[0] = (src0 >= 0) ? src0 : 0;
    u.src_valid[1] = src1 >= 0;
    u.src_tag[1] = (src1 >= 0) ? src1 : 0;
    u.dest_valid = dest >= 0;
    u.dest_tag = (dest >= 0) ? dest : 0;
    return u;
  endfunction

  // Present a micro-op on its port as a correct block would, optionally corrupting operand 0
  function automatic void issue(pyr_uop u, int port, bit [63:0] corrupt = '0);
    bit [63:0] op0 = u.src_valid[0] ? tag_value[u.src_tag[0]] : '0;
    bit [63:0] op1 = u.src_valid[1] ? tag_value[u.src_tag[1]] : '0;
    model.issue(port, u.thread, u.rob, u.opcode, u.cls, u.dest_valid, u.dest_tag, op0 ^ corrupt,
                op1);
    if (u.cls == 2) tag_value[u.dest_tag] = pyr_load_value(op0, op1, u.id, cfg.data_bits);
    else if (u.dest_valid) begin
      tag_value[u.dest_tag] =
          pyr_exec_value(u.cls, u.opcode, u.thread, u.rob, u.id, op0, op1, cfg.data_bits);
    end
  endfunction

  // Hand over a register file write as the monitor would, named by its completion
  function automatic void write(int at, int lane, pyr_uop u, int tag = -1);
    pyr_write_seen seen = new();
    seen.lane = lane;
    seen.tag = (tag < 0) ? u.dest_tag : tag;
    seen.data = tag_value[u.dest_tag];
    seen.named = 1;
    seen.thread = u.thread;
    seen.rob = u.rob;
    model.write(at, seen);
  endfunction

  function automatic void expect_errors(string step, int start, int count);
    int seen = model.errors - start;
    if (seen == count) begin
      $display("[selftest] %s: %0d error(s) reported as expected", step, seen);
    end else begin
      $display("[selftest] FAIL %s: %0d error(s) reported, expected %0d", step, seen, count);
      failures++;
    end
  endfunction

  function automatic void check_throughput(string name, bit [23:0] classes, int entries, int cap,
                                           real expected);
    pyr_tb_cfg uniform = new();
    pyr_perf_model perf;
    real measured;
    uniform.set_port_classes(classes);
    uniform.iq_entries = entries;
    uniform.iq_thread_cap = cap;
    uniform.lat_alu = 3;
    uniform.lat_mul = 3;
    uniform.lat_load = 3;
    perf = new(uniform);
    perf.hit_percent = 100;
    measured = perf.run_throughput(2000, pyr_seed_hash("basalt"));
    if (measured == expected) begin
      $display("[selftest] %s: %.3f micro-ops per cycle as expected", name, measured);
    end else begin
      $display("[selftest] FAIL %s: %.3f micro-ops per cycle, expected %.3f", name, measured,
               expected);
      failures++;
    end
  endfunction

  initial begin
    pyr_uop a, b, c, d, e, f, g, h, late, j, k, l, m, n;
    pyr_perf_model perf;
    real throughput;
    real repeat_run;
    int start;

    cfg = new();
    cfg.set_port_classes(24'o44211111);
    model = new(cfg);
    $display("[selftest] build %s", cfg.describe());

    // Run a clean sequence through every kind of call
    $display("[selftest] phase 1: legal traffic with a hit, a miss and a flush");
    a = make_uop(0, 1, 0, -1, -1, 10);
    b = make_uop(0, 2, 0, 10, -1, 11);
    c = make_uop(0, 3, 2, 11, 10, 12);
    d = make_uop(0, 4, 1, 12, 12, 13);
    e = make_uop(0, 5, 2, 10, -1, 14);
    f = make_uop(0, 6, 0, 14, -1, 15);
    g = make_uop(1, 9, 0, -1, -1, 20);
    h = make_uop(1, 10, 0, -1, -1, 21);
    late = make_uop(1, 11, 0, -1, -1, 22);
    for (int cycle = 10; cycle <= 32; cycle++) begin
      model.set_cycle(cycle);
      case (cycle)
        10: begin
          model.dispatch(a);
          model.dispatch(b);
          model.dispatch(c);
        end
        12: begin
          model.dispatch(d);
          model.dispatch(e);
          model.dispatch(f);
          model.dispatch(g);
          model.dispatch(h);
        end
        14: issue(a, 0);
        15: issue(b, 1);
        16: begin
          write(15, 0, a);
          model.completion(0, 0, 1);
          issue(c, 6);
          issue(g, 3);
        end
        17: begin
          write(16, 1, b);
          model.completion(1, 0, 2);
          issue(e, 7);
        end
        18: begin
          write(17, 3, g);
          model.completion(3, 1, 9);
          model.load_resolution(0, 3, 1);
          model.flush(1, 8);
          model.dispatch(late);
        end
        19: model.load_resolution(0, 5, 0);
        20: issue(d, 5);
        22: begin
          write(21, 14, c);
          model.completion(14, 0, 3);
          model.fill(0, 5, 14, tag_value[14]);
        end
        24: begin
          write(23, 5, d);
          model.completion(5, 0, 4);
        end
        25: issue(f, 2);
        27: begin
          write(26, 2, f);
          model.completion(2, 0, 6);
        end

        // Write the fill a claim cycle plus 4 + LAT_MAX cycles after it was taken
        32: begin
          write(31, 16, e);
          model.completion(16, 0, 5);
        end
        default: ;
      endcase
    end
    model.final_check();
    expect_errors("legal traffic", 0, 0);

    // Deliver a wrong operand
    $display("[selftest] phase 2: deliberate faults");
    j = make_uop(2, 1, 0, 11, -1, 30);
    k = make_uop(2, 3, 0, -1, -1, 31);
    l = make_uop(2, 4, 0, 31, -1, 32);
    m = make_uop(3, 1, 0, -1, -1, 33);
    model.set_cycle(40);
    model.dispatch(j);
    model.dispatch(k);
    model.dispatch(l);
    model.dispatch(m);
    model.set_cycle(44);
    start = model.errors;
    issue(j, 0, 64'h1);
    expect_errors("wrong operand", start, 1);
    issue(k, 1);
    issue(m, 2);

    // Flush the write cycle of k, which suppresses its write
    model.set_cycle(45);
    model.flush(2, 2);

    // Write j, the removed k, m to a wrong tag and a tag nobody writes
    model.set_cycle(46);
    start = model.errors;
    write(45, 0, j);
    expect_errors("write of j", start, 0);
    write(45, 1, k);
    expect_errors("write of a removed micro-op", start, 1);
    start = model.errors;
    write(45, 2, m, m.dest_tag + 1);
    expect_errors("write to a wrong tag", start, 1);
    start = model.errors;
    write(45, 3, m, 50);
    expect_errors("write with no producer due", start, 1);

    // Complete j twice and the removed k once
    model.completion(0, 2, 1);
    start = model.errors;
    model.completion(1, 2, 3);
    expect_errors("completion of a removed micro-op", start, 1);
    model.set_cycle(47);
    start = model.errors;
    model.completion(0, 2, 1);
    expect_errors("double completion", start, 1);

    // Issue the removed l
    start = model.errors;
    issue(l, 3);
    expect_errors("issue after removal", start, 1);

    // Let m go past its completion cycle
    start = model.errors;
    model.set_cycle(48);
    expect_errors("missing completion", start, 1);

    // Read a tag that reset made unknown
    $display("[selftest] phase 3: reset");
    model.set_cycle(60);
    model.reset();
    model.set_cycle(62);
    n = make_uop(0, 20, 0, 10, -1, 40);
    start = model.errors;
    model.dispatch(n);
    expect_errors("read of a tag unknown after reset", start, 1);
    model.set_cycle(63);
    model.reset();
    start = model.errors;
    model.final_check();
    expect_errors("final check after reset", start, 0);
    model.report();

    // Give every port every class at one latency, so each group issues whole
    $display("[selftest] phase 4: unlimited-port model on hand-computed builds");
    check_throughput("every port every class", 24'o77777777, 64, 32, 8.0);

    // Shrink the queue to one group, which then waits for its release and the registered ready
    check_throughput("queue of one group", 24'o77777777, 8, 8, 2.0);

    // Run the unlimited-port model on the default build
    $display("[selftest] phase 5: unlimited-port throughput on the default build, seed amber");
    perf = new(cfg);
    throughput = perf.run_throughput(20000, pyr_seed_hash("amber"));
    repeat_run = perf.run_throughput(20000, pyr_seed_hash("amber"));
    $display("[selftest] unlimited-port throughput %.3f micro-ops per cycle", throughput);
    if (throughput != repeat_run || throughput <= 0.0 || throughput > real'(cfg.issue_width)) begin
      $display("[selftest] FAIL throughput %.3f then %.3f, expected equal and within 0 to %0d",
               throughput, repeat_run, cfg.issue_width);
      failures++;
    end

    // Compare the values of micro-ops without sources that differ only in their dispatch
    $display("[selftest] phase 6: values of micro-ops without sources");
    for (int bits = 32; bits <= 64; bits += 32) begin
      bit [63:0] first;
      bit [63:0] second;
      bit [63:0] first_load;
      bit [63:0] second_load;
      first = pyr_exec_value(0, 'h41, 1, 5, 100, '0, '0, bits);
      second = pyr_exec_value(0, 'h41, 1, 5, 101, '0, '0, bits);
      first_load = pyr_load_value('0, '0, 100, bits);
      second_load = pyr_load_value('0, '0, 101, bits);
      if (first == second || first_load == second_load) begin
        $display("[selftest] FAIL %0d-bit values 0x%0h, 0x%0h, loads 0x%0h, 0x%0h", bits, first,
                 second, first_load, second_load);
        failures++;
      end else begin
        $display("[selftest] %0d-bit values of two dispatches differ, loads too", bits);
      end
    end

    if (failures == 0) $display("[selftest] PASS ref_model_selftest");
    else $fatal(1, "[selftest] FAIL ref_model_selftest, %0d step(s) failed", failures);
    $finish;
  end
endmodule
