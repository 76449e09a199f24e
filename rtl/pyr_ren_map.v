// Speculative and committed maps

module pyr_ren_map #(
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

    // Rename reads and writes
    input wire ren_keep,
    input wire [pyr_ren_index_bits(THREADS)-1:0] ren_thread,
    input wire [WIDTH*$clog2(AREGS)-1:0] s_ren_src0_areg,
    input wire [WIDTH*$clog2(AREGS)-1:0] s_ren_src1_areg,
    input wire [WIDTH*$clog2(AREGS)-1:0] s_ren_dest_areg,
    input wire [WIDTH*WIDTH-1:0] src0_prod,
    input wire [WIDTH*WIDTH-1:0] src1_prod,
    input wire [WIDTH*WIDTH-1:0] dest_prev,
    input wire [WIDTH-1:0] dest_use,
    input wire [WIDTH-1:0] dest_last,
    input wire [WIDTH*$clog2(PREGS)-1:0] new_tag,
    output wire [WIDTH*$clog2(PREGS)-1:0] src0_tag,
    output wire [WIDTH*$clog2(PREGS)-1:0] src1_tag,
    output wire [WIDTH*$clog2(PREGS)-1:0] old_tag,
    output wire [AREGS*$clog2(PREGS)-1:0] snapshot,

    // Restore
    input wire restore_valid,
    input wire [pyr_ren_index_bits(THREADS)-1:0] restore_thread,
    input wire restore_ckpt,
    input wire [AREGS*$clog2(PREGS)-1:0] restore_map,

    // Redo walk
    input wire [THREADS*WIDTH-1:0] redo_valid,
    input wire [THREADS*WIDTH*$clog2(AREGS)-1:0] redo_areg,
    input wire [THREADS*WIDTH*$clog2(PREGS)-1:0] redo_tag,

    // Commit writes
    input wire [WIDTH-1:0] cmt_write_valid,
    input wire [pyr_ren_index_bits(THREADS)-1:0] cmt_write_thread,
    input wire [WIDTH*$clog2(AREGS)-1:0] cmt_write_areg,
    input wire [WIDTH*$clog2(PREGS)-1:0] cmt_write_tag
);

  `include "pyr_ren_defs.vh"

endmodule
