// Formal harness for pyr_sched_guard

module pyr_formal_guard_top #(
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

    // Queue view, free within the guard facts
    input wire [IQ_ENTRIES-1:0] oldest_in_thread,
    input wire [IQ_ENTRIES*((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] entry_thread,
    input wire [IQ_ENTRIES-1:0] entry_killed,
    input wire [IQ_ENTRIES-1:0] entry_leave
);

  localparam ENTRY_BITS = $clog2(IQ_ENTRIES);

  // Reset in the first cycle only
  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;

  env_reset_first :
  assume property (@(posedge clk) rst == !started_reg);

  // Instantiate the guard
  wire guard_hold;
  wire guard_serve;
  wire [ENTRY_BITS-1:0] guard_entry;
  wire guard_fill_pause;
  wire guard_active;
  wire [THREADS-1:0] guard_watch_valid;
  wire [THREADS*ENTRY_BITS-1:0] guard_watch_entry;
  wire perf_guard;

  pyr_sched_guard #(
      .THREADS(THREADS),
      .PREGS(PREGS),
      .BANKS(BANKS),
      .READ_PORTS(READ_PORTS),
      .WRITE_PORTS(WRITE_PORTS),
      .ISSUE_WIDTH(ISSUE_WIDTH),
      .DATA_BITS(DATA_BITS),
      .IQ_ENTRIES(IQ_ENTRIES),
      .IQ_THREAD_CAP(IQ_THREAD_CAP),
      .LAT_ALU(LAT_ALU),
      .LAT_MUL(LAT_MUL),
      .LAT_LOAD(LAT_LOAD),
      .BYPASS_SKIP(BYPASS_SKIP),
      .READ_SHARE(READ_SHARE),
      .PORT_CLASSES(PORT_CLASSES),
      .ROB_BITS(ROB_BITS),
      .OP_BITS(OP_BITS),
      .GUARD_KILLS(GUARD_KILLS),
      .GUARD_WAIT(GUARD_WAIT)
  ) u_guard (
      .clk(clk),
      .rst(rst),
      .oldest_in_thread(oldest_in_thread),
      .entry_thread(entry_thread),
      .entry_killed(entry_killed),
      .entry_leave(entry_leave),
      .guard_hold(guard_hold),
      .guard_serve(guard_serve),
      .guard_entry(guard_entry),
      .guard_fill_pause(guard_fill_pause),
      .guard_active(guard_active),
      .guard_watch_valid(guard_watch_valid),
      .guard_watch_entry(guard_watch_entry),
      .perf_guard(perf_guard)
  );

  // Assume the facts the guard task proves on the whole block
  pyr_formal_guard #(
      .THREADS(THREADS),
      .PREGS(PREGS),
      .BANKS(BANKS),
      .READ_PORTS(READ_PORTS),
      .WRITE_PORTS(WRITE_PORTS),
      .ISSUE_WIDTH(ISSUE_WIDTH),
      .DATA_BITS(DATA_BITS),
      .IQ_ENTRIES(IQ_ENTRIES),
      .IQ_THREAD_CAP(IQ_THREAD_CAP),
      .LAT_ALU(LAT_ALU),
      .LAT_MUL(LAT_MUL),
      .LAT_LOAD(LAT_LOAD),
      .BYPASS_SKIP(BYPASS_SKIP),
      .READ_SHARE(READ_SHARE),
      .PORT_CLASSES(PORT_CLASSES),
      .ROB_BITS(ROB_BITS),
      .OP_BITS(OP_BITS),
      .GUARD_KILLS(GUARD_KILLS),
      .GUARD_WAIT(GUARD_WAIT),
      .ASSUMED(1)
  ) u_facts (
      .clk(clk),
      .rst(rst),
      .oldest_in_thread(oldest_in_thread),
      .entry_thread(entry_thread),
      .entry_killed(entry_killed),
      .entry_leave(entry_leave),
      .guard_active(guard_active)
  );

  // Check the progress bound
  pyr_formal_progress #(
      .THREADS(THREADS),
      .PREGS(PREGS),
      .BANKS(BANKS),
      .READ_PORTS(READ_PORTS),
      .WRITE_PORTS(WRITE_PORTS),
      .ISSUE_WIDTH(ISSUE_WIDTH),
      .DATA_BITS(DATA_BITS),
      .IQ_ENTRIES(IQ_ENTRIES),
      .IQ_THREAD_CAP(IQ_THREAD_CAP),
      .LAT_ALU(LAT_ALU),
      .LAT_MUL(LAT_MUL),
      .LAT_LOAD(LAT_LOAD),
      .BYPASS_SKIP(BYPASS_SKIP),
      .READ_SHARE(READ_SHARE),
      .PORT_CLASSES(PORT_CLASSES),
      .ROB_BITS(ROB_BITS),
      .OP_BITS(OP_BITS),
      .GUARD_KILLS(GUARD_KILLS),
      .GUARD_WAIT(GUARD_WAIT)
  ) u_progress (
      .clk(clk),
      .rst(rst),
      .entry_leave(entry_leave),
      .guard_watch_valid(guard_watch_valid),
      .guard_watch_entry(guard_watch_entry)
  );

endmodule
