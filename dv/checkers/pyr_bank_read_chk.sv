// Bank read port checker

`include "pyr_chk_macros.svh"

module pyr_bank_read_chk #(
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

    // Read stage
    input wire [ISSUE_WIDTH-1:0] rd_valid,
    input wire [ISSUE_WIDTH-1:0] rd_src0_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] rd_src0_tag,
    input wire [ISSUE_WIDTH-1:0] rd_src1_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] rd_src1_tag,

    // Bank reads
    input wire [BANKS*READ_PORTS-1:0] rd_bank_read_en,
    input wire [BANKS*READ_PORTS*$clog2(PREGS/BANKS)-1:0] rd_bank_read_row,
    input wire [2*ISSUE_WIDTH-1:0] rd_slot_read,
    input wire [2*ISSUE_WIDTH*$clog2(BANKS*READ_PORTS)-1:0] rd_slot_port,

    // Conflicts
    input wire [ISSUE_WIDTH-1:0] rd_conflict_read,
    input wire [ISSUE_WIDTH-1:0] rd_conflict_write,
    input wire rd_conflict_any
);

  `include "pyr_defs.vh"

  // Operand slot fields
  //
  // Slots of an empty issue port or of a source that is not valid are left
  // out, because they deliver to no micro-op.
  logic [OPERANDS-1:0] slot_source;
  logic [OPERANDS-1:0] slot_reads;
  logic [TAG_BITS-1:0] slot_tag[OPERANDS];
  logic [BANK_BITS-1:0] slot_bank[OPERANDS];
  logic [ROW_BITS-1:0] slot_row[OPERANDS];
  logic [BANK_PORT_BITS-1:0] slot_port[OPERANDS];

  always_comb begin
    for (int p = 0; p < ISSUE_WIDTH; p++) begin
      slot_source[2*p] = rd_src0_valid[p];
      slot_source[2*p+1] = rd_src1_valid[p];
      slot_tag[2*p] = rd_src0_tag[p*TAG_BITS+:TAG_BITS];
      slot_tag[2*p+1] = rd_src1_tag[p*TAG_BITS+:TAG_BITS];
    end
    for (int o = 0; o < OPERANDS; o++) begin
      slot_bank[o]  = slot_tag[o][BANK_BITS-1:0];
      slot_row[o]   = slot_tag[o][TAG_BITS-1:BANK_BITS];
      slot_port[o]  = rd_slot_port[o*BANK_PORT_BITS+:BANK_PORT_BITS];
      slot_reads[o] = rd_slot_read[o] && rd_valid[o/2] && slot_source[o];
    end
  end

  // Count the ports each bank serves, by the bank of their first reader
  logic [OPERANDS-1:0] first_reader;
  int bank_ports[BANKS];

  always_comb begin
    for (int o = 0; o < OPERANDS; o++) begin
      first_reader[o] = slot_reads[o];
      for (int j = 0; j < o; j++) begin
        if (slot_reads[j] && slot_port[j] == slot_port[o]) first_reader[o] = 1'b0;
      end
    end
    for (int b = 0; b < BANKS; b++) begin
      bank_ports[b] = 0;
      for (int o = 0; o < OPERANDS; o++) begin
        if (first_reader[o] && int'(slot_bank[o]) == b) bank_ports[b]++;
      end
    end
  end

  // Check each operand slot against the port it names
  for (genvar o = 0; o < OPERANDS; o++) begin : g_slot
    logic [ROW_BITS-1:0] port_row;
    logic port_known;
    logic port_enabled;
    logic port_in_bank;

    assign port_row = rd_bank_read_row[int'(slot_port[o])*ROW_BITS+:ROW_BITS];
    assign port_known = int'(slot_port[o]) < BANK_PORTS;
    assign port_enabled = port_known && rd_bank_read_en[slot_port[o]];
    assign port_in_bank = int'(slot_port[o]) / READ_PORTS == int'(slot_bank[o]);

    `PYR_ASSERT(read_slot_bank, slot_reads[o], port_known && port_in_bank)
    `PYR_ASSERT(read_slot_row, slot_reads[o], port_enabled && port_row == slot_row[o])

    for (genvar j = o + 1; j < OPERANDS; j++) begin : g_pair
      `PYR_ASSERT(read_port_shared, slot_reads[o] && slot_reads[j] && slot_port[o] == slot_port[j],
                  slot_tag[o] == slot_tag[j])
    end
  end

  // Check the ports used per bank
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    `PYR_ASSERT(read_bank_limit, 1'b1, bank_ports[b] <= READ_PORTS)
  end

  // Check the registered conflict summary
  `PYR_ASSERT(read_conflict_any, 1'b1, rd_conflict_any == |{rd_conflict_read, rd_conflict_write})

endmodule
