// Pyracantha-RF top level

module pyr_top #(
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
    input wire [ISSUE_WIDTH-1:0] s_disp_src0_ready,
    input wire [ISSUE_WIDTH-1:0] s_disp_src1_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] s_disp_src1_tag,
    input wire [ISSUE_WIDTH-1:0] s_disp_src1_ready,
    input wire [ISSUE_WIDTH-1:0] s_disp_dest_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] s_disp_dest_tag,

    // Issue ports
    output wire [ISSUE_WIDTH-1:0] m_issue_valid,
    output wire [ISSUE_WIDTH*((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] m_issue_thread,
    output wire [ISSUE_WIDTH*ROB_BITS-1:0] m_issue_rob,
    output wire [ISSUE_WIDTH*OP_BITS-1:0] m_issue_opcode,
    output wire [ISSUE_WIDTH*2-1:0] m_issue_class,
    output wire [ISSUE_WIDTH-1:0] m_issue_dest_valid,
    output wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] m_issue_dest_tag,
    output wire [ISSUE_WIDTH*DATA_BITS-1:0] m_issue_operand0,
    output wire [ISSUE_WIDTH*DATA_BITS-1:0] m_issue_operand1,

    // Results
    input wire [ISSUE_WIDTH-1:0] s_result_valid,
    input wire [ISSUE_WIDTH*DATA_BITS-1:0] s_result_data,

    // Load resolution, one lane per load port
    input wire [pyr_load_ports(PORT_CLASSES)-1:0] s_ldres_valid,
    input wire [pyr_load_ports(PORT_CLASSES)-1:0] s_ldres_hit,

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

    // Completion
    output wire [2*ISSUE_WIDTH:0] m_cmpl_valid,
    output wire [(2*ISSUE_WIDTH+1)*((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] m_cmpl_thread,
    output wire [(2*ISSUE_WIDTH+1)*ROB_BITS-1:0] m_cmpl_rob,

    // Performance events
    output wire [$clog2(ISSUE_WIDTH+1)-1:0] perf_selected,
    output wire [$clog2(ISSUE_WIDTH+1)-1:0] perf_kill_read,
    output wire [$clog2(ISSUE_WIDTH+1)-1:0] perf_kill_write,
    output wire [$clog2(ISSUE_WIDTH+1)-1:0] perf_kill_group,
    output wire [$clog2(ISSUE_WIDTH+1)-1:0] perf_kill_miss,
    output wire perf_guard
);

`include "pyr_defs.vh"

endmodule
