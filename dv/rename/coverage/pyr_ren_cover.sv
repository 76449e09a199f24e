// Rename engine cover points

module pyr_ren_cover #(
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

    // Rename input and decode
    input wire [WIDTH-1:0] s_ren_valid,
    input wire [THREADS-1:0] s_ren_ready,
    input wire [pyr_ren_index_bits(THREADS)-1:0] s_ren_thread,
    input wire [WIDTH-1:0] slot_valid,
    input wire ren_keep,
    input wire [ROB_BITS-1:0] ren_rob,
    input wire free_room_next,

    // Dispatch and the head of the output queue
    input wire queue_head_valid,
    input wire [THREADS-1:0] m_disp_ready,
    input wire [WIDTH*pyr_ren_index_bits(THREADS)-1:0] m_disp_thread,
    input wire [WIDTH*ROB_BITS-1:0] m_disp_rob,
    input wire [WIDTH-1:0] m_disp_src0_valid,
    input wire [WIDTH-1:0] m_disp_src0_ready,
    input wire [WIDTH-1:0] m_disp_src1_valid,
    input wire [WIDTH-1:0] m_disp_src1_ready,

    // Commit and flush
    input wire [WIDTH-1:0] s_cmt_valid,
    input wire [pyr_ren_index_bits(THREADS)-1:0] s_cmt_thread,
    input wire [pyr_ren_index_bits(THREADS)-1:0] s_flush_thread,
    input wire [ROB_BITS-1:0] s_flush_rob,
    input wire flush_take,
    input wire [THREADS*ROB_BITS-1:0] head,

    // Recovery
    input wire restore_valid,
    input wire restore_ckpt,
    input wire [THREADS*WIDTH-1:0] redo_valid,
    input wire [2*WIDTH-1:0] rec_push_valid,
    input wire [THREADS-1:0] walk_request,
    input wire [THREADS-1:0] recover_next,
    input wire perf_ckpt_miss
);

  `include "pyr_ren_defs.vh"

  // Walks waiting for the release lanes
  int walks_running;

  always_comb begin
    walks_running = 0;
    for (int t = 0; t < THREADS; t++) begin
      if (walk_request[t]) walks_running++;
    end
  end

  // Group count and ROB id wrap
  logic [ROB_BITS:0] rob_reach;

  always_comb begin
    rob_reach = {1'b0, ren_rob};
    for (int i = 0; i < WIDTH; i++) begin
      if (slot_valid[i]) rob_reach = rob_reach + 1'b1;
    end
  end

  // Nested flushes against the thread's last flush
  //
  // A thread counts as recovering from its flush until the restore, the redo
  // and the release walk have all ended.
  logic [THREADS-1:0] recover_reg;
  logic [THREADS*ROB_BITS-1:0] last_flush_reg;
  logic [THREADS-1:0] recovering;
  logic nested_older;
  logic nested_younger;

  always_comb begin
    logic [ROB_BITS-1:0] first_head;
    logic [ROB_BITS-1:0] last_rob;
    recovering = recover_reg | walk_request;
    nested_older = 1'b0;
    nested_younger = 1'b0;
    for (int t = 0; t < THREADS; t++) begin
      first_head = head[t*ROB_BITS+:ROB_BITS];
      last_rob = last_flush_reg[t*ROB_BITS+:ROB_BITS];
      if (flush_take && s_flush_thread == THREAD_BITS'(t) && recovering[t]) begin
        if (ROB_BITS'(s_flush_rob - first_head) < ROB_BITS'(last_rob - first_head)) begin
          nested_older = 1'b1;
        end
        if (ROB_BITS'(s_flush_rob - first_head) > ROB_BITS'(last_rob - first_head)) begin
          nested_younger = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      recover_reg <= '0;
    end else begin
      recover_reg <= recover_next;
    end
    for (int t = 0; t < THREADS; t++) begin
      if (flush_take && s_flush_thread == THREAD_BITS'(t)) begin
        last_flush_reg[t*ROB_BITS+:ROB_BITS] <= s_flush_rob;
      end
    end
  end

  // Output group held at the head of the queue
  //
  // The port shows the head group's fields while its thread is not ready,
  // and gates only m_disp_valid, so the held group is followed at the port.
  logic held_now;
  logic held_reg;
  logic [THREAD_BITS-1:0] held_thread_reg;
  logic [ROB_BITS-1:0] held_rob_reg;
  logic [2*WIDTH-1:0] held_ready_reg;
  logic [2*WIDTH-1:0] ready_now;
  logic held_change;

  always_comb begin
    held_now = queue_head_valid && !m_disp_ready[m_disp_thread[0+:THREAD_BITS]];
    ready_now = {m_disp_src1_valid & m_disp_src1_ready, m_disp_src0_valid & m_disp_src0_ready};
    held_change = held_reg && queue_head_valid
        && m_disp_thread[0+:THREAD_BITS] == held_thread_reg
        && m_disp_rob[0+:ROB_BITS] == held_rob_reg && ready_now != held_ready_reg;
  end

  always_ff @(posedge clk) begin
    held_reg <= !rst && held_now;
    held_thread_reg <= m_disp_thread[0+:THREAD_BITS];
    held_rob_reg <= m_disp_rob[0+:ROB_BITS];
    held_ready_reg <= ready_now;
  end

  // Flush meeting a commit or a rename of its thread
  logic flush_commit;
  logic flush_rename;

  always_comb begin
    flush_commit = flush_take && |s_cmt_valid && s_cmt_thread == s_flush_thread;
    flush_rename = flush_take && slot_valid[0] && s_ren_thread == s_flush_thread
        && s_ren_ready[s_ren_thread];
  end

  // Cover groups
  //
  // Read the bins from the coverage data file, because get_coverage()
  // returns 0 under this Verilator.
  typedef enum int {
    RECOVER_CHECKPOINT,
    RECOVER_COMMITTED_MAP,
    RECOVER_REDO_WALK,
    RECOVER_RELEASE_WALK
  } recover_e;

  typedef enum int {
    NESTED_OLDER,
    NESTED_YOUNGER
  } nested_e;

  typedef enum int {
    EVENT_CKPT_MISS,
    EVENT_FREE_EMPTY,
    EVENT_WALKS_WAITING,
    EVENT_HELD_READY_CHANGE,
    EVENT_ROB_WRAP,
    EVENT_FLUSH_WITH_COMMIT,
    EVENT_FLUSH_WITH_RENAME
  } event_e;

  covergroup recover_cg with function sample (recover_e step);
    step_cp: coverpoint step {
      bins checkpoint = {RECOVER_CHECKPOINT};
      bins committed_map = {RECOVER_COMMITTED_MAP};
      bins redo_walk = {RECOVER_REDO_WALK};
      bins release_walk = {RECOVER_RELEASE_WALK};
    }
  endgroup

  covergroup nested_cg with function sample (nested_e order);
    order_cp: coverpoint order {
      bins older = {NESTED_OLDER};
      bins younger = {NESTED_YOUNGER};
    }
  endgroup

  covergroup event_cg with function sample (event_e kind);
    event_cp: coverpoint kind {
      bins ckpt_miss = {EVENT_CKPT_MISS};
      bins free_empty = {EVENT_FREE_EMPTY};
      bins walks_waiting = {EVENT_WALKS_WAITING};
      bins held_ready_change = {EVENT_HELD_READY_CHANGE};
      bins rob_wrap = {EVENT_ROB_WRAP};
      bins flush_with_commit = {EVENT_FLUSH_WITH_COMMIT};
      bins flush_with_rename = {EVENT_FLUSH_WITH_RENAME};
    }
  endgroup

  recover_cg recoveries = new();
  nested_cg  nested = new();
  event_cg   events = new();

  // Sample from the first reset on. Registers and rst start random under
  // +verilator+rand+reset+2, so the cycles before it would count false hits.
  logic reset_seen_reg;

  initial reset_seen_reg = 1'b0;

  always @(posedge clk) begin
    if (rst) reset_seen_reg <= 1'b1;
  end

  // Sample every event of the cycle
  always_ff @(posedge clk) begin
    if (!rst && reset_seen_reg) begin
      if (restore_valid && restore_ckpt) recoveries.sample(RECOVER_CHECKPOINT);
      if (restore_valid && !restore_ckpt) recoveries.sample(RECOVER_COMMITTED_MAP);
      if (|redo_valid) recoveries.sample(RECOVER_REDO_WALK);
      if (|rec_push_valid) recoveries.sample(RECOVER_RELEASE_WALK);
      if (nested_older) nested.sample(NESTED_OLDER);
      if (nested_younger) nested.sample(NESTED_YOUNGER);
      if (perf_ckpt_miss) events.sample(EVENT_CKPT_MISS);
      if (!free_room_next && s_ren_valid[0]) events.sample(EVENT_FREE_EMPTY);
      if (walks_running > 2) events.sample(EVENT_WALKS_WAITING);
      if (held_change) events.sample(EVENT_HELD_READY_CHANGE);
      if (ren_keep && rob_reach[ROB_BITS]) events.sample(EVENT_ROB_WRAP);
      if (flush_commit) events.sample(EVENT_FLUSH_WITH_COMMIT);
      if (flush_rename) events.sample(EVENT_FLUSH_WITH_RENAME);
    end
  end

endmodule

// Bind the cover points to the rename engine
bind pyr_rename pyr_ren_cover #(
    .THREADS(THREADS),
    .AREGS(AREGS),
    .PREGS(PREGS),
    .WIDTH(WIDTH),
    .ROB_BITS(ROB_BITS),
    .CKPTS(CKPTS),
    .WR_LANES(WR_LANES),
    .OP_BITS(OP_BITS)
) u_cover (
    .clk(clk),
    .rst(rst),
    .s_ren_valid(s_ren_valid),
    .s_ren_ready(s_ren_ready),
    .s_ren_thread(s_ren_thread),
    .slot_valid(slot_valid),
    .ren_keep(ren_keep),
    .ren_rob(ren_rob),
    .free_room_next(free_room_next),
    .queue_head_valid(u_out.queue_flag_reg[0]),
    .m_disp_ready(m_disp_ready),
    .m_disp_thread(m_disp_thread),
    .m_disp_rob(m_disp_rob),
    .m_disp_src0_valid(m_disp_src0_valid),
    .m_disp_src0_ready(m_disp_src0_ready),
    .m_disp_src1_valid(m_disp_src1_valid),
    .m_disp_src1_ready(m_disp_src1_ready),
    .s_cmt_valid(s_cmt_valid),
    .s_cmt_thread(s_cmt_thread),
    .s_flush_thread(s_flush_thread),
    .s_flush_rob(s_flush_rob),
    .flush_take(flush_take),
    .head(head),
    .restore_valid(restore_valid),
    .restore_ckpt(restore_ckpt),
    .redo_valid(redo_valid),
    .rec_push_valid(rec_push_valid),
    .walk_request(u_log.walk_request),
    .recover_next(u_log.recover_next),
    .perf_ckpt_miss(perf_ckpt_miss)
);
