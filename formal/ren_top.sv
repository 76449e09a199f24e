// Formal harness for pyr_rename

module pyr_ren_formal_top #(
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
    input wire [THREADS-1:0] m_disp_ready,

    // Written tags, commit and flush
    input wire [WR_LANES-1:0] s_wr_valid,
    input wire [WR_LANES*$clog2(PREGS)-1:0] s_wr_tag,
    input wire [WIDTH-1:0] s_cmt_valid,
    input wire [pyr_ren_index_bits(THREADS)-1:0] s_cmt_thread,
    input wire [WIDTH*ROB_BITS-1:0] s_cmt_rob,
    input wire s_flush_valid,
    input wire [pyr_ren_index_bits(THREADS)-1:0] s_flush_thread,
    input wire [ROB_BITS-1:0] s_flush_rob,

    // Tag followed by the conservation proof
    input wire [$clog2(PREGS)-1:0] watch_tag
);

  `include "pyr_ren_defs.vh"

  localparam ID_BITS = ROB_BITS;

  wire [THREADS-1:0] s_ren_ready;
  wire [WIDTH-1:0] m_disp_valid;
  wire [WIDTH*THREAD_BITS-1:0] m_disp_thread;
  wire [WIDTH*ROB_BITS-1:0] m_disp_rob;

  pyr_rename #(
      .THREADS(THREADS),
      .AREGS(AREGS),
      .PREGS(PREGS),
      .WIDTH(WIDTH),
      .ROB_BITS(ROB_BITS),
      .CKPTS(CKPTS),
      .WR_LANES(WR_LANES),
      .OP_BITS(OP_BITS)
  ) dut (
      .clk(clk),
      .rst(rst),
      .s_ren_valid(s_ren_valid),
      .s_ren_ready(s_ren_ready),
      .s_ren_thread(s_ren_thread),
      .s_ren_opcode(s_ren_opcode),
      .s_ren_class(s_ren_class),
      .s_ren_ckpt(s_ren_ckpt),
      .s_ren_src0_valid(s_ren_src0_valid),
      .s_ren_src0_areg(s_ren_src0_areg),
      .s_ren_src1_valid(s_ren_src1_valid),
      .s_ren_src1_areg(s_ren_src1_areg),
      .s_ren_dest_valid(s_ren_dest_valid),
      .s_ren_dest_areg(s_ren_dest_areg),
      .m_disp_valid(m_disp_valid),
      .m_disp_ready(m_disp_ready),
      .m_disp_thread(m_disp_thread),
      .m_disp_rob(m_disp_rob),
      .m_disp_opcode(),
      .m_disp_class(),
      .m_disp_src0_valid(),
      .m_disp_src0_tag(),
      .m_disp_src0_ready(),
      .m_disp_src1_valid(),
      .m_disp_src1_tag(),
      .m_disp_src1_ready(),
      .m_disp_dest_valid(),
      .m_disp_dest_tag(),
      .s_wr_valid(s_wr_valid),
      .s_wr_tag(s_wr_tag),
      .s_cmt_valid(s_cmt_valid),
      .s_cmt_thread(s_cmt_thread),
      .s_cmt_rob(s_cmt_rob),
      .s_flush_valid(s_flush_valid),
      .s_flush_thread(s_flush_thread),
      .s_flush_rob(s_flush_rob),
      .perf_renamed(),
      .perf_stall_free(),
      .perf_stall_log(),
      .perf_stall_recover(),
      .perf_stall_down(),
      .perf_ckpt_miss(),
      .perf_walk()
  );

  genvar t;
  genvar i;

  // Reset in the first cycle only
  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;

  env_reset_first :
  assume property (@(posedge clk) rst == !started_reg);

  // Count the slots of a group or commit
  function automatic [ID_BITS-1:0] slots(input [WIDTH-1:0] valid);
    slots = '0;
    for (int k = 0; k < WIDTH; k++) slots = slots + ID_BITS'(valid[k]);
  endfunction

  // Ids of each thread as the environment sees them: the oldest in flight,
  // the next to give, and the one after the youngest shown
  reg [THREADS*ID_BITS-1:0] head_reg;
  reg [THREADS*ID_BITS-1:0] tail_reg;
  reg [THREADS*ID_BITS-1:0] shown_reg;

  wire [ID_BITS-1:0] cmt_count = slots(s_cmt_valid);
  wire [ID_BITS-1:0] ren_count = slots(s_ren_valid);
  wire [ID_BITS-1:0] flush_stop = s_flush_rob + 1'b1;

  wire [WIDTH*ID_BITS-1:0] disp_rob = m_disp_rob;
  wire [THREAD_BITS-1:0] disp_thread = m_disp_thread[THREAD_BITS-1:0];

  // Id after the youngest slot shown
  logic [ID_BITS-1:0] disp_stop;

  always_comb begin
    disp_stop = '0;
    for (int k = 0; k < WIDTH; k++) begin
      if (m_disp_valid[k]) disp_stop = disp_rob[k*ID_BITS+:ID_BITS] + 1'b1;
    end
  end

  generate
    for (t = 0; t < THREADS; t = t + 1) begin : g_thread
      wire [ID_BITS-1:0] head = head_reg[t*ID_BITS+:ID_BITS];
      wire [ID_BITS-1:0] tail = tail_reg[t*ID_BITS+:ID_BITS];
      wire [ID_BITS-1:0] shown = shown_reg[t*ID_BITS+:ID_BITS];
      wire committing = s_cmt_valid[0] && int'(s_cmt_thread) == t;
      wire flushing = s_flush_valid && int'(s_flush_thread) == t;
      wire renaming = s_ren_valid[0] && int'(s_ren_thread) == t && s_ren_ready[t] && !flushing;
      wire showing = m_disp_valid[0] && int'(disp_thread) == t;
      wire [ID_BITS-1:0] committed = committing ? cmt_count : '0;

      // Commit only micro-ops shown in an earlier cycle
      env_cmt_shown :
      assume property (@(posedge clk) !committing || cmt_count <= ID_BITS'(shown - head));

      // Keep every micro-op committed in the cycle, and name one shown
      // earlier or the last committed
      env_flush_window :
      assume property (@(posedge clk)
          !flushing || (ID_BITS'(flush_stop - head) >= committed
          && ID_BITS'(flush_stop - head) <= ID_BITS'(shown - head)));

      always @(posedge clk) begin
        if (rst) begin
          head_reg[t*ID_BITS+:ID_BITS] <= '0;
          tail_reg[t*ID_BITS+:ID_BITS] <= '0;
          shown_reg[t*ID_BITS+:ID_BITS] <= '0;
        end else begin
          head_reg[t*ID_BITS+:ID_BITS] <= head + committed;
          if (flushing) begin
            tail_reg[t*ID_BITS+:ID_BITS] <= flush_stop;
            shown_reg[t*ID_BITS+:ID_BITS] <= flush_stop;
          end else begin
            if (renaming) tail_reg[t*ID_BITS+:ID_BITS] <= tail + ren_count;
            if (showing) shown_reg[t*ID_BITS+:ID_BITS] <= disp_stop;
          end
        end
      end
    end
  endgenerate

  // Offer groups without gaps, for a ready thread, naming registers that exist
  generate
    for (i = 0; i < WIDTH; i = i + 1) begin : g_slot
      if (i > 0) begin : g_gap
        env_ren_gap :
        assume property (@(posedge clk) !s_ren_valid[i] || s_ren_valid[i-1]);

        env_cmt_gap :
        assume property (@(posedge clk) !s_cmt_valid[i] || s_cmt_valid[i-1]);
      end

      env_ren_areg :
      assume property (@(posedge clk)
          !s_ren_valid[i]
          || ((!s_ren_src0_valid[i] || int'(s_ren_src0_areg[i*AREG_BITS+:AREG_BITS]) < AREGS)
          && (!s_ren_src1_valid[i] || int'(s_ren_src1_areg[i*AREG_BITS+:AREG_BITS]) < AREGS)
          && (!s_ren_dest_valid[i] || int'(s_ren_dest_areg[i*AREG_BITS+:AREG_BITS]) < AREGS)));
    end
  endgenerate

  env_ren_ready :
  assume property (@(posedge clk)
      !s_ren_valid[0] || (int'(s_ren_thread) < THREADS && s_ren_ready[s_ren_thread]));

  env_cmt_thread :
  assume property (@(posedge clk) !s_cmt_valid[0] || int'(s_cmt_thread) < THREADS);

  env_flush_thread :
  assume property (@(posedge clk) !s_flush_valid || int'(s_flush_thread) < THREADS);

  // Present nothing in the reset cycle
  env_quiet_in_reset :
  assume property (@(posedge clk)
      !rst || (s_ren_valid == '0 && s_cmt_valid == '0 && !s_flush_valid));

  // Properties
`ifdef PYR_REN_FORMAL_TAGS
  pyr_ren_formal_tags #(
      .THREADS(THREADS),
      .AREGS(AREGS),
      .PREGS(PREGS),
      .WIDTH(WIDTH),
      .ROB_BITS(ROB_BITS),
      .CKPTS(CKPTS),
      .WR_LANES(WR_LANES),
      .OP_BITS(OP_BITS)
  ) u_tags (
      .clk(clk),
      .rst(rst),
      .free_slot_tag_reg(dut.u_free.slot_tag_reg),
      .free_head_reg(dut.u_free.head_reg),
      .free_count_reg(dut.u_free.count_reg),
      .ren_keep(dut.u_log.ren_keep),
      .dest_use(dut.u_dep.dest_use),
      .new_tag(dut.u_free.new_tag),
      .cmap_reg(dut.u_map.cmap_reg),
      .entry_release_reg(dut.u_log.entry_release_reg),
      .entry_tag_reg(dut.u_log.entry_tag_reg),
      .cmt_write_valid(dut.u_log.cmt_write_valid),
      .cmt_write_tag(dut.u_log.cmt_write_tag),
      .cmt_free_tag(dut.u_log.cmt_free_tag),
      .rec_push_valid(dut.u_log.rec_push_valid),
      .rec_push_tag(dut.u_log.rec_push_tag),
      .watch_tag(watch_tag)
  );
`endif

`ifdef PYR_REN_FORMAL_RECOVER
  pyr_ren_formal_recover #(
      .THREADS(THREADS),
      .AREGS(AREGS),
      .PREGS(PREGS),
      .WIDTH(WIDTH),
      .ROB_BITS(ROB_BITS),
      .CKPTS(CKPTS),
      .WR_LANES(WR_LANES),
      .OP_BITS(OP_BITS)
  ) u_recover (
      .clk(clk),
      .rst(rst),
      .s_ren_ready(s_ren_ready),
      .s_flush_thread(s_flush_thread),
      .s_flush_rob(s_flush_rob),
      .flush_take(dut.u_log.flush_take),
      .head(dut.u_log.head),
      .restore_valid(dut.u_ckpt.restore_valid),
      .restore_thread(dut.u_ckpt.restore_thread),
      .restore_ckpt(dut.u_ckpt.restore_ckpt),
      .restore_first(dut.u_ckpt.restore_first),
      .free_room_next(dut.u_free.free_room_next),
      .out_room_next(dut.u_out.out_room_next),
      .log_head_reg(dut.u_log.head_reg),
      .log_tail_reg(dut.u_log.tail_reg)
  );
`endif

  // Helper invariants
`ifdef PYR_FORMAL_LEMMAS
  wire [THREADS*ID_BITS-1:0] walk_head;
  wire [THREADS*ID_BITS-1:0] walk_end;

  generate
    for (t = 0; t < THREADS; t = t + 1) begin : g_walk
      assign walk_head[t*ID_BITS+:ID_BITS] = dut.u_log.g_thread[t].u_seq.walk_head_reg;
      assign walk_end[t*ID_BITS+:ID_BITS] = dut.u_log.g_thread[t].u_seq.walk_end_reg;
    end
  endgenerate

`ifdef PYR_REN_FORMAL_TAGS
  pyr_ren_formal_lemmas #(
      .THREADS(THREADS),
      .AREGS(AREGS),
      .PREGS(PREGS),
      .WIDTH(WIDTH),
      .ROB_BITS(ROB_BITS),
      .CKPTS(CKPTS),
      .WR_LANES(WR_LANES),
      .OP_BITS(OP_BITS)
  ) u_lemmas (
      .clk(clk),
      .rst(rst),
      .env_head(head_reg),
      .env_tail(tail_reg),
      .env_shown(shown_reg),
      .log_head_reg(dut.u_log.head_reg),
      .log_tail_reg(dut.u_log.tail_reg),
      .entry_dest_reg(dut.u_log.entry_dest_reg),
      .entry_release_reg(dut.u_log.entry_release_reg),
      .ready_reg(dut.u_log.ready_reg),
      .walk_head(walk_head),
      .walk_end(walk_end),
      .free_count_reg(dut.u_free.count_reg)
  );
`endif

`ifdef PYR_REN_FORMAL_MAPS
  wire [THREADS-1:0] seq_restore_wait;
  wire [THREADS-1:0] seq_redo_active;
  wire [THREADS*ID_BITS-1:0] seq_redo_head;
  wire [THREADS*ID_BITS-1:0] seq_redo_stop;
  wire [THREADS*CKPTS-1:0] ckpt_valid;

  generate
    for (t = 0; t < THREADS; t = t + 1) begin : g_state
      assign seq_restore_wait[t] = dut.u_log.g_thread[t].u_seq.restore_wait_reg;
      assign seq_redo_active[t] = dut.u_log.g_thread[t].u_seq.redo_active_reg;
      assign seq_redo_head[t*ID_BITS+:ID_BITS] = dut.u_log.g_thread[t].u_seq.redo_head_reg;
      assign seq_redo_stop[t*ID_BITS+:ID_BITS] = dut.u_log.g_thread[t].u_seq.redo_stop_reg;
      assign ckpt_valid[t*CKPTS+:CKPTS] = dut.u_ckpt.g_thread[t].valid_reg;
    end
  endgenerate

  pyr_ren_formal_map_lemmas #(
      .THREADS(THREADS),
      .AREGS(AREGS),
      .PREGS(PREGS),
      .WIDTH(WIDTH),
      .ROB_BITS(ROB_BITS),
      .CKPTS(CKPTS),
      .WR_LANES(WR_LANES),
      .OP_BITS(OP_BITS)
  ) u_map_lemmas (
      .clk(clk),
      .rst(rst),
      .log_head_reg(dut.u_log.head_reg),
      .log_tail_reg(dut.u_log.tail_reg),
      .entry_dest_reg(dut.u_log.entry_dest_reg),
      .entry_release_reg(dut.u_log.entry_release_reg),
      .entry_areg_reg(dut.u_log.entry_areg_reg),
      .entry_tag_reg(dut.u_log.entry_tag_reg),
      .entry_old_reg(dut.u_log.entry_old_reg),
      .ready_reg(dut.u_log.ready_reg),
      .log_room_reg(dut.u_log.log_room_reg),
      .recover_clear_reg(dut.u_log.recover_clear_reg),
      .cmt_write_valid(dut.u_log.cmt_write_valid),
      .cmt_write_thread(dut.u_log.cmt_write_thread),
      .cmt_write_areg(dut.u_log.cmt_write_areg),
      .cmt_write_tag(dut.u_log.cmt_write_tag),
      .cmt_free_tag(dut.u_log.cmt_free_tag),
      .restore_wait(seq_restore_wait),
      .redo_active(seq_redo_active),
      .redo_head(seq_redo_head),
      .redo_stop(seq_redo_stop),
      .walk_head(walk_head),
      .walk_end(walk_end),
      .map_reg(dut.u_map.map_reg),
      .cmap_reg(dut.u_map.cmap_reg),
      .ckpt_valid(ckpt_valid),
      .ckpt_first(dut.u_ckpt.entry_first),
      .ckpt_map(dut.u_ckpt.entry_map),
      .restore_valid(dut.u_ckpt.restore_valid),
      .restore_thread(dut.u_ckpt.restore_thread),
      .restore_ckpt(dut.u_ckpt.restore_ckpt),
      .restore_first(dut.u_ckpt.restore_first),
      .restore_map(dut.u_ckpt.restore_map)
  );
`endif


`ifdef PYR_REN_FORMAL_RECOVER
  wire [THREADS-1:0] recover_active;
  wire [THREADS*5-1:0] recover_age;
  wire [THREADS*ID_BITS-1:0] recover_flush_id;
  wire [THREADS*ID_BITS-1:0] recover_redo;
  wire [THREADS-1:0] restore_wait;
  wire [THREADS-1:0] redo_active;
  wire [THREADS*ID_BITS-1:0] redo_head;
  wire [THREADS*ID_BITS-1:0] redo_stop;

  generate
    for (t = 0; t < THREADS; t = t + 1) begin : g_recover
      assign recover_active[t] = u_recover.g_thread[t].active;
      assign recover_age[t*5+:5] = u_recover.g_thread[t].age;
      assign recover_flush_id[t*ID_BITS+:ID_BITS] = u_recover.g_thread[t].flush_id;
      assign recover_redo[t*ID_BITS+:ID_BITS] = u_recover.g_thread[t].redo_reg;
      assign restore_wait[t] = dut.u_log.g_thread[t].u_seq.restore_wait_reg;
      assign redo_active[t] = dut.u_log.g_thread[t].u_seq.redo_active_reg;
      assign redo_head[t*ID_BITS+:ID_BITS] = dut.u_log.g_thread[t].u_seq.redo_head_reg;
      assign redo_stop[t*ID_BITS+:ID_BITS] = dut.u_log.g_thread[t].u_seq.redo_stop_reg;
    end
  endgenerate

  pyr_ren_formal_recover_lemmas #(
      .THREADS(THREADS),
      .AREGS(AREGS),
      .PREGS(PREGS),
      .WIDTH(WIDTH),
      .ROB_BITS(ROB_BITS),
      .CKPTS(CKPTS),
      .WR_LANES(WR_LANES),
      .OP_BITS(OP_BITS)
  ) u_recover_lemmas (
      .clk(clk),
      .rst(rst),
      .active(recover_active),
      .age(recover_age),
      .flush_id(recover_flush_id),
      .redo(recover_redo),
      .free_room_q(u_recover.free_room_q),
      .out_room_q(u_recover.out_room_q),
      .log_head_reg(dut.u_log.head_reg),
      .log_tail_reg(dut.u_log.tail_reg),
      .ready_reg(dut.u_log.ready_reg),
      .recover_clear_reg(dut.u_log.recover_clear_reg),
      .log_room_reg(dut.u_log.log_room_reg),
      .free_room_reg(dut.u_log.free_room_reg),
      .out_room_reg(dut.u_log.out_room_reg),
      .restore_valid(dut.u_ckpt.restore_valid),
      .restore_thread(dut.u_ckpt.restore_thread),
      .restore_wait(restore_wait),
      .redo_active(redo_active),
      .redo_head(redo_head),
      .redo_stop(redo_stop),
      .walk_head(walk_head),
      .walk_end(walk_end)
  );
`endif
`endif

  // Events that show the runs are not empty
`ifdef PYR_REN_FORMAL_REACH
  reg flushed_reg = 1'b0;
  reg walked_reg = 1'b0;

  always @(posedge clk) begin
    if (dut.u_log.flush_take) flushed_reg <= 1'b1;
    if (|dut.u_log.rec_push_valid) walked_reg <= 1'b1;
  end

  // Flush that removes at least one micro-op
  wire [ID_BITS-1:0] flush_tail = tail_reg[s_flush_thread*ID_BITS+:ID_BITS];

  reach_flush :
  cover property (@(posedge clk) !rst && dut.u_log.flush_take && flush_tail != flush_stop);

  reach_restore_ckpt :
  cover property (@(posedge clk) !rst && dut.u_ckpt.restore_valid && dut.u_ckpt.restore_ckpt);

  reach_release_walk :
  cover property (@(posedge clk) !rst && dut.u_log.rec_push_valid[WIDTH+:WIDTH] != '0);

  reach_commit_release :
  cover property (@(posedge clk) !rst && dut.u_log.cmt_write_valid == '1);

  reach_out_full :
  cover property (@(posedge clk) !rst && !dut.u_out.out_room_next);

  reach_log_full :
  cover property (@(posedge clk)
      !rst && ID_BITS'(tail_reg[0+:ID_BITS] - head_reg[0+:ID_BITS]) == IN_FLIGHT);

  reach_ready_again :
  cover property (@(posedge clk) !rst && flushed_reg && walked_reg && s_ren_ready == '1);
`endif

endmodule
