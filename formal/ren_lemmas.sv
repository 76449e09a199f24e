// Rename engine helper invariants

module pyr_ren_formal_lemmas #(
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

    // Ids kept by the harness
    input wire [THREADS*ROB_BITS-1:0] env_head,
    input wire [THREADS*ROB_BITS-1:0] env_tail,
    input wire [THREADS*ROB_BITS-1:0] env_shown,

    // Log pointers, entries and ready bits
    input wire [THREADS*ROB_BITS-1:0] log_head_reg,
    input wire [THREADS*ROB_BITS-1:0] log_tail_reg,
    input wire [THREADS*(1<<(ROB_BITS-1))-1:0] entry_dest_reg,
    input wire [THREADS*(1<<(ROB_BITS-1))-1:0] entry_release_reg,
    input wire [THREADS-1:0] ready_reg,

    // Release walk of each thread
    input wire [THREADS*ROB_BITS-1:0] walk_head,
    input wire [THREADS*ROB_BITS-1:0] walk_end,

    // Free list count
    input wire [$clog2(PREGS-THREADS*AREGS+1)-1:0] free_count_reg
);

  `include "pyr_ren_defs.vh"

  // Pointers agree with the harness
  ren_head_same :
  assert property (@(posedge clk) rst || env_head == log_head_reg);

  ren_tail_same :
  assert property (@(posedge clk) rst || env_tail == log_tail_reg);

  // A ready thread can take W tags
  ren_ready_room :
  assert property (@(posedge clk) rst || ready_reg == '0 || int'(free_count_reg) >= WIDTH);

  genvar t;
  genvar i;
  generate
    for (t = 0; t < THREADS; t = t + 1) begin : g_thread
      wire [ROB_BITS-1:0] head = env_head[t*ROB_BITS+:ROB_BITS];
      wire [ROB_BITS-1:0] used = env_tail[t*ROB_BITS+:ROB_BITS] - head;
      wire [ROB_BITS-1:0] seen = env_shown[t*ROB_BITS+:ROB_BITS] - head;
      wire [ROB_BITS-1:0] walk_from = walk_head[t*ROB_BITS+:ROB_BITS] - head;
      wire [ROB_BITS-1:0] walk_to = walk_end[t*ROB_BITS+:ROB_BITS] - head;

      ren_in_flight :
      assert property (@(posedge clk) rst || (used <= IN_FLIGHT && seen <= used));

      // Entries in flight hold their tag exactly when they have a
      // destination, and a release bit elsewhere lies in the walk
      for (i = 0; i < LOG_DEPTH; i = i + 1) begin : g_entry
        localparam E = t * LOG_DEPTH + i;

        wire [ROB_BITS-1:0] offset = {1'b0, LOG_BITS'(i - int'(head[LOG_BITS-1:0]))};
        wire in_flight = offset < used;
        wire in_walk = walk_from != walk_to && offset >= walk_from && offset < walk_to;

        ren_entry_release :
        assert property (@(posedge clk)
            rst || (in_flight ? entry_release_reg[E] == entry_dest_reg[E]
            : !entry_release_reg[E] || in_walk));
      end
    end
  endgenerate

endmodule

// Map, checkpoint and old tag invariants

module pyr_ren_formal_map_lemmas #(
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

    // Log pointers, entries and ready terms
    input wire [THREADS*ROB_BITS-1:0] log_head_reg,
    input wire [THREADS*ROB_BITS-1:0] log_tail_reg,
    input wire [THREADS*(1<<(ROB_BITS-1))-1:0] entry_dest_reg,
    input wire [THREADS*(1<<(ROB_BITS-1))-1:0] entry_release_reg,
    input wire [THREADS*(1<<(ROB_BITS-1))*$clog2(AREGS)-1:0] entry_areg_reg,
    input wire [THREADS*(1<<(ROB_BITS-1))*$clog2(PREGS)-1:0] entry_tag_reg,
    input wire [THREADS*(1<<(ROB_BITS-1))*$clog2(PREGS)-1:0] entry_old_reg,
    input wire [THREADS-1:0] ready_reg,
    input wire [THREADS-1:0] log_room_reg,
    input wire [THREADS-1:0] recover_clear_reg,

    // Commit stage
    input wire [WIDTH-1:0] cmt_write_valid,
    input wire [((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] cmt_write_thread,
    input wire [WIDTH*$clog2(AREGS)-1:0] cmt_write_areg,
    input wire [WIDTH*$clog2(PREGS)-1:0] cmt_write_tag,
    input wire [WIDTH*$clog2(PREGS)-1:0] cmt_free_tag,

    // Sequencer of each thread
    input wire [THREADS-1:0] restore_wait,
    input wire [THREADS-1:0] redo_active,
    input wire [THREADS*ROB_BITS-1:0] redo_head,
    input wire [THREADS*ROB_BITS-1:0] redo_stop,
    input wire [THREADS*ROB_BITS-1:0] walk_head,
    input wire [THREADS*ROB_BITS-1:0] walk_end,

    // Maps
    input wire [THREADS*AREGS*$clog2(PREGS)-1:0] map_reg,
    input wire [THREADS*AREGS*$clog2(PREGS)-1:0] cmap_reg,

    // Checkpoints and the restore point
    input wire [THREADS*CKPTS-1:0] ckpt_valid,
    input wire [THREADS*CKPTS*ROB_BITS-1:0] ckpt_first,
    input wire [THREADS*CKPTS*AREGS*$clog2(PREGS)-1:0] ckpt_map,
    input wire restore_valid,
    input wire [((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] restore_thread,
    input wire restore_ckpt,
    input wire [ROB_BITS-1:0] restore_first,
    input wire [AREGS*$clog2(PREGS)-1:0] restore_map
);

  `include "pyr_ren_defs.vh"

  localparam MAP_ENTRIES = THREADS * AREGS;

  // Each commit stage lane frees the tag its register held before it
  genvar k;
  generate
    for (k = 0; k < WIDTH; k = k + 1) begin : g_stage
      wire [AREG_BITS-1:0] areg = cmt_write_areg[k*AREG_BITS+:AREG_BITS];
      logic [TAG_BITS-1:0] prior;

      always_comb begin
        prior = '0;
        for (int m = 0; m < MAP_ENTRIES; m++) begin
          if (m == int'(cmt_write_thread) * AREGS + int'(areg)) begin
            prior = cmap_reg[m*TAG_BITS+:TAG_BITS];
          end
        end
        for (int j = 0; j < k; j++) begin
          if (cmt_write_valid[j] && cmt_write_areg[j*AREG_BITS+:AREG_BITS] == areg) begin
            prior = cmt_write_tag[j*TAG_BITS+:TAG_BITS];
          end
        end
      end

      ren_stage_old :
      assert property (@(posedge clk)
          rst || !cmt_write_valid[k] || (int'(cmt_write_thread) < THREADS
          && cmt_free_tag[k*TAG_BITS+:TAG_BITS] == prior));
    end
  endgenerate

  // The restore point is pending for the thread that waits for it
  ren_restore_pending :
  assert property (@(posedge clk)
      rst || (!restore_valid
      || int'(restore_thread) < THREADS && |(restore_wait & (1 << restore_thread)))
      && (restore_valid || !restore_ckpt));

  // Undo the entries 1 to reach back from the tail, each writer giving back
  // its old tag
  function automatic [MAP_BITS-1:0] view(input [ROB_BITS-1:0] reach,
                                         input [MAP_BITS-1:0] tail_map,
                                         input [LOG_DEPTH-1:0] dest,
                                         input [LOG_DEPTH*AREG_BITS-1:0] areg,
                                         input [LOG_DEPTH*TAG_BITS-1:0] old);
    view = tail_map;
    for (int d = 1; d < LOG_DEPTH; d++) begin
      for (int a = 0; a < AREGS; a++) begin
        if (d <= int'(reach) && dest[d] && int'(areg[d*AREG_BITS+:AREG_BITS]) == a) begin
          view[a*TAG_BITS+:TAG_BITS] = old[d*TAG_BITS+:TAG_BITS];
        end
      end
    end
  endfunction

  // Age compare with the wrap bit, a strictly older than b
  function automatic older(input [ROB_BITS-1:0] a, input [ROB_BITS-1:0] b);
    if (a[ROB_BITS-1] == b[ROB_BITS-1]) older = a[LOG_BITS-1:0] < b[LOG_BITS-1:0];
    else older = a[LOG_BITS-1:0] > b[LOG_BITS-1:0];
  endfunction

  // Check the log pointers and walks
  pyr_ren_formal_log_lemmas #(
      .THREADS(THREADS),
      .AREGS(AREGS),
      .PREGS(PREGS),
      .WIDTH(WIDTH),
      .ROB_BITS(ROB_BITS),
      .CKPTS(CKPTS),
      .WR_LANES(WR_LANES),
      .OP_BITS(OP_BITS)
  ) u_log_lemmas (
      .clk(clk),
      .rst(rst),
      .log_head_reg(log_head_reg),
      .log_tail_reg(log_tail_reg),
      .log_room_reg(log_room_reg),
      .recover_clear_reg(recover_clear_reg),
      .walk_head(walk_head),
      .walk_end(walk_end)
  );

  genvar t;
  genvar i;
  genvar c;
  generate
    for (t = 0; t < THREADS; t = t + 1) begin : g_thread
      wire [ROB_BITS-1:0] head = log_head_reg[t*ROB_BITS+:ROB_BITS];
      wire [ROB_BITS-1:0] tail = log_tail_reg[t*ROB_BITS+:ROB_BITS];
      wire [ROB_BITS-1:0] used = tail - head;
      wire [ROB_BITS-1:0] walk_from = walk_head[t*ROB_BITS+:ROB_BITS] - head;
      wire [ROB_BITS-1:0] walk_to = walk_end[t*ROB_BITS+:ROB_BITS] - head;
      wire [ROB_BITS-1:0] redo_reach = tail - redo_head[t*ROB_BITS+:ROB_BITS];
      wire [ROB_BITS-1:0] restore_reach = tail - restore_first;
      wire restoring = restore_wait[t] && restore_ckpt;

      ren_ready_state :
      assert property (@(posedge clk)
          rst || !ready_reg[t]
          || (recover_clear_reg[t] && log_room_reg[t] && !restore_wait[t] && !redo_active[t]));

      // A recovery ends its redo at the tail, within the log
      ren_recover_stop :
      assert property (@(posedge clk)
          rst || !(restore_wait[t] || redo_active[t])
          || (!(restore_wait[t] && redo_active[t]) && redo_stop[t*ROB_BITS+:ROB_BITS] == tail
          && (!redo_active[t] || (redo_reach != 0 && redo_reach <= IN_FLIGHT))
          && (!restore_wait[t] || (restore_valid && int'(restore_thread) == t))
          && (!restoring || restore_reach <= IN_FLIGHT)));

      // Entries of the thread by distance from the tail, 1 being the youngest
      logic [LOG_DEPTH-1:0] by_dest;
      logic [LOG_DEPTH-1:0] by_release;
      logic [LOG_DEPTH*AREG_BITS-1:0] by_areg;
      logic [LOG_DEPTH*TAG_BITS-1:0] by_tag;
      logic [LOG_DEPTH*TAG_BITS-1:0] by_old;

      always_comb begin
        by_dest = '0;
        by_release = '0;
        by_areg = '0;
        by_tag = '0;
        by_old = '0;
        for (int d = 1; d < LOG_DEPTH; d++) begin
          for (int n = 0; n < LOG_DEPTH; n++) begin
            if (LOG_BITS'(int'(tail[LOG_BITS-1:0]) - d) == LOG_BITS'(n)) begin
              by_dest[d] = entry_dest_reg[t*LOG_DEPTH+n];
              by_release[d] = entry_release_reg[t*LOG_DEPTH+n];
              by_areg[d*AREG_BITS+:AREG_BITS] =
                  entry_areg_reg[(t*LOG_DEPTH+n)*AREG_BITS+:AREG_BITS];
              by_tag[d*TAG_BITS+:TAG_BITS] = entry_tag_reg[(t*LOG_DEPTH+n)*TAG_BITS+:TAG_BITS];
              by_old[d*TAG_BITS+:TAG_BITS] = entry_old_reg[(t*LOG_DEPTH+n)*TAG_BITS+:TAG_BITS];
            end
          end
        end
      end

      // Apply the commit stage to the committed map, then the entries in
      // flight, oldest first
      logic [MAP_BITS-1:0] stage_map;
      logic [MAP_BITS-1:0] tail_map;

      always_comb begin
        stage_map = cmap_reg[t*MAP_BITS+:MAP_BITS];
        for (int j = 0; j < WIDTH; j++) begin
          for (int a = 0; a < AREGS; a++) begin
            if (cmt_write_valid[j] && int'(cmt_write_thread) == t
                && int'(cmt_write_areg[j*AREG_BITS+:AREG_BITS]) == a) begin
              stage_map[a*TAG_BITS+:TAG_BITS] = cmt_write_tag[j*TAG_BITS+:TAG_BITS];
            end
          end
        end
        tail_map = stage_map;
        for (int d = LOG_DEPTH - 1; d >= 1; d--) begin
          for (int a = 0; a < AREGS; a++) begin
            if (d <= int'(used) && by_dest[d] && int'(by_areg[d*AREG_BITS+:AREG_BITS]) == a) begin
              tail_map[a*TAG_BITS+:TAG_BITS] = by_tag[d*TAG_BITS+:TAG_BITS];
            end
          end
        end
      end

      // Entries still read by a recovery reach back past the head
      logic [ROB_BITS-1:0] reach;

      always_comb begin
        reach = used;
        if (redo_active[t] && redo_reach > reach) reach = redo_reach;
        if (restoring && restore_reach > reach) reach = restore_reach;
      end

      // Each entry's old tag is the new tag of the previous writer of its
      // register, else the committed map when it is in flight
      for (i = 1; i < LOG_DEPTH; i = i + 1) begin : g_entry
        wire [AREG_BITS-1:0] areg = by_areg[i*AREG_BITS+:AREG_BITS];
        logic found;
        logic [TAG_BITS-1:0] prior;

        always_comb begin
          found = 1'b0;
          prior = '0;
          for (int a = 0; a < AREGS; a++) begin
            if (int'(areg) == a) prior = stage_map[a*TAG_BITS+:TAG_BITS];
          end
          for (int d = LOG_DEPTH - 1; d > i; d--) begin
            if (d <= int'(reach) && by_dest[d] && by_areg[d*AREG_BITS+:AREG_BITS] == areg) begin
              found = 1'b1;
              prior = by_tag[d*TAG_BITS+:TAG_BITS];
            end
          end
        end

        ren_log_old :
        assert property (@(posedge clk)
            rst || i > int'(reach) || !by_dest[i] || (!found && i > int'(used))
            || by_old[i*TAG_BITS+:TAG_BITS] == prior);

        ren_log_behind :
        assert property (@(posedge clk)
            rst || i <= int'(used) || i > int'(reach) || !by_release[i]);
      end

      // The committed map holds the new tag of the last writer behind the head
      for (i = 0; i < AREGS; i = i + 1) begin : g_register
        logic found;
        logic [TAG_BITS-1:0] last;

        always_comb begin
          found = 1'b0;
          last = '0;
          for (int d = LOG_DEPTH - 1; d >= 1; d--) begin
            if (d > int'(used) && d <= int'(reach) && by_dest[d]
                && int'(by_areg[d*AREG_BITS+:AREG_BITS]) == i) begin
              found = 1'b1;
              last = by_tag[d*TAG_BITS+:TAG_BITS];
            end
          end
        end

        ren_lag_cmap :
        assert property (@(posedge clk) rst || !found || stage_map[i*TAG_BITS+:TAG_BITS] == last);
      end

      // The map is the tail map outside a recovery, and the map at the redo
      // head during the redo
      wire [MAP_BITS-1:0] map = map_reg[t*MAP_BITS+:MAP_BITS];

      ren_map_tail :
      assert property (@(posedge clk)
          rst || restore_wait[t] || redo_active[t] || map == tail_map);

      ren_map_redo :
      assert property (@(posedge clk)
          rst || !redo_active[t] || map == view(redo_reach, tail_map, by_dest, by_areg, by_old));

      // A checkpoint restore holds the map at its first id
      ren_restore_map :
      assert property (@(posedge clk)
          rst || !restoring
          || restore_map == view(restore_reach, tail_map, by_dest, by_areg, by_old));

      // Each live checkpoint holds the map at its first id
      for (c = 0; c < CKPTS; c = c + 1) begin : g_ckpt
        localparam C = t * CKPTS + c;

        wire [ROB_BITS-1:0] first = ckpt_first[C*ROB_BITS+:ROB_BITS];
        wire live = ckpt_valid[C] && !older(first, head);

        ren_ckpt_map :
        assert property (@(posedge clk)
            rst || !live || (ROB_BITS'(first - head) < used
            && ckpt_map[C*MAP_BITS+:MAP_BITS]
            == view(ROB_BITS'(tail - first), tail_map, by_dest, by_areg, by_old)));
      end

      // Entries in flight hold their tag exactly when they have a
      // destination, and a release bit elsewhere lies in the walk
      for (i = 0; i < LOG_DEPTH; i = i + 1) begin : g_release
        localparam E = t * LOG_DEPTH + i;

        wire [ROB_BITS-1:0] offset = {1'b0, LOG_BITS'(i - int'(head[LOG_BITS-1:0]))};
        wire in_flight = offset < used;
        wire in_walk = walk_from != walk_to && offset >= walk_from && offset < walk_to;

        ren_entry_release :
        assert property (@(posedge clk)
            rst || (in_flight ? entry_release_reg[E] == entry_dest_reg[E]
            : !entry_release_reg[E] || in_walk));
      end
    end
  endgenerate

endmodule

// Helper invariants of the recovery proof

module pyr_ren_formal_recover_lemmas #(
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

    // Recovery followed by the property
    input wire [THREADS-1:0] active,
    input wire [THREADS*5-1:0] age,
    input wire [THREADS*ROB_BITS-1:0] flush_id,
    input wire [THREADS*ROB_BITS-1:0] redo,
    input wire free_room_q,
    input wire out_room_q,

    // Log pointers and registered ready terms
    input wire [THREADS*ROB_BITS-1:0] log_head_reg,
    input wire [THREADS*ROB_BITS-1:0] log_tail_reg,
    input wire [THREADS-1:0] ready_reg,
    input wire [THREADS-1:0] recover_clear_reg,
    input wire [THREADS-1:0] log_room_reg,
    input wire free_room_reg,
    input wire out_room_reg,

    // Restore point and sequencer of each thread
    input wire restore_valid,
    input wire [((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] restore_thread,
    input wire [THREADS-1:0] restore_wait,
    input wire [THREADS-1:0] redo_active,
    input wire [THREADS*ROB_BITS-1:0] redo_head,
    input wire [THREADS*ROB_BITS-1:0] redo_stop,
    input wire [THREADS*ROB_BITS-1:0] walk_head,
    input wire [THREADS*ROB_BITS-1:0] walk_end
);

  `include "pyr_ren_defs.vh"

  localparam [ROB_BITS-1:0] WIDTH_ID = WIDTH;

  // Skip the first cycle after reset, whose ready bits come from reset
  reg [1:0] settle = 2'b00;
  wire settled = settle[1];

  always @(posedge clk) settle <= rst ? 2'b00 : {settle[0], 1'b1};

  // Ready bits follow their registered terms
  ren_ready_terms :
  assert property (@(posedge clk)
      rst || !settled
      || ready_reg == (recover_clear_reg & log_room_reg & {THREADS{free_room_reg & out_room_reg}}));

  ren_room_terms :
  assert property (@(posedge clk)
      rst || !settled || (free_room_q == free_room_reg && out_room_q == out_room_reg));

  // Check the log pointers and walks
  pyr_ren_formal_log_lemmas #(
      .THREADS(THREADS),
      .AREGS(AREGS),
      .PREGS(PREGS),
      .WIDTH(WIDTH),
      .ROB_BITS(ROB_BITS),
      .CKPTS(CKPTS),
      .WR_LANES(WR_LANES),
      .OP_BITS(OP_BITS)
  ) u_log_lemmas (
      .clk(clk),
      .rst(rst),
      .log_head_reg(log_head_reg),
      .log_tail_reg(log_tail_reg),
      .log_room_reg(log_room_reg),
      .recover_clear_reg(recover_clear_reg),
      .walk_head(walk_head),
      .walk_end(walk_end)
  );

  genvar t;
  generate
    for (t = 0; t < THREADS; t = t + 1) begin : g_thread
      wire [4:0] thread_age = age[t*5+:5];
      wire [ROB_BITS-1:0] stop = flush_id[t*ROB_BITS+:ROB_BITS] + 1'b1;
      wire [ROB_BITS-1:0] tail = log_tail_reg[t*ROB_BITS+:ROB_BITS];
      wire [ROB_BITS-1:0] redo_left =
          redo_stop[t*ROB_BITS+:ROB_BITS] - redo_head[t*ROB_BITS+:ROB_BITS];
      wire [ROB_BITS-1:0] walk_ahead = walk_head[t*ROB_BITS+:ROB_BITS] - tail;
      wire walk_done = walk_head[t*ROB_BITS+:ROB_BITS] == walk_end[t*ROB_BITS+:ROB_BITS];
      wire [ROB_BITS:0] redo_steps = redo[t*ROB_BITS+:ROB_BITS];
      wire [ROB_BITS+4:0] redo_room = WIDTH * (redo_steps + 2 - thread_age);

      // The flushed thread takes no group, and its redo ends at the flush
      ren_recover_tail :
      assert property (@(posedge clk)
          rst || !active[t] || (tail == stop && redo_stop[t*ROB_BITS+:ROB_BITS] == stop));

      // Restore in the cycle after the flush
      ren_recover_restore :
      assert property (@(posedge clk)
          rst || !active[t] || thread_age != 1
          || (restore_wait[t] && !redo_active[t] && restore_valid && int'(restore_thread) == t
          && walk_head[t*ROB_BITS+:ROB_BITS] == stop));

      // Redo within its cycles, and the walk one group ahead once it has lanes
      ren_recover_redo :
      assert property (@(posedge clk)
          rst || !active[t] || thread_age < 2
          || (!restore_wait[t] && (!redo_active[t] || ({1'b0, redo_left} <= redo_room
          && thread_age <= redo_steps + 1))));

      ren_recover_walk :
      assert property (@(posedge clk)
          rst || !active[t] || thread_age < 3 || walk_done || walk_ahead >= WIDTH_ID);

      ren_recover_walk_start :
      assert property (@(posedge clk)
          rst || !active[t] || thread_age != 2 || walk_done
          || walk_head[t*ROB_BITS+:ROB_BITS] == stop);
    end
  endgenerate

endmodule

// Log pointer and walk invariants, shared by the map and recovery proofs

module pyr_ren_formal_log_lemmas #(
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
    input wire [THREADS*ROB_BITS-1:0] log_head_reg,
    input wire [THREADS*ROB_BITS-1:0] log_tail_reg,
    input wire [THREADS-1:0] log_room_reg,
    input wire [THREADS-1:0] recover_clear_reg,
    input wire [THREADS*ROB_BITS-1:0] walk_head,
    input wire [THREADS*ROB_BITS-1:0] walk_end
);

  `include "pyr_ren_defs.vh"

  localparam [ROB_BITS-1:0] ROOM_LIMIT = IN_FLIGHT - WIDTH;
  localparam [ROB_BITS-1:0] WIDTH_ID = WIDTH;

  genvar t;
  generate
    for (t = 0; t < THREADS; t = t + 1) begin : g_thread
      wire [ROB_BITS-1:0] head = log_head_reg[t*ROB_BITS+:ROB_BITS];
      wire [ROB_BITS-1:0] tail = log_tail_reg[t*ROB_BITS+:ROB_BITS];
      wire [ROB_BITS-1:0] used = tail - head;
      wire [ROB_BITS-1:0] walk_from = walk_head[t*ROB_BITS+:ROB_BITS] - head;
      wire [ROB_BITS-1:0] walk_to = walk_end[t*ROB_BITS+:ROB_BITS] - head;
      wire [ROB_BITS-1:0] walk_ahead = walk_head[t*ROB_BITS+:ROB_BITS] - tail;
      wire walk_done = walk_head[t*ROB_BITS+:ROB_BITS] == walk_end[t*ROB_BITS+:ROB_BITS];

      ren_log_used :
      assert property (@(posedge clk) rst || used <= IN_FLIGHT);

      ren_log_room :
      assert property (@(posedge clk) rst || log_room_reg[t] == (used <= ROOM_LIMIT));

      // A running walk lies between the tail and the furthest removed entry,
      // and a clear ready term keeps it a group ahead
      ren_walk_range :
      assert property (@(posedge clk)
          rst || walk_done || (walk_from >= used && walk_to >= walk_from && walk_to <= IN_FLIGHT));

      ren_walk_clear :
      assert property (@(posedge clk)
          rst || !recover_clear_reg[t] || walk_done || walk_ahead >= WIDTH_ID);
    end
  endgenerate

endmodule
