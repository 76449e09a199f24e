// Tag ready table

module pyr_ren_ready #(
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

    // Written tags
    input wire [WR_LANES-1:0] s_wr_valid,
    input wire [WR_LANES*$clog2(PREGS)-1:0] s_wr_tag,

    // Clear at pop
    input wire ren_keep,
    input wire [WIDTH-1:0] dest_use,
    input wire [WIDTH*$clog2(PREGS)-1:0] new_tag,

    // Source-ready stage lookup
    input wire [WIDTH*$clog2(PREGS)-1:0] stage_src0_tag,
    input wire [WIDTH*$clog2(PREGS)-1:0] stage_src1_tag,
    output wire [WIDTH-1:0] stage_src0_written,
    output wire [WIDTH-1:0] stage_src1_written,

    // Refresh of queued groups
    input wire [3*WIDTH*$clog2(PREGS)-1:0] queue_src0_tag,
    input wire [3*WIDTH*$clog2(PREGS)-1:0] queue_src1_tag,
    output wire [3*WIDTH-1:0] queue_src0_written,
    output wire [3*WIDTH-1:0] queue_src1_written
);

  `include "pyr_ren_defs.vh"

endmodule
