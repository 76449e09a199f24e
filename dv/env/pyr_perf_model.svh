// Unlimited-port performance model

class pyr_perf_model;
  // Workload
  int workload_threads;
  int hit_percent = 90;
  int fill_delay_max = 24;
  int warmup_cycles = 500;

  // Counts of the last run
  int dispatched;
  int selected;
  int completed;
  int stall_cycles;
  int fills;

  local pyr_tb_cfg cfg;
  local bit [63:0] random_state;

  // Queue entries
  local bit entry_valid[];
  local bit entry_selected[];
  local int entry_port[];
  local int entry_thread[];
  local int entry_class[];
  local int entry_dispatch_cycle[];
  local int entry_release_cycle[];
  local longint entry_age[];

  // Occupancy and registered ready bits
  local int occupancy[];
  local int port_queued[];
  local int free_entries;
  local bit thread_ready[];

  // Result cycles taken on each port, a ring of RING cycles per port
  localparam int RING = 32;
  local bit result_busy[];

  // Missed loads waiting for their fill, and fills held by the block
  local int fill_offer_cycle[$];
  local int fill_take_cycle[$];
  local bit fill_ready;

  // Completions by cycle
  local int completions_at[];

  function new(pyr_tb_cfg settings);
    cfg = settings;
    workload_threads = cfg.threads;
  endfunction

  function real run_throughput(int cycles, int unsigned seed);
    int last = warmup_cycles + cycles;
    longint age = 0;
    int group_queued[8];
    setup(seed, last);
    $display("[perf] unlimited-port run: %0d threads, %0d cycles after %0d of warm-up, seed %0d",
             active_threads(), cycles, warmup_cycles, seed);

    for (int cycle = 0; cycle < last; cycle++) begin
      bit any_ready = 0;
      group_queued = '{default: 0};
      for (int t = 0; t < active_threads(); t++) any_ready |= thread_ready[t];

      // Dispatch a full group from the ready threads
      if (any_ready) begin
        for (int slot = 0; slot < cfg.issue_width; slot++) begin
          int thread = pick_ready_thread();
          int cls = pick_class();
          int port = bind_port(cls, group_queued);
          int entry = free_entry();
          entry_valid[entry] = 1;
          entry_selected[entry] = 0;
          entry_port[entry] = port;
          entry_thread[entry] = thread;
          entry_class[entry] = cls;
          entry_dispatch_cycle[entry] = cycle;
          entry_release_cycle[entry] = -1;
          entry_age[entry] = age++;
          group_queued[port]++;
          occupancy[thread]++;
          free_entries--;
          if (cycle >= warmup_cycles) dispatched++;
        end
      end else if (cycle >= warmup_cycles) begin
        stall_cycles++;
      end
      for (int port = 0; port < cfg.issue_width; port++) port_queued[port] += group_queued[port];

      // Select the oldest eligible entry of each port
      for (int port = 0; port < cfg.issue_width; port++) begin
        int best = -1;
        for (int entry = 0; entry < cfg.iq_entries; entry++) begin
          if (!entry_valid[entry] || entry_selected[entry] || entry_port[entry] != port) continue;
          if (entry_dispatch_cycle[entry] >= cycle) continue;
          if (result_busy[port*RING+(cycle+3+cfg.latency(entry_class[entry]))%RING]) continue;
          if (best < 0 || entry_age[entry] < entry_age[best]) best = entry;
        end
        if (best >= 0) select(best, cycle);
      end

      // Take and claim fills
      take_fill(cycle);

      // Release entries at the end of their read cycle
      for (int entry = 0; entry < cfg.iq_entries; entry++) begin
        if (entry_valid[entry] && entry_release_cycle[entry] == cycle) begin
          entry_valid[entry] = 0;
          occupancy[entry_thread[entry]]--;
          port_queued[entry_port[entry]]--;
          free_entries++;
        end
      end
      for (int port = 0; port < cfg.issue_width; port++) result_busy[port*RING+cycle%RING] = 0;

      // Register the ready bits for the next cycle
      for (int t = 0; t < active_threads(); t++) begin
        thread_ready[t] = free_entries >= cfg.issue_width
            && occupancy[t] <= cfg.iq_thread_cap - cfg.issue_width;
      end
      fill_ready = fill_take_cycle.size() < 2;

      if (cycle >= warmup_cycles) completed += completions_at[cycle];
      if ((cycle + 1) % 10000 == 0) begin
        $display("[perf] cycle %0d: %0d micro-ops completed so far", cycle + 1, completed);
      end
    end

    $display("[perf] dispatched %0d, completed %0d, fills %0d, cycles without dispatch %0d",
             dispatched, completed, fills, stall_cycles);
    return real'(completed) / real'(cycles);
  endfunction

  // Clear the model and size its tables
  local function void setup(int unsigned seed, int last);
    random_state = {32'h9E37_79B9, seed};
    dispatched = 0;
    selected = 0;
    completed = 0;
    stall_cycles = 0;
    fills = 0;

    entry_valid = new[cfg.iq_entries];
    entry_selected = new[cfg.iq_entries];
    entry_port = new[cfg.iq_entries];
    entry_thread = new[cfg.iq_entries];
    entry_class = new[cfg.iq_entries];
    entry_dispatch_cycle = new[cfg.iq_entries];
    entry_release_cycle = new[cfg.iq_entries];
    entry_age = new[cfg.iq_entries];
    occupancy = new[cfg.threads];
    port_queued = new[cfg.issue_width];
    thread_ready = new[cfg.threads];
    result_busy = new[cfg.issue_width * RING];
    completions_at = new[last + 1];
    free_entries = cfg.iq_entries;
    fill_offer_cycle.delete();
    fill_take_cycle.delete();

    // Ready bits rise after reset as if registered from an empty queue
    for (int t = 0; t < active_threads(); t++) thread_ready[t] = 1;
    fill_ready = 1;
  endfunction

  // Start a selected micro-op on its way to completion
  local function void select(int entry, int cycle);
    int cls = entry_class[entry];
    int issue_cycle = cycle + 3;
    int result_cycle = issue_cycle + cfg.latency(cls);
    entry_selected[entry] = 1;
    entry_release_cycle[entry] = cycle + 2;
    result_busy[entry_port[entry]*RING+result_cycle%RING] = 1;
    if (cycle >= warmup_cycles) selected++;

    // Send a missed load to the fill queue and count the rest at their completion
    if (cls == 2 && draw(100) >= hit_percent) begin
      fill_offer_cycle.push_back(result_cycle + draw(fill_delay_max + 1));
    end else begin
      schedule_completion(result_cycle + 1);
    end
  endfunction

  // Take at most one fill a cycle and let the oldest held fill claim its write
  local function void take_fill(int cycle);
    int offset = 4 + cfg.lat_max() + ((cfg.read_ports == 1) ? 1 : 0);
    int claim = -1;
    foreach (fill_take_cycle[i]) begin
      if (fill_take_cycle[i] < cycle) begin
        claim = i;
        break;
      end
    end
    if (claim >= 0) begin
      schedule_completion(cycle + offset + 1);
      fill_take_cycle.delete(claim);
    end

    if (fill_ready && fill_offer_cycle.size() > 0) begin
      int first = 0;
      foreach (fill_offer_cycle[i]) begin
        if (fill_offer_cycle[i] < fill_offer_cycle[first]) first = i;
      end
      if (fill_offer_cycle[first] <= cycle) begin
        fill_take_cycle.push_back(cycle);
        fill_offer_cycle.delete(first);
        fills++;
      end
    end
  endfunction

  local function void schedule_completion(int cycle);
    if (cycle < completions_at.size()) completions_at[cycle]++;
  endfunction

  // Bind to the port of the class with the fewest queued micro-ops, lowest index on a tie
  local function int bind_port(int cls, int group_queued[8]);
    int best = -1;
    for (int port = 0; port < cfg.issue_width; port++) begin
      if (!cfg.port_mask[port][cls]) continue;
      if (best < 0 || port_queued[port] + group_queued[port]
          < port_queued[best] + group_queued[best]) begin
        best = port;
      end
    end
    return best;
  endfunction

  local function int free_entry();
    for (int entry = 0; entry < cfg.iq_entries; entry++) begin
      if (!entry_valid[entry]) return entry;
    end
    $fatal(1, "[perf] dispatch found no free queue entry");
    return -1;
  endfunction

  local function int active_threads();
    return (workload_threads < cfg.threads) ? workload_threads : cfg.threads;
  endfunction

  local function int pick_ready_thread();
    int ready[$];
    for (int t = 0; t < active_threads(); t++) begin
      if (thread_ready[t]) ready.push_back(t);
    end
    return ready[draw(ready.size())];
  endfunction

  // Draw a class in the ratio 5 ALU to 1 multiply to 2 load
  local function int pick_class();
    int value = draw(8);
    if (value < 5) return 0;
    if (value < 6) return 1;
    return 2;
  endfunction

  // Draw below a bound from a splitmix64 stream of the model's own
  local function int draw(int bound);
    random_state += 64'h9E37_79B9_7F4A_7C15;
    return int'(pyr_mix64(random_state) % 64'(bound));
  endfunction
endclass
