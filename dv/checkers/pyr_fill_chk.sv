// Fill path checker

`include "pyr_chk_macros.svh"

module pyr_fill_chk #(
    parameter THREADS = 4,
    parameter PREGS = 512,
    parameter BANKS = 16,
    parameter READ_PORTS = 4,
    parameter WRITE_PORTS = 2,
    parameter ISSUE_WIDTH = 8,
    parameter DATA_BITS = 64,
    parameter IQ_ENTRIES = 64,
    parameter IQ_THREAD_CAP = 32,
    parameter LAT_ALU = 1,
    parameter LAT_MUL = 3,
    parameter LAT_LOAD = 4,
    parameter BYPASS_SKIP = 1,
    parameter READ_SHARE = 1,
    parameter [3*ISSUE_WIDTH-1:0] PORT_CLASSES = 24'o44211111,
    parameter ROB_BITS = 8,
    parameter OP_BITS = 8,
    parameter GUARD_KILLS = 4,
    parameter GUARD_WAIT = 64
) (
    input wire clk,
    input wire rst,

    // Fill port
    input wire s_fill_valid,
    input wire s_fill_ready,
    input wire [pyr_index_bits(THREADS)-1:0] s_fill_thread,
    input wire [ROB_BITS-1:0] s_fill_rob,
    input wire [$clog2(PREGS)-1:0] s_fill_tag,
    input wire [DATA_BITS-1:0] s_fill_data,

    // Flush
    input wire s_flush_valid,
    input wire [pyr_index_bits(THREADS)-1:0] s_flush_thread,
    input wire [ROB_BITS-1:0] s_flush_rob,

    // Issue ports
    input wire [ISSUE_WIDTH-1:0] m_issue_valid,
    input wire [ISSUE_WIDTH*pyr_index_bits(THREADS)-1:0] m_issue_thread,
    input wire [ISSUE_WIDTH*ROB_BITS-1:0] m_issue_rob,
    input wire [ISSUE_WIDTH*2-1:0] m_issue_class,
    input wire [ISSUE_WIDTH-1:0] m_issue_dest_valid,

    // Claims
    input wire fill_claim_valid,
    input wire [pyr_index_bits(THREADS)-1:0] fill_claim_thread,
    input wire [ROB_BITS-1:0] fill_claim_rob,
    input wire [$clog2(PREGS)-1:0] fill_claim_tag,
    input wire [DATA_BITS-1:0] fill_claim_data,
    input wire guard_fill_pause,

    // Write lanes
    input wire [2*ISSUE_WIDTH:0] wr_valid,
    input wire [(2*ISSUE_WIDTH+1)*$clog2(PREGS)-1:0] wr_tag,
    input wire [(2*ISSUE_WIDTH+1)*DATA_BITS-1:0] wr_data,

    // Completion
    input wire [2*ISSUE_WIDTH:0] m_cmpl_valid,
    input wire [(2*ISSUE_WIDTH+1)*pyr_index_bits(THREADS)-1:0] m_cmpl_thread,
    input wire [(2*ISSUE_WIDTH+1)*ROB_BITS-1:0] m_cmpl_rob
);

  `include "pyr_defs.vh"
  `include "pyr_chk_functions.svh"

  localparam HELD_MAX = 2;
  localparam FILL_LANE_INDEX = 2 * ISSUE_WIDTH;
  localparam ROB_IDS = 1 << ROB_BITS;

  typedef struct packed {
    logic valid;
    logic dest;
    logic [THREAD_BITS-1:0] thread;
    logic [ROB_BITS-1:0] rob;
    logic [TAG_BITS-1:0] tag;
    logic [DATA_BITS-1:0] data;
  } fill_t;

  // Reset history
  //
  // Start it clear, so that the first cycle is not taken for one that follows
  // a reset cycle.
  logic rst_q1 = 1'b0;
  logic rst_q2 = 1'b0;

  always_ff @(posedge clk) begin
    rst_q1 <= rst;
    rst_q2 <= rst_q1;
  end

  // Record whether each issued load has a destination
  //
  // A fill for a load without one is completed but never written.
  logic [THREADS*ROB_IDS-1:0] load_dest_reg;

  always_ff @(posedge clk) begin
    for (int p = 0; p < ISSUE_WIDTH; p++) begin
      if (m_issue_valid[p] && m_issue_class[p*CLASS_BITS+:CLASS_BITS] == CLASS_LOAD
          && int'(m_issue_thread[p*THREAD_BITS+:THREAD_BITS]) < THREADS) begin
        load_dest_reg[int'(m_issue_thread[p*THREAD_BITS+:THREAD_BITS])*ROB_IDS
                      + int'(m_issue_rob[p*ROB_BITS+:ROB_BITS])] <= m_issue_dest_valid[p];
      end
    end
  end

  // Fill port transfer and claim
  fill_t offered;
  fill_t claimed;

  always_comb begin
    offered.valid = s_fill_valid && s_fill_ready;
    offered.dest = int'(s_fill_thread) < THREADS
        && load_dest_reg[int'(s_fill_thread)*ROB_IDS+int'(s_fill_rob)];
    offered.thread = s_fill_thread;
    offered.rob = s_fill_rob;
    offered.tag = s_fill_tag;
    offered.data = s_fill_data;
    claimed.valid = fill_claim_valid;
    claimed.dest = 1'b0;
    claimed.thread = fill_claim_thread;
    claimed.rob = fill_claim_rob;
    claimed.tag = fill_claim_tag;
    claimed.data = fill_claim_data;
  end

  function automatic logic same_fill(input fill_t a, input fill_t b);
    return a.valid && b.valid && a.thread == b.thread && a.rob == b.rob && a.tag == b.tag
        && a.data == b.data;
  endfunction

  // Fills held and not yet claimed, oldest first
  fill_t held_reg[HELD_MAX];
  fill_t held_next[HELD_MAX];
  fill_t claimed_fill;
  logic claim_oldest;
  logic claim_owed;
  logic held_overflow;

  always_comb begin
    fill_t kept[HELD_MAX+1];
    int kept_count;
    int first_live;
    int taken;

    // Find the oldest fill this cycle's flush leaves
    //
    // A claim is owed only while the oldest fill stays, because the rule for
    // the next one in the cycle that removes it is not fixed.
    first_live = -1;
    for (int i = HELD_MAX - 1; i >= 0; i--) begin
      if (held_reg[i].valid && !removed(held_reg[i].thread, held_reg[i].rob)) first_live = i;
    end
    claim_owed = held_reg[0].valid && !removed(held_reg[0].thread, held_reg[0].rob) &&
        !guard_fill_pause;

    // Accept a claim of the oldest fill, or of the oldest one the flush leaves
    taken = -1;
    if (same_fill(claimed, held_reg[0])) taken = 0;
    else if (first_live >= 0 && same_fill(claimed, held_reg[first_live])) taken = first_live;
    claim_oldest = taken >= 0;
    claimed_fill = (taken >= 0) ? held_reg[taken] : '0;

    // Keep the rest, then append the fill taken this cycle unless the flush drops it
    kept_count   = 0;
    for (int i = 0; i <= HELD_MAX; i++) kept[i] = '0;
    for (int i = 0; i < HELD_MAX; i++) begin
      if (held_reg[i].valid && i != taken && !removed(held_reg[i].thread, held_reg[i].rob)) begin
        kept[kept_count] = held_reg[i];
        kept_count++;
      end
    end
    if (offered.valid && !removed(offered.thread, offered.rob)) begin
      kept[kept_count] = offered;
      kept_count++;
    end

    held_overflow = kept_count > HELD_MAX;
    for (int i = 0; i < HELD_MAX; i++) held_next[i] = kept[i];
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int i = 0; i < HELD_MAX; i++) held_reg[i] <= '0;
    end else begin
      held_reg <= held_next;
    end
  end

  // Claimed fills on their way to the write, one stage per cycle
  fill_t delay_reg[FILL_OFFSET];
  fill_t due;
  logic  due_now;

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int i = 0; i < FILL_OFFSET; i++) delay_reg[i] <= '0;
    end else begin
      delay_reg[0] <= claimed_fill;
      if (removed(claimed_fill.thread, claimed_fill.rob)) delay_reg[0].valid <= 1'b0;
      for (int i = 1; i < FILL_OFFSET; i++) begin
        delay_reg[i] <= delay_reg[i-1];
        if (removed(delay_reg[i-1].thread, delay_reg[i-1].rob)) delay_reg[i].valid <= 1'b0;
      end
    end
  end

  assign due = delay_reg[FILL_OFFSET-1];
  assign due_now = due.valid && !removed(due.thread, due.rob);

  // Fill due last cycle, for its completion
  logic done_q;
  logic [THREAD_BITS-1:0] done_thread_q;
  logic [ROB_BITS-1:0] done_rob_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      done_q <= 1'b0;
    end else begin
      done_q <= due_now;
    end
    done_thread_q <= due.thread;
    done_rob_q <= due.rob;
  end

  // Fields of the fill lanes
  logic [TAG_BITS-1:0] fill_write_tag;
  logic [DATA_BITS-1:0] fill_write_data;
  logic [THREAD_BITS-1:0] fill_cmpl_thread;
  logic [ROB_BITS-1:0] fill_cmpl_rob;
  logic done_match;

  assign fill_write_tag = wr_tag[FILL_LANE_INDEX*TAG_BITS+:TAG_BITS];
  assign fill_write_data = wr_data[FILL_LANE_INDEX*DATA_BITS+:DATA_BITS];
  assign fill_cmpl_thread = m_cmpl_thread[FILL_LANE_INDEX*THREAD_BITS+:THREAD_BITS];
  assign fill_cmpl_rob = m_cmpl_rob[FILL_LANE_INDEX*ROB_BITS+:ROB_BITS];
  assign done_match = fill_cmpl_thread == done_thread_q && fill_cmpl_rob == done_rob_q;

  // Check the ready output around reset
  `PYR_ASSERT_RESET(fill_ready_in_reset, rst || rst_q1, !s_fill_ready)
  `PYR_ASSERT_RESET(fill_ready_after_reset, !rst && !rst_q1 && rst_q2, s_fill_ready)

  // Check the fill port and the fills held
  `PYR_ASSUME(env_fill_thread, s_fill_valid && s_fill_ready, int'(s_fill_thread) < THREADS)
  `PYR_ASSERT(fill_held_limit, 1'b1, !held_overflow)

  // Check that the oldest fill claims in every cycle the guard allows
  `PYR_ASSERT(fill_claim_oldest, fill_claim_valid, claim_oldest)
  `PYR_ASSERT(fill_claim_owed, claim_owed, fill_claim_valid)
  `PYR_ASSERT(fill_claim_paused, guard_fill_pause, !fill_claim_valid)

  // Check fill-lane writes and completions
  `PYR_ASSERT(fill_write_due, due_now && due.dest, wr_valid[FILL_LANE_INDEX])
  `PYR_ASSERT(fill_write_claimed, wr_valid[FILL_LANE_INDEX], due_now && due.dest)
  `PYR_ASSERT(fill_write_value, wr_valid[FILL_LANE_INDEX] && due_now,
              fill_write_tag == due.tag && fill_write_data == due.data)
  `PYR_ASSERT(fill_cmpl_due, m_cmpl_valid[FILL_LANE_INDEX] || done_q,
              m_cmpl_valid[FILL_LANE_INDEX] && done_q && done_match)

endmodule
