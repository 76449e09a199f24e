// Checkpoint rings

module pyr_ren_ckpt #(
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

    // Checkpoint taken by the renamed group
    input wire ren_keep,
    input wire [pyr_ren_index_bits(THREADS)-1:0] ren_thread,
    input wire ckpt_req,
    input wire [ROB_BITS-1:0] ren_rob,
    input wire [AREGS*$clog2(PREGS)-1:0] snapshot,

    // Flush and in-order release
    input wire flush_take,
    input wire [pyr_ren_index_bits(THREADS)-1:0] s_flush_thread,
    input wire [ROB_BITS-1:0] s_flush_rob,
    input wire [THREADS*ROB_BITS-1:0] head,

    // Restore point, the cycle after the flush
    output wire restore_valid,
    output wire [pyr_ren_index_bits(THREADS)-1:0] restore_thread,
    output wire restore_ckpt,
    output wire [ROB_BITS-1:0] restore_first,
    output wire [AREGS*$clog2(PREGS)-1:0] restore_map,

    // Events
    output wire perf_ckpt_miss
);

  `include "pyr_ren_defs.vh"

endmodule
