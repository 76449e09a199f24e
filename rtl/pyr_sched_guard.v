// Progress guard

module pyr_sched_guard #(
    parameter THREADS = 4,
    parameter PREGS = 512,
    parameter BANKS = 16,
    parameter READ_PORTS = 4,
    parameter WRITE_PORTS = 2,
    parameter ISSUE_WIDTH = 8,
    parameter DATA_BITS = 64,
    parameter IQ_ENTRIES = 64,
    parameter IQ_THREAD_CAP = 32,
    parameter LAT_ALU = 1,
    parameter LAT_MUL = 3,
    parameter LAT_LOAD = 4,
    parameter BYPASS_SKIP = 1,
    parameter READ_SHARE = 1,
    parameter [3*ISSUE_WIDTH-1:0] PORT_CLASSES = 24'o44211111,
    parameter ROB_BITS = 8,
    parameter OP_BITS = 8,
    parameter GUARD_KILLS = 4,
    parameter GUARD_WAIT = 64
) (
    input wire clk,
    input wire rst,

    // Queue view
    input wire [IQ_ENTRIES-1:0] oldest_in_thread,
    input wire [IQ_ENTRIES*pyr_index_bits(THREADS)-1:0] entry_thread,
    input wire [IQ_ENTRIES-1:0] entry_killed,
    input wire [IQ_ENTRIES-1:0] entry_leave,

    // Select control
    output wire guard_hold,
    output wire guard_serve,
    output wire [$clog2(IQ_ENTRIES)-1:0] guard_entry,

    output wire guard_fill_pause,
    output wire guard_active,
    output wire [THREADS-1:0] guard_watch_valid,
    output wire [THREADS*$clog2(IQ_ENTRIES)-1:0] guard_watch_entry,
    output wire perf_guard
);

  `include "pyr_defs.vh"

  localparam DRAIN_CYCLES = WRITE_OFFSET_MAX - WRITE_OFFSET_MIN;
  localparam DRAIN_BITS = $clog2(DRAIN_CYCLES + 1);
  localparam [DRAIN_BITS-1:0] DRAIN_LAST = DRAIN_CYCLES[DRAIN_BITS-1:0] - 1'b1;
  localparam KILL_BITS = $clog2(GUARD_KILLS + 1);
  localparam WAIT_BITS = $clog2(GUARD_WAIT + 1);
  localparam [THREAD_BITS-1:0] LAST_THREAD = THREADS[THREAD_BITS-1:0] - 1'b1;

  reg [THREADS-1:0] watch_valid_reg;
  reg [THREADS*ENTRY_BITS-1:0] watch_entry_reg;
  reg [THREADS*KILL_BITS-1:0] kills_reg;
  reg [THREADS*WAIT_BITS-1:0] wait_reg;
  reg active_reg;
  reg draining_reg;
  reg [DRAIN_BITS-1:0] drain_reg;
  reg [THREAD_BITS-1:0] thread_reg;
  reg [ENTRY_BITS-1:0] entry_reg;
  reg [THREAD_BITS-1:0] pointer_reg;
  reg perf_guard_reg;

  // Drop the guard once its micro-op has left the queue. The watched entry
  // is a cycle old, so a thread whose entry is gone or leaving asks for
  // nothing, because a guard started on it would never drop.
  wire drop = active_reg & entry_leave[entry_reg];

  // Watch the oldest settled micro-op of each thread
  reg [THREADS-1:0] watch_valid_next;
  reg [THREADS*ENTRY_BITS-1:0] watch_entry_next;
  reg [THREADS*KILL_BITS-1:0] kills_next;
  reg [THREADS*WAIT_BITS-1:0] wait_next;
  reg [THREADS-1:0] request;
  integer t;
  integer e;

  always @(*) begin
    watch_valid_next = {THREADS{1'b0}};
    watch_entry_next = {THREADS * ENTRY_BITS{1'b0}};
    for (t = 0; t < THREADS; t = t + 1) begin
      for (e = 0; e < IQ_ENTRIES; e = e + 1) begin
        if (oldest_in_thread[e] && entry_thread[e*THREAD_BITS+:THREAD_BITS] == t[THREAD_BITS-1:0]) begin
          watch_valid_next[t] = 1'b1;
          watch_entry_next[t*ENTRY_BITS+:ENTRY_BITS] =
              watch_entry_next[t*ENTRY_BITS+:ENTRY_BITS] | e[ENTRY_BITS-1:0];
        end
      end
    end
  end

  // Count kills and waiting cycles, frozen while any guard is active
  always @(*) begin
    for (t = 0; t < THREADS; t = t + 1) begin
      kills_next[t*KILL_BITS+:KILL_BITS] = kills_reg[t*KILL_BITS+:KILL_BITS];
      wait_next[t*WAIT_BITS+:WAIT_BITS] = wait_reg[t*WAIT_BITS+:WAIT_BITS];
      request[t] = watch_valid_reg[t] & ~entry_leave[watch_entry_reg[t*ENTRY_BITS+:ENTRY_BITS]]
          & ((kills_reg[t*KILL_BITS+:KILL_BITS] >= GUARD_KILLS[KILL_BITS-1:0])
          | (wait_reg[t*WAIT_BITS+:WAIT_BITS] >= GUARD_WAIT[WAIT_BITS-1:0]));
      if (watch_valid_next[t] != watch_valid_reg[t]
          || watch_entry_next[t*ENTRY_BITS+:ENTRY_BITS] != watch_entry_reg[t*ENTRY_BITS+:ENTRY_BITS]
          || (drop && thread_reg == t[THREAD_BITS-1:0])) begin
        kills_next[t*KILL_BITS+:KILL_BITS] = {KILL_BITS{1'b0}};
        wait_next[t*WAIT_BITS+:WAIT_BITS]  = {WAIT_BITS{1'b0}};
      end else if (!active_reg && watch_valid_reg[t]) begin
        if (entry_killed[watch_entry_reg[t*ENTRY_BITS+:ENTRY_BITS]]
            && kills_reg[t*KILL_BITS+:KILL_BITS] < GUARD_KILLS[KILL_BITS-1:0]) begin
          kills_next[t*KILL_BITS+:KILL_BITS] = kills_reg[t*KILL_BITS+:KILL_BITS] + 1'b1;
        end
        if (wait_reg[t*WAIT_BITS+:WAIT_BITS] < GUARD_WAIT[WAIT_BITS-1:0]) begin
          wait_next[t*WAIT_BITS+:WAIT_BITS] = wait_reg[t*WAIT_BITS+:WAIT_BITS] + 1'b1;
        end
      end
    end
  end

  // Serve requests in round-robin order from the pointer
  reg chosen_valid;
  reg [THREAD_BITS-1:0] chosen;
  integer offset;
  integer candidate;

  always @(*) begin
    chosen_valid = 1'b0;
    chosen = {THREAD_BITS{1'b0}};
    for (offset = THREADS - 1; offset >= 0; offset = offset - 1) begin
      candidate = offset + {{(32 - THREAD_BITS) {1'b0}}, pointer_reg};
      if (candidate >= THREADS) begin
        candidate = candidate - THREADS;
      end
      if (request[candidate]) begin
        chosen_valid = 1'b1;
        chosen = candidate[THREAD_BITS-1:0];
      end
    end
  end

  wire start = ~active_reg & chosen_valid;
  wire [THREAD_BITS-1:0] pointer_next = (thread_reg == LAST_THREAD) ? {THREAD_BITS{1'b0}}
      : thread_reg + 1'b1;

  always @(posedge clk) begin
    if (rst) begin
      watch_valid_reg <= {THREADS{1'b0}};
      kills_reg <= {THREADS * KILL_BITS{1'b0}};
      wait_reg <= {THREADS * WAIT_BITS{1'b0}};
      active_reg <= 1'b0;
      draining_reg <= 1'b0;
      drain_reg <= {DRAIN_BITS{1'b0}};
      thread_reg <= {THREAD_BITS{1'b0}};
      entry_reg <= {ENTRY_BITS{1'b0}};
      pointer_reg <= {THREAD_BITS{1'b0}};
      perf_guard_reg <= 1'b0;
    end else begin
      watch_valid_reg <= watch_valid_next;
      kills_reg <= kills_next;
      wait_reg <= wait_next;
      perf_guard_reg <= active_reg;
      if (start) begin
        active_reg <= 1'b1;
        draining_reg <= 1'b1;
        drain_reg <= DRAIN_LAST;
        thread_reg <= chosen;
        entry_reg <= watch_entry_reg[chosen*ENTRY_BITS+:ENTRY_BITS];
      end else if (drop) begin
        active_reg   <= 1'b0;
        draining_reg <= 1'b0;
        pointer_reg  <= pointer_next;
      end else if (draining_reg) begin
        if (drain_reg == 0) begin
          draining_reg <= 1'b0;
        end else begin
          drain_reg <= drain_reg - 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    watch_entry_reg <= watch_entry_next;
  end

  assign guard_hold = active_reg;
  assign guard_serve = active_reg & ~draining_reg;
  assign guard_entry = entry_reg;
  assign guard_fill_pause = draining_reg;
  assign guard_active = active_reg;
  assign guard_watch_valid = watch_valid_reg;
  assign guard_watch_entry = watch_entry_reg;
  assign perf_guard = perf_guard_reg;

endmodule
