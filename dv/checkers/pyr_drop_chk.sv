// Issue group drop checker

`include "pyr_chk_macros.svh"

module pyr_drop_chk #(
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

    // Flush
    input wire s_flush_valid,
    input wire [pyr_index_bits(THREADS)-1:0] s_flush_thread,
    input wire [ROB_BITS-1:0] s_flush_rob,

    // Issue group
    input wire [ISSUE_WIDTH-1:0] ar_valid,
    input wire [ISSUE_WIDTH*pyr_index_bits(THREADS)-1:0] ar_thread,
    input wire [ISSUE_WIDTH*ROB_BITS-1:0] ar_rob,
    input wire [ISSUE_WIDTH-1:0] ar_dropped
);

  `include "pyr_defs.vh"
  `include "pyr_chk_functions.svh"

  // Keep the flush of the select cycle
  logic flush_valid_q;
  logic [THREAD_BITS-1:0] flush_thread_q;
  logic [ROB_BITS-1:0] flush_rob_q;

  always_ff @(posedge clk) begin
    flush_valid_q <= !rst && s_flush_valid;
    flush_thread_q <= s_flush_thread;
    flush_rob_q <= s_flush_rob;
  end

  // Drop exactly the issue group members that flush removes
  for (genvar p = 0; p < ISSUE_WIDTH; p++) begin : g_port
    wire [THREAD_BITS-1:0] thread = ar_thread[p*THREAD_BITS+:THREAD_BITS];
    wire [ROB_BITS-1:0] rob = ar_rob[p*ROB_BITS+:ROB_BITS];
    wire expected = ar_valid[p] && flush_valid_q && thread == flush_thread_q
        && rob_younger(rob, flush_rob_q);

    `PYR_ASSERT(drop_flushed, 1'b1, ar_dropped[p] == expected)
  end

endmodule
