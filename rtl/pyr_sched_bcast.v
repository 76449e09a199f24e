// Broadcast lanes and readiness scoreboard

module pyr_sched_bcast #(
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

    // Micro-ops selected this cycle, one per port
    input wire [ISSUE_WIDTH-1:0] sel_valid,
    input wire [ISSUE_WIDTH-1:0] sel_now,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] sel_now_tag,
    input wire [ISSUE_WIDTH*pyr_load_ports(PORT_CLASSES)*4-1:0] sel_now_spec,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] sel_tag,
    input wire [ISSUE_WIDTH*pyr_load_ports(PORT_CLASSES)*4-1:0] sel_spec,
    input wire [ISSUE_WIDTH*pyr_load_ports(PORT_CLASSES)*4-1:0] sel_spec_self,
    input wire [ISSUE_WIDTH*3-1:0] sel_due,
    input wire [ISSUE_WIDTH-1:0] sel_late_set,
    input wire [ISSUE_WIDTH*pyr_index_bits(THREADS)-1:0] sel_thread,
    input wire [ISSUE_WIDTH*ROB_BITS-1:0] sel_rob,

    // Producers leaving the read stage
    input wire [ISSUE_WIDTH-1:0] pass_set,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] pass_tag,

    // Repair
    input wire [ISSUE_WIDTH*2-1:0] wake_withdraw,
    input wire [ISSUE_WIDTH*pyr_largest(LAT_ALU, LAT_MUL, LAT_LOAD)-1:0] bcast_cancel,
    input wire [pyr_load_ports(PORT_CLASSES)*4-1:0] spec_hit,
    input wire [pyr_load_ports(PORT_CLASSES)*4-1:0] spec_miss,

    // Fill broadcast
    input wire fill_bcast_valid,
    input wire [$clog2(PREGS)-1:0] fill_bcast_tag,
    input wire [pyr_index_bits(THREADS)-1:0] fill_bcast_thread,
    input wire [ROB_BITS-1:0] fill_bcast_rob,

    // Flush of the last cycle
    input wire last_flush_valid,
    input wire [pyr_index_bits(THREADS)-1:0] last_flush_thread,
    input wire [ROB_BITS-1:0] last_flush_rob,

    // Dispatch
    input wire [ISSUE_WIDTH-1:0] s_disp_valid,
    input wire [ISSUE_WIDTH-1:0] s_disp_src0_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] s_disp_src0_tag,
    input wire [ISSUE_WIDTH-1:0] s_disp_src0_ready,
    input wire [ISSUE_WIDTH-1:0] s_disp_src1_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] s_disp_src1_tag,
    input wire [ISSUE_WIDTH-1:0] s_disp_src1_ready,
    input wire [ISSUE_WIDTH-1:0] s_disp_dest_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] s_disp_dest_tag,
    input wire [ISSUE_WIDTH-1:0] disp_write,

    // Broadcasts of this cycle, lane ISSUE_WIDTH being the fill
    output wire [ISSUE_WIDTH:0] lane_valid,
    output wire [(ISSUE_WIDTH+1)*$clog2(PREGS)-1:0] lane_tag,
    output wire [(ISSUE_WIDTH+1)*pyr_load_ports(PORT_CLASSES)*4-1:0] lane_spec,

    // Source state for the entries written this cycle, operand 2k+s
    output wire [2*ISSUE_WIDTH-1:0] match_ready,
    output wire [2*ISSUE_WIDTH*pyr_load_ports(PORT_CLASSES)*4-1:0] match_spec,
    output wire [2*ISSUE_WIDTH*$clog2(ISSUE_WIDTH)-1:0] match_lane,
    output wire [2*ISSUE_WIDTH*2-1:0] match_age,

    // Late wakeups of the entries written last cycle
    output wire [2*ISSUE_WIDTH-1:0] catch_valid,
    output wire [2*ISSUE_WIDTH*pyr_load_ports(PORT_CLASSES)*4-1:0] catch_spec,
    output wire [2*ISSUE_WIDTH*$clog2(ISSUE_WIDTH)-1:0] catch_lane,
    output wire [2*ISSUE_WIDTH*2-1:0] catch_age
);

  `include "pyr_defs.vh"

  localparam DUE_BITS = 3;
  localparam PENDING = ISSUE_WIDTH * CANCEL_SLOTS;
  localparam RECENT = LANES * RECENT_AGES;
  localparam FLUSH_ITEMS = PENDING + RECENT + SPEC_BITS;
  localparam SETS = 2 * ISSUE_WIDTH + SPEC_BITS + 1;

  // A source caught a cycle late holds a record two cycles old
  localparam [WAKE_AGES-1:0] CATCH_AGE = (WAKE_AGES > 1) ? 2 : 0;

  // Pending broadcasts, slot d of port p due in d cycles
  reg [PENDING-1:0] pend_valid_reg;
  reg [PENDING*TAG_BITS-1:0] pend_tag_reg;
  reg [PENDING*SPEC_BITS-1:0] pend_spec_reg;
  reg [PENDING*SPEC_BITS-1:0] pend_self_reg;
  reg [PENDING-1:0] pend_set_reg;
  reg [PENDING*THREAD_BITS-1:0] pend_thread_reg;
  reg [PENDING*ROB_BITS-1:0] pend_rob_reg;

  // Recent broadcasts, age a of lane l at l*RECENT_AGES + a - 1
  reg [RECENT-1:0] recent_valid_reg;
  reg [RECENT*TAG_BITS-1:0] recent_tag_reg;
  reg [RECENT*SPEC_BITS-1:0] recent_spec_reg;
  reg [RECENT*THREAD_BITS-1:0] recent_thread_reg;
  reg [RECENT*ROB_BITS-1:0] recent_rob_reg;

  // Loads waiting for their resolution, one per speculation slot
  reg [SPEC_BITS-1:0] load_valid_reg;
  reg [SPEC_BITS*TAG_BITS-1:0] load_tag_reg;
  reg [SPEC_BITS*THREAD_BITS-1:0] load_thread_reg;
  reg [SPEC_BITS*ROB_BITS-1:0] load_rob_reg;

  // Remove records of micro-ops that the last cycle's flush removed. Records
  // made in the flush cycle itself can only wake younger micro-ops of the
  // flushed thread, which the same flush takes out of the queue.
  wire [FLUSH_ITEMS-1:0] removed;

  pyr_flush #(
      .THREADS(THREADS),
      .PREGS(PREGS),
      .BANKS(BANKS),
      .READ_PORTS(READ_PORTS),
      .WRITE_PORTS(WRITE_PORTS),
      .ISSUE_WIDTH(ISSUE_WIDTH),
      .DATA_BITS(DATA_BITS),
      .IQ_ENTRIES(IQ_ENTRIES),
      .IQ_THREAD_CAP(IQ_THREAD_CAP),
      .LAT_ALU(LAT_ALU),
      .LAT_MUL(LAT_MUL),
      .LAT_LOAD(LAT_LOAD),
      .BYPASS_SKIP(BYPASS_SKIP),
      .READ_SHARE(READ_SHARE),
      .PORT_CLASSES(PORT_CLASSES),
      .ROB_BITS(ROB_BITS),
      .OP_BITS(OP_BITS),
      .GUARD_KILLS(GUARD_KILLS),
      .GUARD_WAIT(GUARD_WAIT),
      .ITEMS(FLUSH_ITEMS)
  ) u_flush (
      .flush_valid(last_flush_valid),
      .flush_thread(last_flush_thread),
      .flush_rob(last_flush_rob),
      .item_thread({load_thread_reg, recent_thread_reg, pend_thread_reg}),
      .item_rob({load_rob_reg, recent_rob_reg, pend_rob_reg}),
      .item_flush(removed)
  );

  wire [PENDING-1:0] pend_removed = removed[PENDING-1:0];
  wire [RECENT-1:0] recent_removed = removed[PENDING+:RECENT];
  wire [SPEC_BITS-1:0] load_removed = removed[PENDING+RECENT+:SPEC_BITS];

  // Drop flushed, cancelled and missed pending broadcasts
  wire [PENDING-1:0] pend_hold = pend_valid_reg & ~pend_removed;
  wire [PENDING-1:0] pend_live;

  genvar n;
  generate
    for (n = 0; n < PENDING; n = n + 1) begin : g_pend_live
      assign pend_live[n] = pend_hold[n] & ~bcast_cancel[n]
          & ~|(pend_spec_reg[n*SPEC_BITS+:SPEC_BITS] & spec_miss);
    end
  endgenerate

  // Drive the lanes. A held pending broadcast and a one-cycle micro-op selected
  // this cycle never meet on one port, so the registered record steers the
  // lane mux and the select-cycle tag and load bits, zero unless a broadcast
  // is selected, are ORed in.
  wire [LANES-1:0] lane_valid_all;
  wire [LANES*TAG_BITS-1:0] lane_tag_all;
  wire [LANES*SPEC_BITS-1:0] lane_spec_all;
  wire [LANES*THREAD_BITS-1:0] lane_thread;
  wire [LANES*ROB_BITS-1:0] lane_rob;

  genvar p;
  generate
    for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin : g_lane
      localparam HEAD = p * CANCEL_SLOTS;

      wire pending = pend_hold[HEAD];
      wire [TAG_BITS-1:0] held_tag = {TAG_BITS{pending}} & pend_tag_reg[HEAD*TAG_BITS+:TAG_BITS];
      wire [SPEC_BITS-1:0] held_spec = {SPEC_BITS{pending}}
          & (pend_spec_reg[HEAD*SPEC_BITS+:SPEC_BITS] | pend_self_reg[HEAD*SPEC_BITS+:SPEC_BITS])
          & ~spec_hit;

      assign lane_valid_all[p] = pend_live[HEAD] | sel_now[p];
      assign lane_tag_all[p*TAG_BITS+:TAG_BITS] = held_tag | sel_now_tag[p*TAG_BITS+:TAG_BITS];
      assign lane_spec_all[p*SPEC_BITS+:SPEC_BITS] =
          held_spec | sel_now_spec[p*SPEC_BITS+:SPEC_BITS];
      assign lane_thread[p*THREAD_BITS+:THREAD_BITS] = pending
          ? pend_thread_reg[HEAD*THREAD_BITS+:THREAD_BITS] : sel_thread[p*THREAD_BITS+:THREAD_BITS];
      assign lane_rob[p*ROB_BITS+:ROB_BITS] = pending ? pend_rob_reg[HEAD*ROB_BITS+:ROB_BITS]
          : sel_rob[p*ROB_BITS+:ROB_BITS];
    end
  endgenerate

  assign lane_valid_all[FILL_LANE] = fill_bcast_valid;
  assign lane_tag_all[FILL_LANE*TAG_BITS+:TAG_BITS] = fill_bcast_tag;
  assign lane_spec_all[FILL_LANE*SPEC_BITS+:SPEC_BITS] = {SPEC_BITS{1'b0}};
  assign lane_thread[FILL_LANE*THREAD_BITS+:THREAD_BITS] = fill_bcast_thread;
  assign lane_rob[FILL_LANE*ROB_BITS+:ROB_BITS] = fill_bcast_rob;

  assign lane_valid = lane_valid_all;
  assign lane_tag = lane_tag_all;
  assign lane_spec = lane_spec_all;

  // Shift pending broadcasts and add the new ones
  wire [PENDING-1:0] pend_valid_next;
  wire [PENDING*TAG_BITS-1:0] pend_tag_next;
  wire [PENDING*SPEC_BITS-1:0] pend_spec_next;
  wire [PENDING*SPEC_BITS-1:0] pend_self_next;
  wire [PENDING-1:0] pend_set_next;
  wire [PENDING*THREAD_BITS-1:0] pend_thread_next;
  wire [PENDING*ROB_BITS-1:0] pend_rob_next;

  genvar d;
  generate
    for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin : g_pend_port
      for (d = 0; d < CANCEL_SLOTS; d = d + 1) begin : g_slot
        localparam SLOT = p * CANCEL_SLOTS + d;
        localparam [DUE_BITS-1:0] DUE = d + 1;

        wire add = sel_valid[p] & (sel_due[p*DUE_BITS+:DUE_BITS] == DUE);

        if (d + 1 < CANCEL_SLOTS) begin : g_shift
          localparam NEXT = SLOT + 1;

          wire [THREAD_BITS-1:0] next_thread = pend_thread_reg[NEXT*THREAD_BITS+:THREAD_BITS];

          assign pend_valid_next[SLOT] = add | pend_live[NEXT];
          assign pend_tag_next[SLOT*TAG_BITS+:TAG_BITS] = add ? sel_tag[p*TAG_BITS+:TAG_BITS]
              : pend_tag_reg[NEXT*TAG_BITS+:TAG_BITS];
          assign pend_spec_next[SLOT*SPEC_BITS+:SPEC_BITS] = add ? sel_spec[p*SPEC_BITS+:SPEC_BITS]
              : (pend_spec_reg[NEXT*SPEC_BITS+:SPEC_BITS] & ~spec_hit);
          assign pend_self_next[SLOT*SPEC_BITS+:SPEC_BITS] = add
              ? sel_spec_self[p*SPEC_BITS+:SPEC_BITS] : pend_self_reg[NEXT*SPEC_BITS+:SPEC_BITS];
          assign pend_set_next[SLOT] = add ? sel_late_set[p] : pend_set_reg[NEXT];
          assign pend_thread_next[SLOT*THREAD_BITS+:THREAD_BITS] =
              add ? sel_thread[p*THREAD_BITS+:THREAD_BITS] : next_thread;
          assign pend_rob_next[SLOT*ROB_BITS+:ROB_BITS] = add ? sel_rob[p*ROB_BITS+:ROB_BITS]
              : pend_rob_reg[NEXT*ROB_BITS+:ROB_BITS];
        end else begin : g_last
          assign pend_valid_next[SLOT] = add;
          assign pend_tag_next[SLOT*TAG_BITS+:TAG_BITS] = sel_tag[p*TAG_BITS+:TAG_BITS];
          assign pend_spec_next[SLOT*SPEC_BITS+:SPEC_BITS] = sel_spec[p*SPEC_BITS+:SPEC_BITS];
          assign pend_self_next[SLOT*SPEC_BITS+:SPEC_BITS] = sel_spec_self[p*SPEC_BITS+:SPEC_BITS];
          assign pend_set_next[SLOT] = sel_late_set[p];
          assign pend_thread_next[SLOT*THREAD_BITS+:THREAD_BITS] =
              sel_thread[p*THREAD_BITS+:THREAD_BITS];
          assign pend_rob_next[SLOT*ROB_BITS+:ROB_BITS] = sel_rob[p*ROB_BITS+:ROB_BITS];
        end
      end
    end
  endgenerate

  // Mask recent broadcasts by this cycle's withdrawals, misses and the last flush
  wire [RECENT-1:0] recent_live;

  // Age the recent broadcasts and record this cycle's
  wire [RECENT-1:0] recent_valid_next;
  wire [RECENT*TAG_BITS-1:0] recent_tag_next;
  wire [RECENT*SPEC_BITS-1:0] recent_spec_next;
  wire [RECENT*THREAD_BITS-1:0] recent_thread_next;
  wire [RECENT*ROB_BITS-1:0] recent_rob_next;

  genvar l;
  genvar a;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_recent_lane
      for (a = 0; a < RECENT_AGES; a = a + 1) begin : g_age
        localparam SLOT = l * RECENT_AGES + a;

        wire withdrawn;

        if (l < ISSUE_WIDTH && a < WAKE_AGES) begin : g_withdraw
          assign withdrawn = wake_withdraw[l*WAKE_AGES+a];
        end else begin : g_keep
          assign withdrawn = 1'b0;
        end

        assign recent_live[SLOT] = recent_valid_reg[SLOT] & ~recent_removed[SLOT] & ~withdrawn
            & ~|(recent_spec_reg[SLOT*SPEC_BITS+:SPEC_BITS] & spec_miss);

        if (a == 0) begin : g_new
          assign recent_valid_next[SLOT] = lane_valid_all[l]
              & ~|(lane_spec_all[l*SPEC_BITS+:SPEC_BITS] & spec_miss);
          assign recent_tag_next[SLOT*TAG_BITS+:TAG_BITS] = lane_tag_all[l*TAG_BITS+:TAG_BITS];
          assign recent_spec_next[SLOT*SPEC_BITS+:SPEC_BITS] =
              lane_spec_all[l*SPEC_BITS+:SPEC_BITS] & ~spec_hit;
          assign recent_thread_next[SLOT*THREAD_BITS+:THREAD_BITS] =
              lane_thread[l*THREAD_BITS+:THREAD_BITS];
          assign recent_rob_next[SLOT*ROB_BITS+:ROB_BITS] = lane_rob[l*ROB_BITS+:ROB_BITS];
        end else begin : g_older
          localparam PREVIOUS = SLOT - 1;

          assign recent_valid_next[SLOT] = recent_live[PREVIOUS];
          assign recent_tag_next[SLOT*TAG_BITS+:TAG_BITS] =
              recent_tag_reg[PREVIOUS*TAG_BITS+:TAG_BITS];
          assign recent_spec_next[SLOT*SPEC_BITS+:SPEC_BITS] =
              recent_spec_reg[PREVIOUS*SPEC_BITS+:SPEC_BITS] & ~spec_hit;
          assign recent_thread_next[SLOT*THREAD_BITS+:THREAD_BITS] =
              recent_thread_reg[PREVIOUS*THREAD_BITS+:THREAD_BITS];
          assign recent_rob_next[SLOT*ROB_BITS+:ROB_BITS] =
              recent_rob_reg[PREVIOUS*ROB_BITS+:ROB_BITS];
        end
      end
    end
  endgenerate

  // Record each load broadcast under its speculation slot, which only the
  // pending broadcasts of one load port can set
  wire [SPEC_BITS-1:0] load_set;
  wire [SPEC_BITS-1:0] load_valid_next;
  wire [SPEC_BITS*TAG_BITS-1:0] load_tag_next;
  wire [SPEC_BITS*THREAD_BITS-1:0] load_thread_next;
  wire [SPEC_BITS*ROB_BITS-1:0] load_rob_next;

  genvar b;
  generate
    for (b = 0; b < SPEC_BITS; b = b + 1) begin : g_load
      wire [ISSUE_WIDTH-1:0] set_by;
      wire [ISSUE_WIDTH*TAG_BITS-1:0] set_tag;
      wire [ISSUE_WIDTH*THREAD_BITS-1:0] set_thread;
      wire [ISSUE_WIDTH*ROB_BITS-1:0] set_rob;

      for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin : g_port
        localparam HEAD = p * CANCEL_SLOTS;

        assign set_by[p] = pend_live[HEAD] & pend_self_reg[HEAD*SPEC_BITS+b];
        assign set_tag[p*TAG_BITS+:TAG_BITS] =
            {TAG_BITS{set_by[p]}} & pend_tag_reg[HEAD*TAG_BITS+:TAG_BITS];
        assign set_thread[p*THREAD_BITS+:THREAD_BITS] =
            {THREAD_BITS{set_by[p]}} & pend_thread_reg[HEAD*THREAD_BITS+:THREAD_BITS];
        assign set_rob[p*ROB_BITS+:ROB_BITS] =
            {ROB_BITS{set_by[p]}} & pend_rob_reg[HEAD*ROB_BITS+:ROB_BITS];
      end

      assign load_set[b] = |set_by;
      assign load_valid_next[b] = load_set[b]
          | (load_valid_reg[b] & ~load_removed[b] & ~spec_hit[b] & ~spec_miss[b]);
      wire [TAG_BITS-1:0] new_tag = or_tags(set_tag);
      wire [THREAD_BITS-1:0] new_thread = or_threads(set_thread);
      wire [ROB_BITS-1:0] new_rob = or_robs(set_rob);

      assign load_tag_next[b*TAG_BITS+:TAG_BITS] =
          load_set[b] ? new_tag : load_tag_reg[b*TAG_BITS+:TAG_BITS];
      assign load_thread_next[b*THREAD_BITS+:THREAD_BITS] =
          load_set[b] ? new_thread : load_thread_reg[b*THREAD_BITS+:THREAD_BITS];
      assign load_rob_next[b*ROB_BITS+:ROB_BITS] =
          load_set[b] ? new_rob : load_rob_reg[b*ROB_BITS+:ROB_BITS];
    end
  endgenerate

  // OR the fields of all ports
  function [TAG_BITS-1:0] or_tags;
    input [ISSUE_WIDTH*TAG_BITS-1:0] fields;
    integer f;
    begin
      or_tags = {TAG_BITS{1'b0}};
      for (f = 0; f < ISSUE_WIDTH; f = f + 1) begin
        or_tags = or_tags | fields[f*TAG_BITS+:TAG_BITS];
      end
    end
  endfunction

  function [THREAD_BITS-1:0] or_threads;
    input [ISSUE_WIDTH*THREAD_BITS-1:0] fields;
    integer f;
    begin
      or_threads = {THREAD_BITS{1'b0}};
      for (f = 0; f < ISSUE_WIDTH; f = f + 1) begin
        or_threads = or_threads | fields[f*THREAD_BITS+:THREAD_BITS];
      end
    end
  endfunction

  function [ROB_BITS-1:0] or_robs;
    input [ISSUE_WIDTH*ROB_BITS-1:0] fields;
    integer f;
    begin
      or_robs = {ROB_BITS{1'b0}};
      for (f = 0; f < ISSUE_WIDTH; f = f + 1) begin
        or_robs = or_robs | fields[f*ROB_BITS+:ROB_BITS];
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      pend_valid_reg   <= {PENDING{1'b0}};
      recent_valid_reg <= {RECENT{1'b0}};
      load_valid_reg   <= {SPEC_BITS{1'b0}};
    end else begin
      pend_valid_reg   <= pend_valid_next;
      recent_valid_reg <= recent_valid_next;
      load_valid_reg   <= load_valid_next;
    end
  end

  always @(posedge clk) begin
    pend_tag_reg <= pend_tag_next;
    pend_spec_reg <= pend_spec_next;
    pend_self_reg <= pend_self_next;
    pend_set_reg <= pend_set_next;
    pend_thread_reg <= pend_thread_next;
    pend_rob_reg <= pend_rob_next;
    recent_tag_reg <= recent_tag_next;
    recent_spec_reg <= recent_spec_next;
    recent_thread_reg <= recent_thread_next;
    recent_rob_reg <= recent_rob_next;
    load_tag_reg <= load_tag_next;
    load_thread_reg <= load_thread_next;
    load_rob_reg <= load_rob_next;
  end

  // Collect the tags that set the scoreboard: producers leaving the read
  // stage, late producers broadcasting, load hits and the fill
  wire [ISSUE_WIDTH-1:0] late_set;
  wire [ISSUE_WIDTH*TAG_BITS-1:0] late_tag;

  generate
    for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin : g_late
      localparam HEAD = p * CANCEL_SLOTS;

      assign late_set[p] = pend_live[HEAD] & pend_set_reg[HEAD];
      assign late_tag[p*TAG_BITS+:TAG_BITS] = pend_tag_reg[HEAD*TAG_BITS+:TAG_BITS];
    end
  endgenerate

  wire [SETS-1:0] set_valid = {
    fill_bcast_valid, load_valid_reg & ~load_removed & spec_hit, late_set, pass_set
  };
  wire [SETS*TAG_BITS-1:0] set_tag = {fill_bcast_tag, load_tag_reg, late_tag, pass_tag};
  wire [ISSUE_WIDTH-1:0] clear_valid = disp_write & s_disp_dest_valid;

  // Set and clear each scoreboard bit. A dispatch clear wins because a set
  // for the same tag can only come from its previous, finished producer.
  wire [PREGS-1:0] written;

  genvar r;
  genvar q;
  generate
    for (r = 0; r < PREGS; r = r + 1) begin : g_tag
      localparam [TAG_BITS-1:0] TAG = r;

      wire [SETS-1:0] set_hit;
      wire [ISSUE_WIDTH-1:0] clear_hit;
      reg written_reg;

      for (q = 0; q < SETS; q = q + 1) begin : g_set
        assign set_hit[q] = set_valid[q] & (set_tag[q*TAG_BITS+:TAG_BITS] == TAG);
      end

      for (q = 0; q < ISSUE_WIDTH; q = q + 1) begin : g_clear
        assign clear_hit[q] = clear_valid[q] & (s_disp_dest_tag[q*TAG_BITS+:TAG_BITS] == TAG);
      end

      always @(posedge clk) begin
        if (rst) begin
          written_reg <= 1'b1;
        end else begin
          written_reg <= (written_reg | (|set_hit)) & ~|clear_hit;
        end
      end

      assign written[r] = written_reg;
    end
  endgenerate

  // Match each dispatched source
  wire [2*ISSUE_WIDTH-1:0] src_valid_all;
  wire [2*ISSUE_WIDTH*TAG_BITS-1:0] src_tag_all;
  wire [2*ISSUE_WIDTH-1:0] src_ready_all;

  genvar k;
  genvar s;
  generate
    for (k = 0; k < ISSUE_WIDTH; k = k + 1) begin : g_interleave
      assign src_valid_all[2*k] = s_disp_src0_valid[k];
      assign src_valid_all[2*k+1] = s_disp_src1_valid[k];
      assign src_tag_all[2*k*TAG_BITS+:TAG_BITS] = s_disp_src0_tag[k*TAG_BITS+:TAG_BITS];
      assign src_tag_all[(2*k+1)*TAG_BITS+:TAG_BITS] = s_disp_src1_tag[k*TAG_BITS+:TAG_BITS];
      assign src_ready_all[2*k] = s_disp_src0_ready[k];
      assign src_ready_all[2*k+1] = s_disp_src1_ready[k];
    end
  endgenerate

  reg [2*ISSUE_WIDTH-1:0] wait_reg;
  reg [2*ISSUE_WIDTH*TAG_BITS-1:0] wait_tag_reg;

  generate
    for (k = 0; k < ISSUE_WIDTH; k = k + 1) begin : g_slot
      for (s = 0; s < 2; s = s + 1) begin : g_src
        localparam OPERAND = 2 * k + s;

        wire [TAG_BITS-1:0] tag = src_tag_all[OPERAND*TAG_BITS+:TAG_BITS];

        // Find the source among the lower slots' destinations
        wire [ISSUE_WIDTH-1:0] lower_hit;

        for (q = 0; q < ISSUE_WIDTH; q = q + 1) begin : g_lower
          localparam BELOW = (q < k);

          assign lower_hit[q] = BELOW & s_disp_valid[q] & s_disp_dest_valid[q]
              & (s_disp_dest_tag[q*TAG_BITS+:TAG_BITS] == tag);
        end

        wire in_group = |lower_hit;

        // Find it among the recent broadcasts
        wire [RECENT-1:0] hit;
        wire [RECENT*SPEC_BITS-1:0] hit_spec;
        wire [ISSUE_WIDTH*PORT_BITS-1:0] hit_lane;
        wire [ISSUE_WIDTH-1:0] hit_young;

        for (q = 0; q < RECENT; q = q + 1) begin : g_recent
          assign hit[q] = recent_live[q] & (recent_tag_reg[q*TAG_BITS+:TAG_BITS] == tag);
          assign hit_spec[q*SPEC_BITS+:SPEC_BITS] =
              {SPEC_BITS{hit[q]}} & recent_spec_reg[q*SPEC_BITS+:SPEC_BITS];
        end

        // Only a broadcast one cycle old can still be withdrawn after dispatch
        for (q = 0; q < ISSUE_WIDTH; q = q + 1) begin : g_young
          localparam [PORT_BITS-1:0] LANE_INDEX = q;

          assign hit_young[q] = (WAKE_AGES > 1) & hit[q*RECENT_AGES];
          assign hit_lane[q*PORT_BITS+:PORT_BITS] = {PORT_BITS{hit_young[q]}} & LANE_INDEX;
        end

        wire [SPEC_BITS-1:0] spec = or_recent_spec(hit_spec) & ~spec_hit;
        wire [PORT_BITS-1:0] lane = or_lanes(hit_lane);
        wire [WAKE_AGES-1:0] age = {(|hit_young), {(WAKE_AGES - 1) {1'b0}}};

        wire settled = src_ready_all[OPERAND] | written[tag];
        wire ready = ~src_valid_all[OPERAND] | (~in_group & (settled | (|hit)));
        wire use_match = src_valid_all[OPERAND] & ~in_group & ~settled;

        assign match_ready[OPERAND] = ready;
        assign match_spec[OPERAND*SPEC_BITS+:SPEC_BITS] = {SPEC_BITS{use_match}} & spec;
        assign match_lane[OPERAND*PORT_BITS+:PORT_BITS] = {PORT_BITS{use_match}} & lane;
        assign match_age[OPERAND*WAKE_AGES+:WAKE_AGES] = {WAKE_AGES{use_match}} & age;

        // Remember unready sources to catch this cycle's broadcasts next cycle
        always @(posedge clk) begin
          if (rst) begin
            wait_reg[OPERAND] <= 1'b0;
          end else begin
            wait_reg[OPERAND] <= disp_write[k] & ~ready & ~in_group;
          end
        end

        always @(posedge clk) begin
          wait_tag_reg[OPERAND*TAG_BITS+:TAG_BITS] <= tag;
        end

        // Catch from the newest recent broadcasts
        wire [LANES-1:0] caught;
        wire [LANES*SPEC_BITS-1:0] caught_spec;
        wire [ISSUE_WIDTH*PORT_BITS-1:0] caught_lane;

        for (q = 0; q < LANES; q = q + 1) begin : g_catch
          localparam NEWEST = q * RECENT_AGES;

          assign caught[q] = recent_live[NEWEST] & (recent_tag_reg[NEWEST*TAG_BITS+:TAG_BITS]
              == wait_tag_reg[OPERAND*TAG_BITS+:TAG_BITS]);
          assign caught_spec[q*SPEC_BITS+:SPEC_BITS] =
              {SPEC_BITS{caught[q]}} & recent_spec_reg[NEWEST*SPEC_BITS+:SPEC_BITS];

          if (q < ISSUE_WIDTH) begin : g_port
            localparam [PORT_BITS-1:0] LANE_INDEX = q;

            assign caught_lane[q*PORT_BITS+:PORT_BITS] = {PORT_BITS{caught[q]}} & LANE_INDEX;
          end
        end

        wire [SPEC_BITS-1:0] caught_bits = or_recent_spec(
            {{(RECENT - LANES) * SPEC_BITS{1'b0}}, caught_spec}
        );

        assign catch_valid[OPERAND] = wait_reg[OPERAND] & (|caught);
        assign catch_spec[OPERAND*SPEC_BITS+:SPEC_BITS] = caught_bits & ~spec_hit;
        assign catch_lane[OPERAND*PORT_BITS+:PORT_BITS] = or_lanes(caught_lane);
        assign catch_age[OPERAND*WAKE_AGES+:WAKE_AGES] =
            (|caught[ISSUE_WIDTH-1:0]) ? CATCH_AGE : {WAKE_AGES{1'b0}};
      end
    end
  endgenerate

  // OR the speculation bits of all recent broadcasts and the lane numbers of all ports
  function [SPEC_BITS-1:0] or_recent_spec;
    input [RECENT*SPEC_BITS-1:0] fields;
    integer f;
    begin
      or_recent_spec = {SPEC_BITS{1'b0}};
      for (f = 0; f < RECENT; f = f + 1) begin
        or_recent_spec = or_recent_spec | fields[f*SPEC_BITS+:SPEC_BITS];
      end
    end
  endfunction

  function [PORT_BITS-1:0] or_lanes;
    input [ISSUE_WIDTH*PORT_BITS-1:0] fields;
    integer f;
    begin
      or_lanes = {PORT_BITS{1'b0}};
      for (f = 0; f < ISSUE_WIDTH; f = f + 1) begin
        or_lanes = or_lanes | fields[f*PORT_BITS+:PORT_BITS];
      end
    end
  endfunction

endmodule
