// Rename log and recovery

module pyr_ren_log #(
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

    // Rename
    output wire [THREADS-1:0] s_ren_ready,
    input wire [pyr_ren_index_bits(THREADS)-1:0] s_ren_thread,
    input wire [WIDTH-1:0] slot_valid,
    input wire [WIDTH-1:0] dest_use,
    input wire [WIDTH*$clog2(AREGS)-1:0] s_ren_dest_areg,
    input wire [WIDTH*$clog2(PREGS)-1:0] new_tag,
    input wire [WIDTH*$clog2(PREGS)-1:0] old_tag,
    output wire ren_keep,
    output wire [ROB_BITS-1:0] ren_rob,

    // Ready terms
    input wire free_room_next,
    input wire out_room_next,

    // Commit
    input wire [WIDTH-1:0] s_cmt_valid,
    input wire [pyr_ren_index_bits(THREADS)-1:0] s_cmt_thread,
    output wire [WIDTH-1:0] cmt_write_valid,
    output wire [pyr_ren_index_bits(THREADS)-1:0] cmt_write_thread,
    output wire [WIDTH*$clog2(AREGS)-1:0] cmt_write_areg,
    output wire [WIDTH*$clog2(PREGS)-1:0] cmt_write_tag,
    output wire [WIDTH*$clog2(PREGS)-1:0] cmt_free_tag,

    // Flush
    input wire s_flush_valid,
    input wire [pyr_ren_index_bits(THREADS)-1:0] s_flush_thread,
    input wire [ROB_BITS-1:0] s_flush_rob,
    output wire flush_take,
    output wire [THREADS*ROB_BITS-1:0] head,

    // Restore point
    input wire restore_valid,
    input wire [pyr_ren_index_bits(THREADS)-1:0] restore_thread,
    input wire restore_ckpt,
    input wire [ROB_BITS-1:0] restore_first,

    // Redo walk
    output wire [THREADS*WIDTH-1:0] redo_valid,
    output wire [THREADS*WIDTH*$clog2(AREGS)-1:0] redo_areg,
    output wire [THREADS*WIDTH*$clog2(PREGS)-1:0] redo_tag,

    // Release walk
    output wire [2*WIDTH-1:0] rec_push_valid,
    output wire [2*WIDTH*$clog2(PREGS)-1:0] rec_push_tag,

    // Events
    output wire [$clog2(WIDTH+1)-1:0] perf_renamed,
    output wire [THREADS-1:0] perf_stall_free,
    output wire [THREADS-1:0] perf_stall_log,
    output wire [THREADS-1:0] perf_stall_recover,
    output wire [THREADS-1:0] perf_stall_down,
    output wire [THREADS-1:0] perf_walk
);

  `include "pyr_ren_defs.vh"

endmodule
