// Arbitration stage

module pyr_arb #(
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

    // Issue group
    input wire [ISSUE_WIDTH-1:0] ar_valid,
    input wire [ISSUE_WIDTH*$clog2(IQ_ENTRIES)-1:0] ar_entry,
    input wire [ISSUE_WIDTH*((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] ar_thread,
    input wire [ISSUE_WIDTH*ROB_BITS-1:0] ar_rob,
    input wire [ISSUE_WIDTH*OP_BITS-1:0] ar_opcode,
    input wire [ISSUE_WIDTH*2-1:0] ar_class,
    input wire [ISSUE_WIDTH-1:0] ar_src0_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] ar_src0_tag,
    input wire [ISSUE_WIDTH-1:0] ar_src1_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] ar_src1_tag,
    input wire [ISSUE_WIDTH-1:0] ar_dest_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] ar_dest_tag,
    input wire [ISSUE_WIDTH-1:0] ar_two_beat,
    input wire [ISSUE_WIDTH*pyr_load_ports(PORT_CLASSES)*4-1:0] ar_spec,
    input wire [ISSUE_WIDTH*pyr_load_ports(PORT_CLASSES)*4-1:0] ar_spec_self,
    input wire [ISSUE_WIDTH*ISSUE_WIDTH-1:0] ar_older,

    // Repair, bypass and guard
    input wire [ISSUE_WIDTH-1:0] ar_kill,
    input wire [ISSUE_WIDTH-1:0] ar_flush,
    input wire [ISSUE_WIDTH-1:0] rd_kill,
    input wire [ISSUE_WIDTH-1:0] rd_flush,
    input wire [pyr_load_ports(PORT_CLASSES)*4-1:0] spec_hit,
    input wire [2*ISSUE_WIDTH-1:0] ar_skip,
    input wire guard_fill_pause,

    // Fill
    input wire s_fill_valid,
    output wire s_fill_ready,
    input wire [((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] s_fill_thread,
    input wire [ROB_BITS-1:0] s_fill_rob,
    input wire [$clog2(PREGS)-1:0] s_fill_tag,
    input wire [DATA_BITS-1:0] s_fill_data,

    // Flush
    input wire s_flush_valid,
    input wire [((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] s_flush_thread,
    input wire [ROB_BITS-1:0] s_flush_rob,

    // Read stage
    output wire [ISSUE_WIDTH-1:0] rd_valid,
    output wire [ISSUE_WIDTH-1:0] rd_last,
    output wire [ISSUE_WIDTH*$clog2(IQ_ENTRIES)-1:0] rd_entry,
    output wire [ISSUE_WIDTH*((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] rd_thread,
    output wire [ISSUE_WIDTH*ROB_BITS-1:0] rd_rob,
    output wire [ISSUE_WIDTH*OP_BITS-1:0] rd_opcode,
    output wire [ISSUE_WIDTH*2-1:0] rd_class,
    output wire [ISSUE_WIDTH-1:0] rd_src0_valid,
    output wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] rd_src0_tag,
    output wire [ISSUE_WIDTH-1:0] rd_src1_valid,
    output wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] rd_src1_tag,
    output wire [ISSUE_WIDTH-1:0] rd_dest_valid,
    output wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] rd_dest_tag,
    output wire [ISSUE_WIDTH-1:0] rd_two_beat,
    output wire [ISSUE_WIDTH-1:0] rd_hold,
    output wire [ISSUE_WIDTH*pyr_load_ports(PORT_CLASSES)*4-1:0] rd_spec,
    output wire [ISSUE_WIDTH*pyr_load_ports(PORT_CLASSES)*4-1:0] rd_spec_self,
    output wire [ISSUE_WIDTH-1:0] rd_conflict_read,
    output wire [ISSUE_WIDTH-1:0] rd_conflict_write,
    output wire [BANKS*READ_PORTS-1:0] rd_bank_read_en,
    output wire [BANKS*READ_PORTS*$clog2(PREGS/BANKS)-1:0] rd_bank_read_row,
    output wire [2*ISSUE_WIDTH-1:0] rd_slot_read,
    output wire [2*ISSUE_WIDTH*$clog2(BANKS*READ_PORTS)-1:0] rd_slot_port,

    // Fill claim
    output wire fill_claim_valid,
    output wire [((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] fill_claim_thread,
    output wire [ROB_BITS-1:0] fill_claim_rob,
    output wire [$clog2(PREGS)-1:0] fill_claim_tag,
    output wire [DATA_BITS-1:0] fill_claim_data
);

  `include "pyr_defs.vh"

  // Hold every output low until the arbitration logic lands
  assign s_fill_ready = 1'b0;
  assign rd_valid = {ISSUE_WIDTH{1'b0}};

endmodule
