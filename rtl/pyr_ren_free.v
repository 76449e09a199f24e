// Free list

module pyr_ren_free #(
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

    // Pops of the renamed group
    input wire ren_keep,
    input wire [WIDTH-1:0] dest_use,
    input wire [WIDTH*WIDTH-1:0] dest_rank,
    output wire [WIDTH*$clog2(PREGS)-1:0] new_tag,

    // Pushes
    input wire [WIDTH-1:0] cmt_push_valid,
    input wire [WIDTH*$clog2(PREGS)-1:0] cmt_push_tag,
    input wire [2*WIDTH-1:0] rec_push_valid,
    input wire [2*WIDTH*$clog2(PREGS)-1:0] rec_push_tag,

    // Ready term
    output wire free_room_next
);

  `include "pyr_ren_defs.vh"

endmodule
