// Source-ready stage and output queue

module pyr_ren_out #(
    parameter THREADS = 4,
    parameter AREGS = 32,
    parameter PREGS = 512,
    parameter WIDTH = 8,
    parameter ROB_BITS = 8,
    parameter CKPTS = 8,
    parameter WR_LANES = 17,
    parameter OP_BITS = 8
) (
    input wire clk,
    input wire rst,

    // Renamed group
    input wire ren_keep,
    input wire [pyr_ren_index_bits(THREADS)-1:0] ren_thread,
    input wire [ROB_BITS-1:0] ren_rob,
    input wire [WIDTH-1:0] slot_valid,
    input wire [WIDTH*OP_BITS-1:0] s_ren_opcode,
    input wire [WIDTH*2-1:0] s_ren_class,
    input wire [WIDTH-1:0] src0_use,
    input wire [WIDTH*$clog2(PREGS)-1:0] src0_tag,
    input wire [WIDTH*WIDTH-1:0] src0_prod,
    input wire [WIDTH-1:0] src1_use,
    input wire [WIDTH*$clog2(PREGS)-1:0] src1_tag,
    input wire [WIDTH*WIDTH-1:0] src1_prod,
    input wire [WIDTH-1:0] dest_use,
    input wire [WIDTH*$clog2(PREGS)-1:0] new_tag,

    // Flush
    input wire flush_take,
    input wire [pyr_ren_index_bits(THREADS)-1:0] s_flush_thread,

    // Ready lookups
    output wire [WIDTH*$clog2(PREGS)-1:0] stage_src0_tag,
    output wire [WIDTH*$clog2(PREGS)-1:0] stage_src1_tag,
    input wire [WIDTH-1:0] stage_src0_written,
    input wire [WIDTH-1:0] stage_src1_written,
    output wire [3*WIDTH*$clog2(PREGS)-1:0] queue_src0_tag,
    output wire [3*WIDTH*$clog2(PREGS)-1:0] queue_src1_tag,
    input wire [3*WIDTH-1:0] queue_src0_written,
    input wire [3*WIDTH-1:0] queue_src1_written,

    // Ready term
    output wire out_room_next,

    // Dispatch
    output wire [WIDTH-1:0] m_disp_valid,
    input wire [THREADS-1:0] m_disp_ready,
    output wire [WIDTH*pyr_ren_index_bits(THREADS)-1:0] m_disp_thread,
    output wire [WIDTH*ROB_BITS-1:0] m_disp_rob,
    output wire [WIDTH*OP_BITS-1:0] m_disp_opcode,
    output wire [WIDTH*2-1:0] m_disp_class,
    output wire [WIDTH-1:0] m_disp_src0_valid,
    output wire [WIDTH*$clog2(PREGS)-1:0] m_disp_src0_tag,
    output wire [WIDTH-1:0] m_disp_src0_ready,
    output wire [WIDTH-1:0] m_disp_src1_valid,
    output wire [WIDTH*$clog2(PREGS)-1:0] m_disp_src1_tag,
    output wire [WIDTH-1:0] m_disp_src1_ready,
    output wire [WIDTH-1:0] m_disp_dest_valid,
    output wire [WIDTH*$clog2(PREGS)-1:0] m_disp_dest_tag
);

  `include "pyr_ren_defs.vh"

endmodule
