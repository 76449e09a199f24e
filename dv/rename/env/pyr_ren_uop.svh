// Micro-op and group records

typedef class pyr_ren_group;

class pyr_ren_uop;
  int unsigned id;
  int thread;
  int rob = -1;
  int slot;
  int opcode;
  int cls;
  bit ckpt;
  bit src_valid[2];
  int src_areg[2];
  bit dest_valid;
  int dest_areg;
  bit boot;

  // Bindings made by the reference model at rename
  pyr_ren_uop src_producer[2];
  bit src_in_group[2];
  pyr_ren_group group;

  // Tag given by the engine, known once shown
  int dest_tag = -1;

  // Progress
  int take_cycle = -1;
  int show_cycle = -1;
  int exec_due = -1;
  int exec_cycle = -1;
  int write_lane = -1;
  int commit_cycle = -1;
  int remove_cycle = -1;
  bit shown;
  bit executed;
  bit committed;
  bit removed;

  function string describe();
    string text = $sformatf("uop %0d t%0d rob 0x%0h", id, thread, rob);
    for (int s = 0; s < 2; s++) begin
      if (src_valid[s]) text = {text, $sformatf(" src%0d r%0d", s, src_areg[s])};
    end
    if (dest_valid) text = {text, $sformatf(" dest r%0d", dest_areg)};
    if (dest_tag >= 0) text = {text, $sformatf(" tag %0d", dest_tag)};
    if (ckpt) text = {text, " ckpt"};
    return text;
  endfunction

  function bit done_before(int cycle);
    return executed && exec_cycle < cycle;
  endfunction
endclass

// Micro-ops of one thread offered together, in slot order
class pyr_ren_group;
  int thread;
  pyr_ren_uop uops[$];

  // Directed offers: exact cycle, or -1 for the first cycle the thread is ready
  int at_cycle = -1;
  bit done;
  bit taken;

  int offer_cycle = -1;
  int take_cycle = -1;
  int show_cycle = -1;
  bit dropped;

  // Checkpoint asked for, and whether one was taken (-1 until reported)
  bit ckpt_req;
  int got_ckpt = -1;
  int last_commit = -1;

  function int first_rob();
    return uops[0].rob;
  endfunction

  function string describe();
    string text = $sformatf("t%0d %0d slots", thread, uops.size());
    if (uops.size() > 0 && uops[0].rob >= 0) text = {text, $sformatf(" rob 0x%0h", uops[0].rob)};
    if (take_cycle >= 0) text = {text, $sformatf(" taken %0d", take_cycle)};
    return text;
  endfunction
endclass

// Directed flush, commit and write requests
class pyr_ren_flush_req;
  int thread;
  int rob;
  int at_cycle = -1;
  bit done;
endclass

class pyr_ren_commit_req;
  int thread;
  int count;
  int at_cycle = -1;
  bit done;
endclass

class pyr_ren_write_req;
  int tag;
  int at_cycle;
  int lane = -1;
  bit done;
endclass

// Port values sampled in one cycle
class pyr_ren_sample;
  int cycle;
  bit rst;
  bit ready[8];
  bit down_ready[8];
  int shown;
  int perf_renamed;
  bit perf_stall_free[8];
  bit perf_stall_log[8];
  bit perf_stall_recover[8];
  bit perf_stall_down[8];
  bit perf_ckpt_miss;
  bit perf_walk[8];
endclass
