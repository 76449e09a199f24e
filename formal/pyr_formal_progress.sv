// Progress guard properties

module pyr_formal_progress #(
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
    input wire [IQ_ENTRIES-1:0] entry_leave,

    // Progress guard
    input wire [THREADS-1:0] guard_watch_valid,
    input wire [THREADS*$clog2(IQ_ENTRIES)-1:0] guard_watch_entry
);

  localparam ENTRY_BITS = $clog2(IQ_ENTRIES);
  localparam LAT_MAX = (LAT_ALU > LAT_MUL)
      ? ((LAT_ALU > LAT_LOAD) ? LAT_ALU : LAT_LOAD)
      : ((LAT_MUL > LAT_LOAD) ? LAT_MUL : LAT_LOAD);
  localparam LAT_MIN = (LAT_ALU < LAT_MUL)
      ? ((LAT_ALU < LAT_LOAD) ? LAT_ALU : LAT_LOAD)
      : ((LAT_MUL < LAT_LOAD) ? LAT_MUL : LAT_LOAD);
  localparam TB = (READ_PORTS == 1) ? 1 : 0;

  // Guard bound
  localparam DRAIN = LAT_MAX - LAT_MIN + TB + 1;
  localparam SPAN = ((DRAIN > 2) ? DRAIN : 2) + 3 + TB;
  localparam GAP = (GUARD_WAIT < 2 * GUARD_KILLS - 1) ? GUARD_WAIT : 2 * GUARD_KILLS - 1;
  localparam TURNS_LATE = (GUARD_WAIT + THREADS) / GAP + 1;
  localparam TURNS_ROUND = GUARD_WAIT / GAP + 2;
  localparam TURNS = (TURNS_LATE < TURNS_ROUND) ? TURNS_LATE : TURNS_ROUND;
  localparam PROGRESS_BOUND = 2 + GUARD_WAIT + THREADS + SPAN + (THREADS - 1) * TURNS * SPAN;
  localparam WAIT_BITS = $clog2(PROGRESS_BOUND + 1) + 1;

  // Cycles each thread's watched micro-op has waited
  reg [THREADS-1:0] watch_reg;
  reg [THREADS*ENTRY_BITS-1:0] entry_reg;

  always @(posedge clk) begin
    if (rst) begin
      watch_reg <= '0;
    end else begin
      watch_reg <= guard_watch_valid;
    end
    entry_reg <= guard_watch_entry;
  end

  genvar t;
  generate
    for (t = 0; t < THREADS; t = t + 1) begin : g_thread
      wire [ENTRY_BITS-1:0] entry = guard_watch_entry[t*ENTRY_BITS+:ENTRY_BITS];
      wire same = watch_reg[t] && entry_reg[t*ENTRY_BITS+:ENTRY_BITS] == entry;
      reg [WAIT_BITS-1:0] wait_reg;
      wire left = entry_leave[entry];

      // Restart the count when the watch moves or drops, or its micro-op
      // leaves the queue through the read stage or a flush
      always @(posedge clk) begin
        if (rst || !guard_watch_valid[t] || left) begin
          wait_reg <= '0;
        end else if (!same) begin
          wait_reg <= WAIT_BITS'(1);
        end else if (wait_reg <= WAIT_BITS'(PROGRESS_BOUND)) begin
          wait_reg <= wait_reg + 1'b1;
        end
      end

      // Stop one cycle short of the bound, because the watch register shows
      // a micro-op a cycle after it qualifies and the bound ends at the issue
      // port, a cycle after the read stage.
      progress_bound :
      assert property (@(posedge clk)
          rst || !(guard_watch_valid[t] && same) || wait_reg < WAIT_BITS'(PROGRESS_BOUND - 1));
    end
  endgenerate

endmodule
