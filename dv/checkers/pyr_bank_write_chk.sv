// Bank write port checker

`include "pyr_chk_macros.svh"

module pyr_bank_write_chk #(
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

    // Write lanes
    input wire [2*ISSUE_WIDTH:0] wr_due,
    input wire [2*ISSUE_WIDTH:0] wr_valid,
    input wire [(2*ISSUE_WIDTH+1)*$clog2(PREGS)-1:0] wr_tag
);

  `include "pyr_defs.vh"

  // Lane fields
  logic [TAG_BITS-1:0] lane_tag[COMPLETION_LANES];
  int bank_writes[BANKS];
  int bank_due[BANKS];

  always_comb begin
    for (int k = 0; k < COMPLETION_LANES; k++) lane_tag[k] = wr_tag[k*TAG_BITS+:TAG_BITS];
    for (int b = 0; b < BANKS; b++) begin
      bank_writes[b] = 0;
      bank_due[b] = 0;
      for (int k = 0; k < COMPLETION_LANES; k++) begin
        if (wr_valid[k] && int'(lane_tag[k][BANK_BITS-1:0]) == b) bank_writes[b]++;
        if (wr_due[k] && int'(lane_tag[k][BANK_BITS-1:0]) == b) bank_due[b]++;
      end
    end
  end

  // Check writes and due lanes per bank
  // The register file steers its write ports on wr_due alone, so the due
  // lanes of a bank must fit its ports even when the flush clears some of
  // their wr_valid bits.
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    `PYR_ASSERT(write_bank_limit, 1'b1, bank_writes[b] <= WRITE_PORTS)
    `PYR_ASSERT(write_due_limit, 1'b1, bank_due[b] <= WRITE_PORTS)
  end

  // Check that every write is due
  for (genvar k = 0; k < COMPLETION_LANES; k++) begin : g_due
    `PYR_ASSERT(write_valid_due, wr_valid[k], wr_due[k])
  end

  // Check that no tag is written twice
  for (genvar k = 0; k < COMPLETION_LANES; k++) begin : g_lane
    for (genvar j = k + 1; j < COMPLETION_LANES; j++) begin : g_pair
      `PYR_ASSERT(write_tag_once, wr_valid[k] && wr_valid[j], lane_tag[k] != lane_tag[j])
    end
  end

endmodule
