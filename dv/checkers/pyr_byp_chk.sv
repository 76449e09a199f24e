// Bypass skip producer checker

`include "pyr_chk_macros.svh"

module pyr_byp_chk #(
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
    parameter DUE_SLOTS = 4,
    parameter DUE_ISSUE = 2,
    parameter DUE_LATE_ISSUE = 3
) (
    input wire clk,
    input wire rst,

    // Producer timing of each issue port
    input wire [ISSUE_WIDTH*DUE_SLOTS-1:0] port_due_valid,
    input wire [ISSUE_WIDTH*DUE_SLOTS-1:0] port_read_due
);

  `include "pyr_defs.vh"

  // Check one producer per port in each skip cycle
  //
  // The read-stage producer counts before its kill verdict, as it does in the
  // skip compare, so a micro-op killed in its read stage must not meet an
  // in-flight producer either.
  for (genvar p = 0; p < ISSUE_WIDTH; p++) begin : g_port
    `PYR_ASSERT(skip_issue_one_producer, port_read_due[p*DUE_SLOTS+DUE_ISSUE],
                !port_due_valid[p*DUE_SLOTS+DUE_ISSUE])
    `PYR_ASSERT(skip_late_one_producer, port_read_due[p*DUE_SLOTS+DUE_LATE_ISSUE],
                !port_due_valid[p*DUE_SLOTS+DUE_LATE_ISSUE])
  end

endmodule
