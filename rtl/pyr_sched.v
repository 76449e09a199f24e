// Wakeup and select

module pyr_sched #(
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
    input wire [ISSUE_WIDTH*((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] s_disp_thread,
    input wire [ISSUE_WIDTH*ROB_BITS-1:0] s_disp_rob,
    input wire [ISSUE_WIDTH*2-1:0] s_disp_class,
    input wire [ISSUE_WIDTH-1:0] s_disp_src0_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] s_disp_src0_tag,
    input wire [ISSUE_WIDTH-1:0] s_disp_src0_ready,
    input wire [ISSUE_WIDTH-1:0] s_disp_src1_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] s_disp_src1_tag,
    input wire [ISSUE_WIDTH-1:0] s_disp_src1_ready,
    input wire [ISSUE_WIDTH-1:0] s_disp_dest_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] s_disp_dest_tag,

    // Flush
    input wire s_flush_valid,
    input wire [((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] s_flush_thread,
    input wire [ROB_BITS-1:0] s_flush_rob,

    // Queue entries from pyr_iq
    input wire [ISSUE_WIDTH-1:0] disp_write,
    input wire [ISSUE_WIDTH*$clog2(IQ_ENTRIES)-1:0] disp_entry,
    input wire [IQ_ENTRIES-1:0] entry_valid,
    input wire [IQ_ENTRIES-1:0] entry_waiting,
    input wire [IQ_ENTRIES-1:0] entry_flush,
    input wire [IQ_ENTRIES*((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] entry_thread,
    input wire [IQ_ENTRIES*ROB_BITS-1:0] entry_rob,
    input wire [IQ_ENTRIES*OP_BITS-1:0] entry_opcode,
    input wire [IQ_ENTRIES*2-1:0] entry_class,
    input wire [IQ_ENTRIES-1:0] entry_src0_valid,
    input wire [IQ_ENTRIES*$clog2(PREGS)-1:0] entry_src0_tag,
    input wire [IQ_ENTRIES-1:0] entry_src1_valid,
    input wire [IQ_ENTRIES*$clog2(PREGS)-1:0] entry_src1_tag,
    input wire [IQ_ENTRIES-1:0] entry_dest_valid,
    input wire [IQ_ENTRIES*$clog2(PREGS)-1:0] entry_dest_tag,
    input wire [IQ_ENTRIES*$clog2(ISSUE_WIDTH)-1:0] entry_port,
    input wire [IQ_ENTRIES-1:0] entry_two_beat,
    input wire [ISSUE_WIDTH*$clog2(IQ_ENTRIES+1)-1:0] port_count,

    // Binding and select to pyr_iq
    output wire [ISSUE_WIDTH*$clog2(ISSUE_WIDTH)-1:0] disp_port,
    output wire [ISSUE_WIDTH-1:0] disp_two_beat,
    output wire [IQ_ENTRIES-1:0] sel_grant,

    // Issue group
    output wire [ISSUE_WIDTH-1:0] ar_valid,
    output wire [ISSUE_WIDTH*$clog2(IQ_ENTRIES)-1:0] ar_entry,
    output wire [ISSUE_WIDTH*((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] ar_thread,
    output wire [ISSUE_WIDTH*ROB_BITS-1:0] ar_rob,
    output wire [ISSUE_WIDTH*OP_BITS-1:0] ar_opcode,
    output wire [ISSUE_WIDTH*2-1:0] ar_class,
    output wire [ISSUE_WIDTH-1:0] ar_src0_valid,
    output wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] ar_src0_tag,
    output wire [ISSUE_WIDTH-1:0] ar_src1_valid,
    output wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] ar_src1_tag,
    output wire [ISSUE_WIDTH-1:0] ar_dest_valid,
    output wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] ar_dest_tag,
    output wire [ISSUE_WIDTH-1:0] ar_two_beat,
    output wire [ISSUE_WIDTH*pyr_load_ports(PORT_CLASSES)*4-1:0] ar_spec,
    output wire [ISSUE_WIDTH*pyr_load_ports(PORT_CLASSES)*4-1:0] ar_spec_self,
    output wire [ISSUE_WIDTH*ISSUE_WIDTH-1:0] ar_older,

    // Read stage
    input wire [ISSUE_WIDTH*$clog2(IQ_ENTRIES)-1:0] rd_entry,

    // Repair
    input wire [ISSUE_WIDTH-1:0] ar_kill,
    input wire [ISSUE_WIDTH-1:0] rd_kill,
    input wire [ISSUE_WIDTH-1:0] rd_pass,
    input wire [ISSUE_WIDTH*2-1:0] wake_withdraw,
    input wire [ISSUE_WIDTH*(LAT_ALU > LAT_MUL ? (LAT_ALU > LAT_LOAD ? LAT_ALU : LAT_LOAD) : (LAT_MUL > LAT_LOAD ? LAT_MUL : LAT_LOAD))-1:0] bcast_cancel,
    input wire [pyr_load_ports(PORT_CLASSES)*4-1:0] spec_hit,
    input wire [pyr_load_ports(PORT_CLASSES)*4-1:0] spec_miss,

    // Fill broadcast
    input wire fill_bcast_valid,
    input wire [$clog2(PREGS)-1:0] fill_bcast_tag,
    input wire [((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] fill_bcast_thread,
    input wire [ROB_BITS-1:0] fill_bcast_rob,

    // Progress guard
    output wire guard_fill_pause,
    output wire guard_active,
    output wire [THREADS-1:0] guard_watch_valid,
    output wire [THREADS*$clog2(IQ_ENTRIES)-1:0] guard_watch_entry,

    // Events
    output wire [$clog2(ISSUE_WIDTH+1)-1:0] perf_selected,
    output wire perf_guard
);

  `include "pyr_defs.vh"

  // Hold every output low until the logic lands
  assign disp_port = 0;
  assign disp_two_beat = 0;
  assign sel_grant = 0;
  assign ar_valid = 0;
  assign ar_entry = 0;
  assign ar_thread = 0;
  assign ar_rob = 0;
  assign ar_opcode = 0;
  assign ar_class = 0;
  assign ar_src0_valid = 0;
  assign ar_src0_tag = 0;
  assign ar_src1_valid = 0;
  assign ar_src1_tag = 0;
  assign ar_dest_valid = 0;
  assign ar_dest_tag = 0;
  assign ar_two_beat = 0;
  assign ar_spec = 0;
  assign ar_spec_self = 0;
  assign ar_older = 0;
  assign guard_fill_pause = 0;
  assign guard_active = 0;
  assign guard_watch_valid = 0;
  assign guard_watch_entry = 0;
  assign perf_selected = 0;
  assign perf_guard = 0;


endmodule
