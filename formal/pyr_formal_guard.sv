// Progress guard facts

module pyr_formal_guard #(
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
    parameter GUARD_WAIT = 64,
    parameter ASSUMED = 0
) (
    input wire clk,
    input wire rst,

    // Queue view of the guard
    input wire [IQ_ENTRIES-1:0] oldest_in_thread,
    input wire [IQ_ENTRIES*((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] entry_thread,
    input wire [IQ_ENTRIES-1:0] entry_killed,
    input wire [IQ_ENTRIES-1:0] entry_leave,

    // Progress guard
    input wire guard_active
);

  localparam THREAD_BITS = (THREADS > 1) ? $clog2(THREADS) : 1;
  localparam LAT_MAX = (LAT_ALU > LAT_MUL)
      ? ((LAT_ALU > LAT_LOAD) ? LAT_ALU : LAT_LOAD)
      : ((LAT_MUL > LAT_LOAD) ? LAT_MUL : LAT_LOAD);
  localparam LAT_MIN = (LAT_ALU < LAT_MUL)
      ? ((LAT_ALU < LAT_LOAD) ? LAT_ALU : LAT_LOAD)
      : ((LAT_MUL < LAT_LOAD) ? LAT_MUL : LAT_LOAD);
  localparam TB = (READ_PORTS == 1) ? 1 : 0;
  localparam DRAIN = LAT_MAX - LAT_MIN + TB + 1;
  localparam SPAN = ((DRAIN > 2) ? DRAIN : 2) + 3 + TB;
  localparam SPAN_BITS = $clog2(SPAN + 1) + 1;

  `define PYR_FORMAL_FACT(label, expr) \
  if (ASSUMED) begin : label``_assumed \
    label: assume property (@(posedge clk) rst || (expr)); \
  end else begin : label``_asserted \
    label: assert property (@(posedge clk) rst || (expr)); \
  end

  // Count the active cycles of the current guard before this one
  reg [ SPAN_BITS-1:0] active_reg;
  reg [IQ_ENTRIES-1:0] killed_reg;
  reg [IQ_ENTRIES-1:0] oldest_reg;
  reg [IQ_ENTRIES-1:0] leave_reg;

  always @(posedge clk) begin
    if (rst || !guard_active) begin
      active_reg <= '0;
    end else if (active_reg <= SPAN_BITS'(SPAN)) begin
      active_reg <= active_reg + 1'b1;
    end
    if (rst) begin
      killed_reg <= '0;
      oldest_reg <= '0;
      leave_reg  <= '0;
    end else begin
      killed_reg <= entry_killed;
      oldest_reg <= oldest_in_thread;
      leave_reg  <= entry_leave;
    end
  end

  // Check that a guard is active for at most SPAN cycles
  generate
    `PYR_FORMAL_FACT(guard_span_exact, !guard_active || active_reg < SPAN_BITS'(SPAN))
  endgenerate

  genvar e;
  genvar f;
  generate
    for (e = 0; e < IQ_ENTRIES; e = e + 1) begin : g_entry
      wire [THREAD_BITS-1:0] thread = entry_thread[e*THREAD_BITS+:THREAD_BITS];

      // Check that an entry is never killed in two cycles running
      `PYR_FORMAL_FACT(guard_kill_apart, !(killed_reg[e] && entry_killed[e]))

      // Check that an oldest entry that leaves is gone from the next cycle
      `PYR_FORMAL_FACT(guard_leave_gone, !(oldest_reg[e] && leave_reg[e] && oldest_in_thread[e]))

      // Check that each thread has at most one oldest entry
      `PYR_FORMAL_FACT(guard_oldest_thread, !oldest_in_thread[e] || int'(thread) < THREADS)

      for (f = e + 1; f < IQ_ENTRIES; f = f + 1) begin : g_pair
        `PYR_FORMAL_FACT(guard_oldest_once,
                         !(oldest_in_thread[e] && oldest_in_thread[f])
            || thread != entry_thread[f*THREAD_BITS+:THREAD_BITS])
      end
    end

  endgenerate

  `undef PYR_FORMAL_FACT

endmodule
