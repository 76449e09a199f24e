// Progress guard checker

`include "pyr_chk_macros.svh"

module pyr_guard_chk #(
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

    // Queue view of the guard
    input wire [IQ_ENTRIES-1:0] oldest_in_thread,
    input wire [IQ_ENTRIES*pyr_index_bits(THREADS)-1:0] entry_thread,
    input wire [IQ_ENTRIES-1:0] entry_killed,
    input wire [IQ_ENTRIES-1:0] entry_leave,

    // Progress guard
    input wire guard_active,
    input wire [THREADS-1:0] guard_watch_valid,
    input wire [THREADS*$clog2(IQ_ENTRIES)-1:0] guard_watch_entry
);

  `include "pyr_defs.vh"

  localparam DRAIN = LAT_MAX - LAT_MIN + TWO_BEAT + 1;
  localparam SPAN = ((DRAIN > 2) ? DRAIN : 2) + 3 + TWO_BEAT;
  localparam GAP = (GUARD_WAIT < 2 * GUARD_KILLS - 1) ? GUARD_WAIT : 2 * GUARD_KILLS - 1;
  localparam TURNS_LATE = (GUARD_WAIT + THREADS) / GAP + 1;
  localparam TURNS_ROUND = GUARD_WAIT / GAP + 2;
  localparam TURNS = (TURNS_LATE < TURNS_ROUND) ? TURNS_LATE : TURNS_ROUND;
  localparam PROGRESS_BOUND = 2 + GUARD_WAIT + THREADS + SPAN + (THREADS - 1) * TURNS * SPAN;
  localparam WAIT_BITS = $clog2(PROGRESS_BOUND + 1) + 1;
  localparam SPAN_BITS = $clog2(SPAN + 1) + 1;

  // Keep the previous cycle of the guard inputs
  logic [SPAN_BITS-1:0] active_q;
  logic [IQ_ENTRIES-1:0] killed_q;
  logic [IQ_ENTRIES-1:0] oldest_q;
  logic [IQ_ENTRIES-1:0] leave_q;
  logic [THREADS-1:0] watch_q;
  logic [THREADS*ENTRY_BITS-1:0] entry_q;

  always_ff @(posedge clk) begin
    if (rst || !guard_active) begin
      active_q <= '0;
    end else if (active_q <= SPAN_BITS'(SPAN)) begin
      active_q <= active_q + 1'b1;
    end
    if (rst) begin
      killed_q <= '0;
      oldest_q <= '0;
      leave_q  <= '0;
      watch_q  <= '0;
    end else begin
      killed_q <= entry_killed;
      oldest_q <= oldest_in_thread;
      leave_q  <= entry_leave;
      watch_q  <= guard_watch_valid;
    end
    entry_q <= guard_watch_entry;
  end

  // Check that a guard is active for at most SPAN cycles
  `PYR_ASSERT(guard_span_exact, guard_active, active_q < SPAN_BITS'(SPAN))

  // Check the entries the guard watches and counts
  for (genvar e = 0; e < IQ_ENTRIES; e++) begin : g_entry
    logic [THREAD_BITS-1:0] thread;

    assign thread = entry_thread[e*THREAD_BITS+:THREAD_BITS];

    `PYR_ASSERT(guard_kill_apart, killed_q[e], !entry_killed[e])
    `PYR_ASSERT(guard_leave_gone, oldest_q[e] && leave_q[e], !oldest_in_thread[e])
    `PYR_ASSERT(guard_oldest_thread, oldest_in_thread[e], int'(thread) < THREADS)

    for (genvar f = e + 1; f < IQ_ENTRIES; f++) begin : g_pair
      `PYR_ASSERT(guard_oldest_once, oldest_in_thread[e] && oldest_in_thread[f],
                  thread != entry_thread[f*THREAD_BITS+:THREAD_BITS])
    end
  end

  // Count the cycles each thread's watched micro-op has waited
  for (genvar t = 0; t < THREADS; t++) begin : g_thread
    logic [ENTRY_BITS-1:0] entry;
    logic same;
    logic [WAIT_BITS-1:0] wait_q;

    assign entry = guard_watch_entry[t*ENTRY_BITS+:ENTRY_BITS];
    assign same  = watch_q[t] && entry_q[t*ENTRY_BITS+:ENTRY_BITS] == entry;

    // Restart when the watch moves or drops, or its micro-op leaves the queue
    always_ff @(posedge clk) begin
      if (rst || !guard_watch_valid[t] || entry_leave[entry]) begin
        wait_q <= '0;
      end else if (!same) begin
        wait_q <= WAIT_BITS'(1);
      end else if (wait_q <= WAIT_BITS'(PROGRESS_BOUND)) begin
        wait_q <= wait_q + 1'b1;
      end
    end

    // Stop one cycle early, because the watch register shows a micro-op one
    // cycle after it becomes the oldest settled one and the bound ends at the
    // issue port, one cycle after the read stage.
    `PYR_ASSERT(progress_bound, guard_watch_valid[t] && same,
                wait_q < WAIT_BITS'(PROGRESS_BOUND - 1))
  end

endmodule
