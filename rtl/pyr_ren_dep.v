// Dependences inside a rename group

module pyr_ren_dep #(
    parameter THREADS = 4,
    parameter AREGS = 32,
    parameter PREGS = 512,
    parameter WIDTH = 8,
    parameter ROB_BITS = 8,
    parameter CKPTS = 8,
    parameter WR_LANES = 17,
    parameter OP_BITS = 8
) (
    // Group
    input wire [WIDTH-1:0] s_ren_valid,
    input wire [WIDTH-1:0] s_ren_ckpt,
    input wire [WIDTH-1:0] s_ren_src0_valid,
    input wire [WIDTH*$clog2(AREGS)-1:0] s_ren_src0_areg,
    input wire [WIDTH-1:0] s_ren_src1_valid,
    input wire [WIDTH*$clog2(AREGS)-1:0] s_ren_src1_areg,
    input wire [WIDTH-1:0] s_ren_dest_valid,
    input wire [WIDTH*$clog2(AREGS)-1:0] s_ren_dest_areg,

    // Slots and operands in use
    output wire [WIDTH-1:0] slot_valid,
    output wire [WIDTH-1:0] src0_use,
    output wire [WIDTH-1:0] src1_use,
    output wire [WIDTH-1:0] dest_use,
    output wire ckpt_req,

    // Dependences, one-hot over the slots
    output wire [WIDTH*WIDTH-1:0] src0_prod,
    output wire [WIDTH*WIDTH-1:0] src1_prod,
    output wire [WIDTH*WIDTH-1:0] dest_prev,
    output wire [WIDTH-1:0] dest_last,
    output wire [WIDTH*WIDTH-1:0] dest_rank
);

  `include "pyr_ren_defs.vh"

endmodule
