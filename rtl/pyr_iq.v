// Issue queue entries

module pyr_iq #(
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

    // Dispatch
    input wire [ISSUE_WIDTH-1:0] s_disp_valid,
    output wire [THREADS-1:0] s_disp_ready,
    input wire [ISSUE_WIDTH*((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] s_disp_thread,
    input wire [ISSUE_WIDTH*ROB_BITS-1:0] s_disp_rob,
    input wire [ISSUE_WIDTH*OP_BITS-1:0] s_disp_opcode,
    input wire [ISSUE_WIDTH*2-1:0] s_disp_class,
    input wire [ISSUE_WIDTH-1:0] s_disp_src0_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] s_disp_src0_tag,
    input wire [ISSUE_WIDTH-1:0] s_disp_src1_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] s_disp_src1_tag,
    input wire [ISSUE_WIDTH-1:0] s_disp_dest_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] s_disp_dest_tag,

    // Flush
    input wire s_flush_valid,
    input wire [((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] s_flush_thread,
    input wire [ROB_BITS-1:0] s_flush_rob,

    // Binding and select from pyr_sched
    input wire [ISSUE_WIDTH*$clog2(ISSUE_WIDTH)-1:0] disp_port,
    input wire [ISSUE_WIDTH-1:0] disp_two_beat,
    input wire [IQ_ENTRIES-1:0] sel_grant,
    input wire [ISSUE_WIDTH*$clog2(IQ_ENTRIES)-1:0] ar_entry,

    // Kills and releases
    input wire [ISSUE_WIDTH-1:0] ar_kill,
    input wire [ISSUE_WIDTH-1:0] rd_kill,
    input wire [ISSUE_WIDTH-1:0] rd_pass,
    input wire [ISSUE_WIDTH*$clog2(IQ_ENTRIES)-1:0] rd_entry,

    // Allocation and entry contents to pyr_sched
    output wire [ISSUE_WIDTH-1:0] disp_write,
    output wire [ISSUE_WIDTH*$clog2(IQ_ENTRIES)-1:0] disp_entry,
    output wire [IQ_ENTRIES-1:0] entry_valid,
    output wire [IQ_ENTRIES-1:0] entry_waiting,
    output wire [IQ_ENTRIES-1:0] entry_flush,
    output wire [IQ_ENTRIES*((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] entry_thread,
    output wire [IQ_ENTRIES*ROB_BITS-1:0] entry_rob,
    output wire [IQ_ENTRIES*OP_BITS-1:0] entry_opcode,
    output wire [IQ_ENTRIES*2-1:0] entry_class,
    output wire [IQ_ENTRIES-1:0] entry_src0_valid,
    output wire [IQ_ENTRIES*$clog2(PREGS)-1:0] entry_src0_tag,
    output wire [IQ_ENTRIES-1:0] entry_src1_valid,
    output wire [IQ_ENTRIES*$clog2(PREGS)-1:0] entry_src1_tag,
    output wire [IQ_ENTRIES-1:0] entry_dest_valid,
    output wire [IQ_ENTRIES*$clog2(PREGS)-1:0] entry_dest_tag,
    output wire [IQ_ENTRIES*$clog2(ISSUE_WIDTH)-1:0] entry_port,
    output wire [IQ_ENTRIES-1:0] entry_two_beat,
    output wire [ISSUE_WIDTH*$clog2(IQ_ENTRIES+1)-1:0] port_count
);

  `include "pyr_defs.vh"

  // Hold every output low until the logic lands
  assign s_disp_ready = 0;
  assign disp_write = 0;
  assign disp_entry = 0;
  assign entry_valid = 0;
  assign entry_waiting = 0;
  assign entry_flush = 0;
  assign entry_thread = 0;
  assign entry_rob = 0;
  assign entry_opcode = 0;
  assign entry_class = 0;
  assign entry_src0_valid = 0;
  assign entry_src0_tag = 0;
  assign entry_src1_valid = 0;
  assign entry_src1_tag = 0;
  assign entry_dest_valid = 0;
  assign entry_dest_tag = 0;
  assign entry_port = 0;
  assign entry_two_beat = 0;
  assign port_count = 0;


endmodule
