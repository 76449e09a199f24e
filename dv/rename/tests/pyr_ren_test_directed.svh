// Directed test base: scripted front end, execution, commit, flush and downstream

class pyr_ren_test_directed extends pyr_ren_test_base;
  function new(pyr_ren_env env);
    super.new(env);
  endfunction

  virtual task body();
  endtask

  // Every model waits for the script; samples are kept by cycle
  virtual task run();
    traffic(0);
    random_flushes(0);
    env.down.mode = env.down.ALWAYS;
    env.keep_samples = 1;
    body();
    phase($sformatf("scenario done, %0d errors so far", env.error_count()));
  endtask

  // Micro-op from architectural registers, -1 for none
  function pyr_ren_uop op(int src0 = -1, int src1 = -1, int dest = -1, bit ckpt = 0,
                          int opcode = -1, int cls = 0);
    pyr_ren_uop u = env.front.new_uop(0);
    u.cls = cls;
    if (opcode >= 0) u.opcode = opcode;
    u.src_valid[0] = src0 >= 0;
    u.src_areg[0] = src0;
    u.src_valid[1] = src1 >= 0;
    u.src_areg[1] = src1;
    u.dest_valid = dest >= 0;
    u.dest_areg = dest;
    u.ckpt = ckpt;
    return u;
  endfunction

  // Offer a group at an exact cycle, or at -1 in the first cycle its thread is ready
  function pyr_ren_group offer_at(int cycle, int thread, pyr_ren_uop uops[$]);
    pyr_ren_group g = new();
    g.thread   = thread;
    g.at_cycle = cycle;
    foreach (uops[i]) begin
      uops[i].thread = thread;
      g.uops.push_back(uops[i]);
    end
    env.front.requests.push_back(g);
    return g;
  endfunction

  // Offer and wait until the group is offered; return it
  task offer(int thread, pyr_ren_uop uops[$], output pyr_ren_group g, input int cycle = -1);
    g = offer_at(cycle, thread, uops);
    while (!g.done) @(env.cycle_end);
  endtask

  // Write every register of a thread, then commit the writes
  task boot(int thread);
    int a = 0;
    env.exec.enabled = 1;
    env.rob.enabled  = 1;
    while (a < cfg.aregs) begin
      pyr_ren_uop   uops[$];
      pyr_ren_group g;
      for (int i = 0; i < cfg.width && a < cfg.aregs; i++) uops.push_back(op(-1, -1, a++));
      offer(thread, uops, g);
    end
    wait_idle();
    env.exec.enabled = 0;
    env.rob.enabled  = 0;
  endtask

  // Execution: write a micro-op's tag at a cycle, or any tag on a lane
  function void execute_at(pyr_ren_uop u, int cycle);
    u.exec_due = cycle;
  endfunction

  function void write_at(int cycle, int tag, int lane = -1);
    pyr_ren_write_req request = new();
    request.at_cycle = cycle;
    request.tag = tag;
    request.lane = lane;
    env.exec.writes.push_back(request);
  endfunction

  function void auto_execute(bit enabled, int delay_min = 0, int delay_max = 5);
    env.exec.enabled = enabled;
    env.exec.delay_min = delay_min;
    env.exec.delay_max = delay_max;
    env.exec.long_percent = 0;
  endfunction

  // Commit count micro-ops at a cycle, or at -1 once they can commit
  function pyr_ren_commit_req commit_at(int cycle, int thread, int count);
    pyr_ren_commit_req request = new();
    request.at_cycle = cycle;
    request.thread = thread;
    request.count = count;
    env.rob.requests.push_back(request);
    return request;
  endfunction

  function void auto_commit(bit enabled, int percent = 100);
    env.rob.enabled = enabled;
    env.rob.commit_percent = percent;
  endfunction

  // Flush at a cycle, or at -1 in the next cycle
  function pyr_ren_flush_req flush_at(int cycle, int thread, int rob);
    pyr_ren_flush_req request = new();
    request.at_cycle = cycle;
    request.thread = thread;
    request.rob = rob;
    env.flusher.requests.push_back(request);
    return request;
  endfunction

  task flush(int thread, int rob);
    pyr_ren_flush_req request = flush_at(-1, thread, rob);
    while (!request.done) @(env.cycle_end);
  endtask

  // Downstream: force a thread's m_disp_ready, -1 to follow the mode
  function void down_force(int thread, int value);
    env.down.forced[thread] = value;
  endfunction

  function void down_low(int thread, int from, int to);
    env.down.low_from[thread] = from;
    env.down.low_to[thread]   = to;
  endfunction

  // Queries on the kept samples
  function bit ready_in(int cycle, int thread);
    if (!env.samples.exists(cycle)) return 0;
    return env.samples[cycle].ready[thread];
  endfunction

  function pyr_ren_sample sample_at(int cycle);
    if (!env.samples.exists(cycle)) return null;
    return env.samples[cycle];
  endfunction

  function int ready_rise(int thread, int from);
    for (int c = from; c <= env.cycle; c++) if (ready_in(c, thread)) return c;
    return -1;
  endfunction

  task wait_shown(pyr_ren_group g, int limit = 200);
    int start = env.cycle;
    while (g.show_cycle < 0 && !g.dropped && env.cycle - start < limit) @(env.cycle_end);
  endtask

  task wait_idle();
    env.wait_idle();
  endtask

  function void expect_that(bit condition, string text);
    if (condition) $display("[test] cycle %0d: ok: %s", env.cycle, text);
    else fail(text);
  endfunction
endclass

// A mispredict at a checkpointed branch; the thread takes a group again in F + 3
class pyr_ren_test_ckpt_retake extends pyr_ren_test_directed;
  function new(pyr_ren_env env);
    super.new(env);
  endfunction

  virtual task body();
    pyr_ren_group branch;
    pyr_ren_group younger;
    pyr_ren_group after;
    pyr_ren_group second;
    pyr_ren_uop reader;
    int flush_cycle;
    int write_cycle;
    phase("boot thread 0");
    boot(0);

    // A branch with a checkpoint, then a younger group
    offer(0, {op(1, -1, 2), op(2, -1, -1, 1)}, branch);
    offer(0, {op(2, 3, 4), op(4, -1, 5)}, younger);
    wait_shown(younger);
    expect_that(branch.got_ckpt == 1, "the branch group took a checkpoint");

    // Mispredict at the branch, then rename from its id again
    flush_cycle = now() + 1;
    flush(0, branch.uops[1].rob);
    reader = op(2, -1, 6);
    offer(0, {reader}, after);
    expect_that(after.take_cycle == flush_cycle + 3, $sformatf(
                "group taken in cycle %0d after a flush in %0d", after.take_cycle, flush_cycle));
    expect_that(reader.rob == cfg.rob_add(branch.uops[1].rob, 1), "ROB id follows the branch");
    wait_shown(after);

    // Hold the reader in the queue while its source is written, then show it
    down_force(0, 0);
    offer(0, {op(2, -1, 7)}, second);
    write_cycle = now() + 2;
    write_at(write_cycle, branch.uops[0].dest_tag);
    wait_until(write_cycle);
    down_force(0, -1);
    wait_shown(second);
    expect_that(second.show_cycle == write_cycle + 1, $sformatf(
                "reader held in the queue shown in cycle %0d after a write in %0d",
                second.show_cycle,
                write_cycle
                ));
    auto_execute(1);
    auto_commit(1);
    wait_idle();
  endtask
endclass
