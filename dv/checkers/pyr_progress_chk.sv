// Progress bound checker

`include "pyr_chk_macros.svh"

module pyr_progress_chk #(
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

    // Progress guard
    input wire [THREADS-1:0] guard_watch_valid,
    input wire [THREADS*$clog2(IQ_ENTRIES)-1:0] guard_watch_entry,
    input wire perf_guard,

    // Queue entries
    input wire [IQ_ENTRIES-1:0] entry_valid,
    input wire [IQ_ENTRIES-1:0] entry_flush,

    // Read stage
    input wire [ISSUE_WIDTH-1:0] rd_pass,
    input wire [ISSUE_WIDTH*$clog2(IQ_ENTRIES)-1:0] rd_entry
);

  `include "pyr_defs.vh"

  // Progress bound of the guard, term by term as in the interface
  localparam DRAIN = LAT_MAX - LAT_MIN + TWO_BEAT + 1;
  localparam SPAN = ((DRAIN > 2) ? DRAIN : 2) + 3 + TWO_BEAT;
  localparam GAP = (GUARD_WAIT < 2 * GUARD_KILLS - 1) ? GUARD_WAIT : 2 * GUARD_KILLS - 1;
  localparam TURNS_LATE = (GUARD_WAIT + THREADS) / GAP + 1;
  localparam TURNS_ROUND = GUARD_WAIT / GAP + 2;
  localparam TURNS = (TURNS_LATE < TURNS_ROUND) ? TURNS_LATE : TURNS_ROUND;
  localparam PROGRESS_BOUND = 2 + GUARD_WAIT + THREADS + SPAN + (THREADS - 1) * TURNS * SPAN;
  localparam WAIT_BITS = $clog2(PROGRESS_BOUND + 1) + 1;

  // Cycles each thread's watched micro-op has waited
  logic [THREADS-1:0] watch_q;
  logic [THREADS*ENTRY_BITS-1:0] entry_q;
  logic [THREADS*WAIT_BITS-1:0] waits;
  logic [THREADS-1:0] passes;

  for (genvar t = 0; t < THREADS; t++) begin : g_thread
    logic [ENTRY_BITS-1:0] entry;
    logic passed;
    logic left;
    logic same;
    logic [WAIT_BITS-1:0] wait_reg;

    assign entry = guard_watch_entry[t*ENTRY_BITS+:ENTRY_BITS];
    assign same = watch_q[t] && entry_q[t*ENTRY_BITS+:ENTRY_BITS] == entry;
    assign waits[t*WAIT_BITS+:WAIT_BITS] = wait_reg;
    assign passes[t] = guard_watch_valid[t] && same && passed;
    assign left = passed || entry_flush[entry] || !entry_valid[entry];

    always_comb begin
      passed = 1'b0;
      for (int p = 0; p < ISSUE_WIDTH; p++) begin
        if (rd_pass[p] && rd_entry[p*ENTRY_BITS+:ENTRY_BITS] == entry) passed = 1'b1;
      end
    end

    // Restart the count when the watch moves or drops, or its micro-op
    // leaves the queue through the read stage or a flush
    always_ff @(posedge clk) begin
      if (rst || !guard_watch_valid[t] || left) begin
        wait_reg <= '0;
      end else if (!same) begin
        wait_reg <= WAIT_BITS'(1);
      end else if (wait_reg <= WAIT_BITS'(PROGRESS_BOUND)) begin
        wait_reg <= wait_reg + 1'b1;
      end
    end

    // Stop one cycle early, because the watch register shows a micro-op one
    // cycle after it becomes the oldest settled one and the bound ends at the
    // issue port, one cycle after the read stage.
    `PYR_ASSERT(progress_bound, guard_watch_valid[t] && same,
                wait_reg < WAIT_BITS'(PROGRESS_BOUND - 1))
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      watch_q <= '0;
    end else begin
      watch_q <= guard_watch_valid;
    end
    entry_q <= guard_watch_entry;
  end

`ifndef FORMAL
  // Record the longest waits and guards of the run
  //
  // A wait is counted from the cycle the micro-op becomes the oldest settled
  // one to the cycle it is on its issue port, which is the watch count at
  // its read-stage pass plus two. perf_guard reports the cycle before.
  int cycle_count;
  int longest_wait;
  int longest_thread;
  int longest_issue;
  int longest_open;
  int passes_seen;
  int guard_length;
  int longest_guard;
  int guards_seen;

  always_ff @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (rst) begin
      guard_length <= 0;
    end else begin
      for (int t = 0; t < THREADS; t++) begin
        int waited;
        waited = int'(waits[t*WAIT_BITS+:WAIT_BITS]) + 2;
        if (passes[t]) begin
          passes_seen <= passes_seen + 1;
          if (waited > longest_wait) begin
            longest_wait   <= waited;
            longest_thread <= t;
            longest_issue  <= cycle_count + 1;
          end
        end else if (guard_watch_valid[t] && waited > longest_open) begin
          longest_open <= waited;
        end
      end
      if (perf_guard) begin
        guard_length <= guard_length + 1;
      end else if (guard_length > 0) begin
        guards_seen  <= guards_seen + 1;
        guard_length <= 0;
      end
      if (perf_guard && guard_length + 1 > longest_guard) longest_guard <= guard_length + 1;
    end
  end

  final begin
    $display("[progress] bound %0d cycles, %0d watched micro-ops reached their issue port",
             PROGRESS_BOUND, passes_seen);
    if (passes_seen > 0) begin
      $display("[progress] longest wait %0d cycles, thread %0d, on its issue port in cycle %0d",
               longest_wait, longest_thread, longest_issue);
    end
    $display("[progress] longest wait still open or ended by a flush or an older micro-op: %0d",
             longest_open);
    $display("[progress] %0d guards, longest %0d cycles", guards_seen, longest_guard);
  end
`endif

endmodule
