// Pyracantha-RF rename engine top level

module pyr_rename #(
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

    // Rename input
    input wire [WIDTH-1:0] s_ren_valid,
    output wire [THREADS-1:0] s_ren_ready,
    input wire [pyr_ren_index_bits(THREADS)-1:0] s_ren_thread,
    input wire [WIDTH*OP_BITS-1:0] s_ren_opcode,
    input wire [WIDTH*2-1:0] s_ren_class,
    input wire [WIDTH-1:0] s_ren_ckpt,
    input wire [WIDTH-1:0] s_ren_src0_valid,
    input wire [WIDTH*$clog2(AREGS)-1:0] s_ren_src0_areg,
    input wire [WIDTH-1:0] s_ren_src1_valid,
    input wire [WIDTH*$clog2(AREGS)-1:0] s_ren_src1_areg,
    input wire [WIDTH-1:0] s_ren_dest_valid,
    input wire [WIDTH*$clog2(AREGS)-1:0] s_ren_dest_areg,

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
    output wire [WIDTH*$clog2(PREGS)-1:0] m_disp_dest_tag,

    // Written tags
    input wire [WR_LANES-1:0] s_wr_valid,
    input wire [WR_LANES*$clog2(PREGS)-1:0] s_wr_tag,

    // Commit
    input wire [WIDTH-1:0] s_cmt_valid,
    input wire [pyr_ren_index_bits(THREADS)-1:0] s_cmt_thread,
    input wire [WIDTH*ROB_BITS-1:0] s_cmt_rob,

    // Flush
    input wire s_flush_valid,
    input wire [pyr_ren_index_bits(THREADS)-1:0] s_flush_thread,
    input wire [ROB_BITS-1:0] s_flush_rob,

    // Performance events
    output wire [$clog2(WIDTH+1)-1:0] perf_renamed,
    output wire [THREADS-1:0] perf_stall_free,
    output wire [THREADS-1:0] perf_stall_log,
    output wire [THREADS-1:0] perf_stall_recover,
    output wire [THREADS-1:0] perf_stall_down,
    output wire perf_ckpt_miss,
    output wire [THREADS-1:0] perf_walk
);

  `include "pyr_ren_defs.vh"

  // Test a value for a power of two
  function is_power_of_two;
    input integer value;
    begin
      is_power_of_two = (value > 0) && ((value & (value - 1)) == 0);
    end
  endfunction

  // Stop elaboration on an illegal parameter. Each failing rule instantiates
  // a module that does not exist, named after the rule, because Verilog-2005
  // has no elaboration-time error that every tool reports.
  generate
    if (THREADS < 1 || THREADS > 8) begin : g_check_threads
      pyr_rename_threads_must_be_1_to_8 check ();
    end
    if (AREGS < 8 || AREGS > 64) begin : g_check_aregs
      pyr_rename_aregs_must_be_8_to_64 check ();
    end
    // The proof build runs at 32 registers, below the 128 of the shipped range.
    if (PREGS < 32 || PREGS > 512 || !is_power_of_two(PREGS)) begin : g_check_pregs
      pyr_rename_pregs_must_be_power_of_two_32_to_512 check ();
    end
    if (WIDTH < 2 || WIDTH > 8) begin : g_check_width
      pyr_rename_width_must_be_2_to_8 check ();
    end
    if (PREGS < THREADS * AREGS + 2 * WIDTH) begin : g_check_free
      pyr_rename_pregs_must_cover_the_maps_and_two_groups check ();
    end
    if (ROB_BITS < 4 || ROB_BITS > 9) begin : g_check_rob_bits
      pyr_rename_rob_bits_must_be_4_to_9 check ();
    end
    if ((1 << (ROB_BITS - 1)) - 1 < 2 * WIDTH) begin : g_check_in_flight
      pyr_rename_rob_ids_must_number_two_groups check ();
    end
    if (CKPTS < 1 || CKPTS > 16) begin : g_check_ckpts
      pyr_rename_ckpts_must_be_1_to_16 check ();
    end
    if (WR_LANES < 1 || WR_LANES > 17) begin : g_check_wr_lanes
      pyr_rename_wr_lanes_must_be_1_to_17 check ();
    end
    if (OP_BITS < 1 || OP_BITS > 32) begin : g_check_op_bits
      pyr_rename_op_bits_must_be_1_to_32 check ();
    end
  endgenerate

  // Group decode
  wire [WIDTH-1:0] slot_valid;
  wire [WIDTH-1:0] src0_use;
  wire [WIDTH-1:0] src1_use;
  wire [WIDTH-1:0] dest_use;
  wire ckpt_req;
  wire [WIDTH*WIDTH-1:0] src0_prod;
  wire [WIDTH*WIDTH-1:0] src1_prod;
  wire [WIDTH*WIDTH-1:0] dest_prev;
  wire [WIDTH-1:0] dest_last;
  wire [WIDTH*WIDTH-1:0] dest_rank;

  // Renamed group
  wire ren_keep;
  wire [ROB_BITS-1:0] ren_rob;
  wire [WIDTH*TAG_BITS-1:0] new_tag;
  wire [WIDTH*TAG_BITS-1:0] src0_tag;
  wire [WIDTH*TAG_BITS-1:0] src1_tag;
  wire [WIDTH*TAG_BITS-1:0] old_tag;
  wire [MAP_BITS-1:0] snapshot;

  // Ready terms
  wire free_room_next;
  wire out_room_next;

  // Commit stage
  wire [WIDTH-1:0] cmt_write_valid;
  wire [THREAD_BITS-1:0] cmt_write_thread;
  wire [WIDTH*AREG_BITS-1:0] cmt_write_areg;
  wire [WIDTH*TAG_BITS-1:0] cmt_write_tag;
  wire [WIDTH*TAG_BITS-1:0] cmt_free_tag;

  // Recovery
  wire flush_take;
  wire [THREADS*ROB_BITS-1:0] head;
  wire restore_valid;
  wire [THREAD_BITS-1:0] restore_thread;
  wire restore_ckpt;
  wire [ROB_BITS-1:0] restore_first;
  wire [MAP_BITS-1:0] restore_map;
  wire [THREADS*WIDTH-1:0] redo_valid;
  wire [THREADS*WIDTH*AREG_BITS-1:0] redo_areg;
  wire [THREADS*WIDTH*TAG_BITS-1:0] redo_tag;
  wire [REC_LANES-1:0] rec_push_valid;
  wire [REC_LANES*TAG_BITS-1:0] rec_push_tag;

  // Ready lookups
  wire [WIDTH*TAG_BITS-1:0] stage_src0_tag;
  wire [WIDTH*TAG_BITS-1:0] stage_src1_tag;
  wire [WIDTH-1:0] stage_src0_table;
  wire [WIDTH-1:0] stage_src1_table;

  pyr_ren_dep #(
      .THREADS(THREADS),
      .AREGS(AREGS),
      .PREGS(PREGS),
      .WIDTH(WIDTH),
      .ROB_BITS(ROB_BITS),
      .CKPTS(CKPTS),
      .WR_LANES(WR_LANES),
      .OP_BITS(OP_BITS)
  ) u_dep (
      .s_ren_valid(s_ren_valid),
      .s_ren_ckpt(s_ren_ckpt),
      .s_ren_src0_valid(s_ren_src0_valid),
      .s_ren_src0_areg(s_ren_src0_areg),
      .s_ren_src1_valid(s_ren_src1_valid),
      .s_ren_src1_areg(s_ren_src1_areg),
      .s_ren_dest_valid(s_ren_dest_valid),
      .s_ren_dest_areg(s_ren_dest_areg),
      .slot_valid(slot_valid),
      .src0_use(src0_use),
      .src1_use(src1_use),
      .dest_use(dest_use),
      .ckpt_req(ckpt_req),
      .src0_prod(src0_prod),
      .src1_prod(src1_prod),
      .dest_prev(dest_prev),
      .dest_last(dest_last),
      .dest_rank(dest_rank)
  );

  pyr_ren_free #(
      .THREADS(THREADS),
      .AREGS(AREGS),
      .PREGS(PREGS),
      .WIDTH(WIDTH),
      .ROB_BITS(ROB_BITS),
      .CKPTS(CKPTS),
      .WR_LANES(WR_LANES),
      .OP_BITS(OP_BITS)
  ) u_free (
      .clk(clk),
      .rst(rst),
      .ren_keep(ren_keep),
      .dest_use(dest_use),
      .dest_rank(dest_rank),
      .new_tag(new_tag),
      .cmt_push_valid(cmt_write_valid),
      .cmt_push_tag(cmt_free_tag),
      .rec_push_valid(rec_push_valid),
      .rec_push_tag(rec_push_tag),
      .free_room_next(free_room_next)
  );

  pyr_ren_map #(
      .THREADS(THREADS),
      .AREGS(AREGS),
      .PREGS(PREGS),
      .WIDTH(WIDTH),
      .ROB_BITS(ROB_BITS),
      .CKPTS(CKPTS),
      .WR_LANES(WR_LANES),
      .OP_BITS(OP_BITS)
  ) u_map (
      .clk(clk),
      .rst(rst),
      .ren_keep(ren_keep),
      .ren_thread(s_ren_thread),
      .s_ren_src0_areg(s_ren_src0_areg),
      .s_ren_src1_areg(s_ren_src1_areg),
      .s_ren_dest_areg(s_ren_dest_areg),
      .src0_prod(src0_prod),
      .src1_prod(src1_prod),
      .dest_prev(dest_prev),
      .dest_use(dest_use),
      .dest_last(dest_last),
      .new_tag(new_tag),
      .src0_tag(src0_tag),
      .src1_tag(src1_tag),
      .old_tag(old_tag),
      .snapshot(snapshot),
      .restore_valid(restore_valid),
      .restore_thread(restore_thread),
      .restore_ckpt(restore_ckpt),
      .restore_map(restore_map),
      .redo_valid(redo_valid),
      .redo_areg(redo_areg),
      .redo_tag(redo_tag),
      .cmt_write_valid(cmt_write_valid),
      .cmt_write_thread(cmt_write_thread),
      .cmt_write_areg(cmt_write_areg),
      .cmt_write_tag(cmt_write_tag)
  );

  pyr_ren_ckpt #(
      .THREADS(THREADS),
      .AREGS(AREGS),
      .PREGS(PREGS),
      .WIDTH(WIDTH),
      .ROB_BITS(ROB_BITS),
      .CKPTS(CKPTS),
      .WR_LANES(WR_LANES),
      .OP_BITS(OP_BITS)
  ) u_ckpt (
      .clk(clk),
      .rst(rst),
      .ren_keep(ren_keep),
      .ren_thread(s_ren_thread),
      .ckpt_req(ckpt_req),
      .ren_rob(ren_rob),
      .snapshot(snapshot),
      .flush_take(flush_take),
      .s_flush_thread(s_flush_thread),
      .s_flush_rob(s_flush_rob),
      .head(head),
      .restore_valid(restore_valid),
      .restore_thread(restore_thread),
      .restore_ckpt(restore_ckpt),
      .restore_first(restore_first),
      .restore_map(restore_map),
      .perf_ckpt_miss(perf_ckpt_miss)
  );

  pyr_ren_log #(
      .THREADS(THREADS),
      .AREGS(AREGS),
      .PREGS(PREGS),
      .WIDTH(WIDTH),
      .ROB_BITS(ROB_BITS),
      .CKPTS(CKPTS),
      .WR_LANES(WR_LANES),
      .OP_BITS(OP_BITS)
  ) u_log (
      .clk(clk),
      .rst(rst),
      .s_ren_ready(s_ren_ready),
      .s_ren_thread(s_ren_thread),
      .slot_valid(slot_valid),
      .dest_use(dest_use),
      .s_ren_dest_areg(s_ren_dest_areg),
      .new_tag(new_tag),
      .old_tag(old_tag),
      .ren_keep(ren_keep),
      .ren_rob(ren_rob),
      .free_room_next(free_room_next),
      .out_room_next(out_room_next),
      .s_cmt_valid(s_cmt_valid),
      .s_cmt_thread(s_cmt_thread),
      .cmt_write_valid(cmt_write_valid),
      .cmt_write_thread(cmt_write_thread),
      .cmt_write_areg(cmt_write_areg),
      .cmt_write_tag(cmt_write_tag),
      .cmt_free_tag(cmt_free_tag),
      .s_flush_valid(s_flush_valid),
      .s_flush_thread(s_flush_thread),
      .s_flush_rob(s_flush_rob),
      .flush_take(flush_take),
      .head(head),
      .restore_valid(restore_valid),
      .restore_thread(restore_thread),
      .restore_ckpt(restore_ckpt),
      .restore_first(restore_first),
      .redo_valid(redo_valid),
      .redo_areg(redo_areg),
      .redo_tag(redo_tag),
      .rec_push_valid(rec_push_valid),
      .rec_push_tag(rec_push_tag),
      .perf_renamed(perf_renamed),
      .perf_stall_free(perf_stall_free),
      .perf_stall_log(perf_stall_log),
      .perf_stall_recover(perf_stall_recover),
      .perf_stall_down(perf_stall_down),
      .perf_walk(perf_walk)
  );

  pyr_ren_ready #(
      .THREADS(THREADS),
      .AREGS(AREGS),
      .PREGS(PREGS),
      .WIDTH(WIDTH),
      .ROB_BITS(ROB_BITS),
      .CKPTS(CKPTS),
      .WR_LANES(WR_LANES),
      .OP_BITS(OP_BITS)
  ) u_ready (
      .clk(clk),
      .rst(rst),
      .s_wr_valid(s_wr_valid),
      .s_wr_tag(s_wr_tag),
      .ren_keep(ren_keep),
      .dest_use(dest_use),
      .new_tag(new_tag),
      .stage_src0_tag(stage_src0_tag),
      .stage_src1_tag(stage_src1_tag),
      .stage_src0_table(stage_src0_table),
      .stage_src1_table(stage_src1_table)
  );

  pyr_ren_out #(
      .THREADS(THREADS),
      .AREGS(AREGS),
      .PREGS(PREGS),
      .WIDTH(WIDTH),
      .ROB_BITS(ROB_BITS),
      .CKPTS(CKPTS),
      .WR_LANES(WR_LANES),
      .OP_BITS(OP_BITS)
  ) u_out (
      .clk(clk),
      .rst(rst),
      .ren_keep(ren_keep),
      .ren_thread(s_ren_thread),
      .ren_rob(ren_rob),
      .slot_valid(slot_valid),
      .s_ren_opcode(s_ren_opcode),
      .s_ren_class(s_ren_class),
      .src0_use(src0_use),
      .src0_tag(src0_tag),
      .src0_prod(src0_prod),
      .src1_use(src1_use),
      .src1_tag(src1_tag),
      .src1_prod(src1_prod),
      .dest_use(dest_use),
      .new_tag(new_tag),
      .flush_take(flush_take),
      .s_flush_thread(s_flush_thread),
      .stage_src0_tag(stage_src0_tag),
      .stage_src1_tag(stage_src1_tag),
      .stage_src0_table(stage_src0_table),
      .stage_src1_table(stage_src1_table),
      .s_wr_valid(s_wr_valid),
      .s_wr_tag(s_wr_tag),
      .out_room_next(out_room_next),
      .m_disp_valid(m_disp_valid),
      .m_disp_ready(m_disp_ready),
      .m_disp_thread(m_disp_thread),
      .m_disp_rob(m_disp_rob),
      .m_disp_opcode(m_disp_opcode),
      .m_disp_class(m_disp_class),
      .m_disp_src0_valid(m_disp_src0_valid),
      .m_disp_src0_tag(m_disp_src0_tag),
      .m_disp_src0_ready(m_disp_src0_ready),
      .m_disp_src1_valid(m_disp_src1_valid),
      .m_disp_src1_tag(m_disp_src1_tag),
      .m_disp_src1_ready(m_disp_src1_ready),
      .m_disp_dest_valid(m_disp_dest_valid),
      .m_disp_dest_tag(m_disp_dest_tag)
  );

endmodule
