// Wakeup and select

module pyr_sched #(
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

    // Dispatch
    input wire [ISSUE_WIDTH-1:0] s_disp_valid,
    input wire [ISSUE_WIDTH*pyr_index_bits(THREADS)-1:0] s_disp_thread,
    input wire [ISSUE_WIDTH*2-1:0] s_disp_class,
    input wire [ISSUE_WIDTH-1:0] s_disp_src0_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] s_disp_src0_tag,
    input wire [ISSUE_WIDTH-1:0] s_disp_src0_ready,
    input wire [ISSUE_WIDTH-1:0] s_disp_src1_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] s_disp_src1_tag,
    input wire [ISSUE_WIDTH-1:0] s_disp_src1_ready,
    input wire [ISSUE_WIDTH-1:0] s_disp_dest_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] s_disp_dest_tag,

    // Flush
    input wire s_flush_valid,
    input wire [pyr_index_bits(THREADS)-1:0] s_flush_thread,
    input wire [ROB_BITS-1:0] s_flush_rob,

    // Queue entries from pyr_iq
    input wire [ISSUE_WIDTH-1:0] disp_write,
    input wire [ISSUE_WIDTH*$clog2(IQ_ENTRIES)-1:0] disp_entry,
    input wire [IQ_ENTRIES-1:0] entry_valid,
    input wire [IQ_ENTRIES-1:0] entry_waiting,
    input wire [IQ_ENTRIES-1:0] entry_flush,
    input wire [IQ_ENTRIES*pyr_index_bits(THREADS)-1:0] entry_thread,
    input wire [IQ_ENTRIES*ROB_BITS-1:0] entry_rob,
    input wire [IQ_ENTRIES*OP_BITS-1:0] entry_opcode,
    input wire [IQ_ENTRIES*2-1:0] entry_class,
    input wire [IQ_ENTRIES-1:0] entry_src0_valid,
    input wire [IQ_ENTRIES*$clog2(PREGS)-1:0] entry_src0_tag,
    input wire [IQ_ENTRIES-1:0] entry_src1_valid,
    input wire [IQ_ENTRIES*$clog2(PREGS)-1:0] entry_src1_tag,
    input wire [IQ_ENTRIES-1:0] entry_dest_valid,
    input wire [IQ_ENTRIES*$clog2(PREGS)-1:0] entry_dest_tag,
    input wire [IQ_ENTRIES*$clog2(ISSUE_WIDTH)-1:0] entry_port,
    input wire [IQ_ENTRIES-1:0] entry_two_beat,
    input wire [ISSUE_WIDTH*$clog2(IQ_ENTRIES+1)-1:0] port_count,

    // Binding and select to pyr_iq
    output wire [ISSUE_WIDTH*$clog2(ISSUE_WIDTH)-1:0] disp_port,
    output wire [ISSUE_WIDTH-1:0] disp_two_beat,
    output wire [IQ_ENTRIES-1:0] sel_grant,

    // Speculation bits of the selection to pyr_repair
    output wire [ISSUE_WIDTH*pyr_load_ports(PORT_CLASSES)*4-1:0] sel_spec,

    // Issue group
    output wire [ISSUE_WIDTH-1:0] ar_valid,
    output wire [ISSUE_WIDTH*$clog2(IQ_ENTRIES)-1:0] ar_entry,
    output wire [ISSUE_WIDTH*pyr_index_bits(THREADS)-1:0] ar_thread,
    output wire [ISSUE_WIDTH*ROB_BITS-1:0] ar_rob,
    output wire [ISSUE_WIDTH*OP_BITS-1:0] ar_opcode,
    output wire [ISSUE_WIDTH*2-1:0] ar_class,
    output wire [ISSUE_WIDTH-1:0] ar_src0_valid,
    output wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] ar_src0_tag,
    output wire [ISSUE_WIDTH-1:0] ar_src1_valid,
    output wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] ar_src1_tag,
    output wire [ISSUE_WIDTH-1:0] ar_dest_valid,
    output wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] ar_dest_tag,
    output wire [ISSUE_WIDTH-1:0] ar_two_beat,
    output wire [ISSUE_WIDTH*pyr_load_ports(PORT_CLASSES)*4-1:0] ar_spec,
    output wire [ISSUE_WIDTH*pyr_load_ports(PORT_CLASSES)*4-1:0] ar_spec_self,
    output wire [ISSUE_WIDTH*ISSUE_WIDTH-1:0] ar_older,
    output wire [ISSUE_WIDTH-1:0] ar_dropped,

    // Read stage
    input wire [ISSUE_WIDTH*$clog2(IQ_ENTRIES)-1:0] rd_entry,

    // Repair
    input wire [ISSUE_WIDTH-1:0] ar_kill,
    input wire [ISSUE_WIDTH-1:0] rd_kill,
    input wire [ISSUE_WIDTH-1:0] rd_pass,
    input wire [ISSUE_WIDTH*2-1:0] wake_withdraw,
    input wire [ISSUE_WIDTH*pyr_largest(LAT_ALU, LAT_MUL, LAT_LOAD)-1:0] bcast_cancel,
    input wire [pyr_load_ports(PORT_CLASSES)*4-1:0] spec_hit,
    input wire [pyr_load_ports(PORT_CLASSES)*4-1:0] spec_miss,

    // Fill broadcast
    input wire fill_bcast_valid,
    input wire [$clog2(PREGS)-1:0] fill_bcast_tag,
    input wire [pyr_index_bits(THREADS)-1:0] fill_bcast_thread,
    input wire [ROB_BITS-1:0] fill_bcast_rob,

    // Progress guard
    output wire guard_fill_pause,
    output wire guard_active,
    output wire [THREADS-1:0] guard_watch_valid,
    output wire [THREADS*$clog2(IQ_ENTRIES)-1:0] guard_watch_entry,

    // Events
    output wire [$clog2(ISSUE_WIDTH+1)-1:0] perf_selected,
    output wire perf_guard
);

  `include "pyr_defs.vh"

  localparam DUE_BITS = 3;
  localparam PHASE_BITS = $clog2(SPEC_DEPTH);
  localparam BUSY_BITS = LAT_MAX + 1;
  localparam ITEMS = 2 * IQ_ENTRIES;

  localparam [DUE_BITS-1:0] DUE_ALU = LAT_ALU[DUE_BITS-1:0] - 1'b1;
  localparam [DUE_BITS-1:0] DUE_MUL = LAT_MUL[DUE_BITS-1:0] - 1'b1;
  localparam [DUE_BITS-1:0] DUE_LOAD = LAT_LOAD[DUE_BITS-1:0] - 1'b1;
  localparam [BUSY_BITS-1:0] BUSY_FIRST = 1;

  // Fields of the selected micro-op, in the order they are packed
  localparam PICK_THREAD = 0;
  localparam PICK_ROB = PICK_THREAD + THREAD_BITS;
  localparam PICK_OPCODE = PICK_ROB + ROB_BITS;
  localparam PICK_CLASS = PICK_OPCODE + OP_BITS;
  localparam PICK_SRC0_VALID = PICK_CLASS + CLASS_BITS;
  localparam PICK_SRC0_TAG = PICK_SRC0_VALID + 1;
  localparam PICK_SRC1_VALID = PICK_SRC0_TAG + TAG_BITS;
  localparam PICK_SRC1_TAG = PICK_SRC1_VALID + 1;
  localparam PICK_DEST_VALID = PICK_SRC1_TAG + TAG_BITS;
  localparam PICK_DEST_TAG = PICK_DEST_VALID + 1;
  localparam PICK_TWO_BEAT = PICK_DEST_TAG + TAG_BITS;
  localparam PICK_SPEC = PICK_TWO_BEAT + 1;
  localparam PICK_ENTRY = PICK_SPEC + SPEC_BITS;
  localparam PICK_DUE = PICK_ENTRY + ENTRY_BITS;
  localparam PICK_FLUSH = PICK_DUE + DUE_BITS;
  localparam PICK_BITS = PICK_FLUSH + 1;

  // Cycles from select to broadcast
  function [DUE_BITS-1:0] due_of;
    input [CLASS_BITS-1:0] class_code;
    input two_beat;
    begin
      case (class_code)
        CLASS_MUL: due_of = DUE_MUL;
        CLASS_LOAD: due_of = DUE_LOAD;
        default: due_of = DUE_ALU;
      endcase
      due_of = due_of + {{(DUE_BITS - 1) {1'b0}}, two_beat};
    end
  endfunction

  // A producer of latency 4 or more sets the scoreboard at its broadcast
  function late_set_of;
    input [CLASS_BITS-1:0] class_code;
    begin
      late_set_of = (class_code != CLASS_LOAD) && (pyr_latency(class_code) > 3);
    end
  endfunction

  genvar e;
  genvar k;
  genvar p;
  genvar b;

  // Bind each slot to the least loaded port of its class
  wire [ISSUE_WIDTH*PORT_BITS-1:0] bound_port;

  pyr_sched_bind #(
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
      .GUARD_WAIT(GUARD_WAIT)
  ) u_bind (
      .s_disp_valid(s_disp_valid),
      .s_disp_class(s_disp_class),
      .s_disp_src0_valid(s_disp_src0_valid),
      .s_disp_src0_tag(s_disp_src0_tag),
      .s_disp_src1_valid(s_disp_src1_valid),
      .s_disp_src1_tag(s_disp_src1_tag),
      .port_count(port_count),
      .disp_port(bound_port),
      .disp_two_beat(disp_two_beat)
  );

  assign disp_port = bound_port;

  // Decode the entries written this cycle and in the last cycle
  reg  [ISSUE_WIDTH*ENTRY_BITS-1:0] fresh_entry_reg;
  wire [ISSUE_WIDTH*IQ_ENTRIES-1:0] disp_onehot;
  wire [ISSUE_WIDTH*IQ_ENTRIES-1:0] fresh_onehot;

  always @(posedge clk) begin
    fresh_entry_reg <= disp_entry;
  end

  generate
    for (k = 0; k < ISSUE_WIDTH; k = k + 1) begin : g_disp_slot
      for (e = 0; e < IQ_ENTRIES; e = e + 1) begin : g_entry
        localparam [ENTRY_BITS-1:0] ENTRY = e;

        assign disp_onehot[k*IQ_ENTRIES+e] = disp_write[k]
            & (disp_entry[k*ENTRY_BITS+:ENTRY_BITS] == ENTRY);
        assign fresh_onehot[k*IQ_ENTRIES+e] = (fresh_entry_reg[k*ENTRY_BITS+:ENTRY_BITS] == ENTRY);
      end
    end
  endgenerate

  // Keep the flush for one cycle. Wakeup, request and select never see the
  // flush of their own cycle, which the repair applies to the issue group a
  // cycle later.
  reg last_flush_valid_reg;
  reg [THREAD_BITS-1:0] last_flush_thread_reg;
  reg [ROB_BITS-1:0] last_flush_rob_reg;

  always @(posedge clk) begin
    if (rst) begin
      last_flush_valid_reg <= 1'b0;
    end else begin
      last_flush_valid_reg <= s_flush_valid;
    end
  end

  always @(posedge clk) begin
    last_flush_thread_reg <= s_flush_thread;
    last_flush_rob_reg <= s_flush_rob;
  end

  // Broadcast lanes, dispatch match and scoreboard
  wire [ISSUE_WIDTH-1:0] sel_any;
  wire [ISSUE_WIDTH-1:0] sel_valid;
  wire [ISSUE_WIDTH-1:0] sel_now;
  wire [ISSUE_WIDTH*TAG_BITS-1:0] sel_now_tag;
  wire [ISSUE_WIDTH*SPEC_BITS-1:0] sel_now_spec;
  wire [ISSUE_WIDTH*TAG_BITS-1:0] sel_tag;
  wire [ISSUE_WIDTH*SPEC_BITS-1:0] sel_spec_self;
  wire [ISSUE_WIDTH*DUE_BITS-1:0] sel_due;
  wire [ISSUE_WIDTH-1:0] sel_late_set;
  wire [ISSUE_WIDTH*THREAD_BITS-1:0] sel_thread;
  wire [ISSUE_WIDTH*ROB_BITS-1:0] sel_rob;
  wire [ISSUE_WIDTH-1:0] pass_set;
  wire [ISSUE_WIDTH*TAG_BITS-1:0] pass_tag;
  wire [LANES-1:0] lane_valid;
  wire [LANES*TAG_BITS-1:0] lane_tag;
  wire [LANES*SPEC_BITS-1:0] lane_spec;
  wire [OPERANDS-1:0] match_ready;
  wire [OPERANDS*SPEC_BITS-1:0] match_spec;
  wire [OPERANDS*PORT_BITS-1:0] match_lane;
  wire [OPERANDS*WAKE_AGES-1:0] match_age;
  wire [OPERANDS-1:0] catch_valid;
  wire [OPERANDS*SPEC_BITS-1:0] catch_spec;
  wire [OPERANDS*PORT_BITS-1:0] catch_lane;
  wire [OPERANDS*WAKE_AGES-1:0] catch_age;

  pyr_sched_bcast #(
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
      .GUARD_WAIT(GUARD_WAIT)
  ) u_bcast (
      .clk(clk),
      .rst(rst),
      .sel_valid(sel_valid),
      .sel_now(sel_now),
      .sel_now_tag(sel_now_tag),
      .sel_now_spec(sel_now_spec),
      .sel_tag(sel_tag),
      .sel_spec(sel_spec),
      .sel_spec_self(sel_spec_self),
      .sel_due(sel_due),
      .sel_late_set(sel_late_set),
      .sel_thread(sel_thread),
      .sel_rob(sel_rob),
      .pass_set(pass_set),
      .pass_tag(pass_tag),
      .wake_withdraw(wake_withdraw),
      .bcast_cancel(bcast_cancel),
      .spec_hit(spec_hit),
      .spec_miss(spec_miss),
      .fill_bcast_valid(fill_bcast_valid),
      .fill_bcast_tag(fill_bcast_tag),
      .fill_bcast_thread(fill_bcast_thread),
      .fill_bcast_rob(fill_bcast_rob),
      .last_flush_valid(last_flush_valid_reg),
      .last_flush_thread(last_flush_thread_reg),
      .last_flush_rob(last_flush_rob_reg),
      .s_disp_valid(s_disp_valid),
      .s_disp_src0_valid(s_disp_src0_valid),
      .s_disp_src0_tag(s_disp_src0_tag),
      .s_disp_src0_ready(s_disp_src0_ready),
      .s_disp_src1_valid(s_disp_src1_valid),
      .s_disp_src1_tag(s_disp_src1_tag),
      .s_disp_src1_ready(s_disp_src1_ready),
      .s_disp_dest_valid(s_disp_dest_valid),
      .s_disp_dest_tag(s_disp_dest_tag),
      .disp_write(disp_write),
      .lane_valid(lane_valid),
      .lane_tag(lane_tag),
      .lane_spec(lane_spec),
      .match_ready(match_ready),
      .match_spec(match_spec),
      .match_lane(match_lane),
      .match_age(match_age),
      .catch_valid(catch_valid),
      .catch_spec(catch_spec),
      .catch_lane(catch_lane),
      .catch_age(catch_age)
  );

  // Source state, operand 2e+s is source s of entry e
  wire [IQ_ENTRIES-1:0] pair_effective;
  wire [ITEMS-1:0] settled;
  wire [ITEMS*SPEC_BITS-1:0] src_spec;

  pyr_sched_wake #(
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
      .GUARD_WAIT(GUARD_WAIT)
  ) u_wake (
      .clk(clk),
      .rst(rst),
      .entry_src0_valid(entry_src0_valid),
      .entry_src0_tag(entry_src0_tag),
      .entry_src1_valid(entry_src1_valid),
      .entry_src1_tag(entry_src1_tag),
      .disp_onehot(disp_onehot),
      .fresh_onehot(fresh_onehot),
      .lane_valid(lane_valid),
      .lane_tag(lane_tag),
      .lane_spec(lane_spec),
      .match_ready(match_ready),
      .match_spec(match_spec),
      .match_lane(match_lane),
      .match_age(match_age),
      .catch_valid(catch_valid),
      .catch_spec(catch_spec),
      .catch_lane(catch_lane),
      .catch_age(catch_age),
      .wake_withdraw(wake_withdraw),
      .spec_hit(spec_hit),
      .spec_miss(spec_miss),
      .pair_effective(pair_effective),
      .src_settled(settled),
      .src_spec(src_spec)
  );

  // Keep the issue group's fields
  reg [ISSUE_WIDTH-1:0] ar_valid_reg;
  reg [ISSUE_WIDTH*THREAD_BITS-1:0] ar_thread_reg;
  reg [ISSUE_WIDTH*ROB_BITS-1:0] ar_rob_reg;
  reg [ISSUE_WIDTH*DUE_BITS-1:0] ar_due_reg;
  reg [ISSUE_WIDTH-1:0] ar_removed_reg;

  // Drop micro-ops removed by the flush of their select cycle
  // The pick carries each entry's compare with that flush, so the drop that
  // the repair applies in arbitration starts at a register.
  assign ar_dropped = ar_valid_reg & ar_removed_reg;

  // Port limits from earlier selections. A micro-op dropped in arbitration
  // gives back its result cycle and second read beat at once, or its port
  // would idle for no reason.
  reg [ISSUE_WIDTH*BUSY_BITS-1:0] busy_reg;
  reg [ISSUE_WIDTH-1:0] second_beat_reg;
  reg [PHASE_BITS-1:0] phase_reg;
  wire [ISSUE_WIDTH*BUSY_BITS-1:0] busy_live;
  wire [ISSUE_WIDTH*BUSY_BITS-1:0] port_block;
  wire [ISSUE_WIDTH-1:0] second_live = second_beat_reg & ~ar_dropped;

  generate
    for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin : g_port_limit
      wire [BUSY_BITS-1:0] returned = {BUSY_BITS{ar_dropped[p]}}
          & ((BUSY_FIRST << ar_due_reg[p*DUE_BITS+:DUE_BITS]) >> 1);

      assign busy_live[p*BUSY_BITS+:BUSY_BITS] = busy_reg[p*BUSY_BITS+:BUSY_BITS] & ~returned;

      if (pyr_mixed_port(p)) begin : g_mixed
        assign port_block[p*BUSY_BITS+:BUSY_BITS] =
            {BUSY_BITS{second_live[p]}} | busy_live[p*BUSY_BITS+:BUSY_BITS];
      end else begin : g_single
        assign port_block[p*BUSY_BITS+:BUSY_BITS] = {BUSY_BITS{second_live[p]}};
      end
    end
  endgenerate

  // Guard
  wire guard_hold;
  wire guard_serve;
  wire [ENTRY_BITS-1:0] guard_entry;

  // Request select for every waiting entry with both sources effective
  wire [IQ_ENTRIES-1:0] request;
  wire [IQ_ENTRIES-1:0] candidate;
  wire [IQ_ENTRIES*ISSUE_WIDTH-1:0] port_onehot;
  wire [IQ_ENTRIES*DUE_BITS-1:0] entry_due;

  // No entry broadcasts in its select cycle when no class has latency 1
  /* verilator lint_off UNUSEDSIGNAL */
  wire [IQ_ENTRIES-1:0] entry_now;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (e = 0; e < IQ_ENTRIES; e = e + 1) begin : g_request
      localparam [ENTRY_BITS-1:0] ENTRY = e;

      wire [PORT_BITS-1:0] port = entry_port[e*PORT_BITS+:PORT_BITS];
      wire [DUE_BITS-1:0] due = due_of(entry_class[e*CLASS_BITS+:CLASS_BITS], entry_two_beat[e]);
      wire [BUSY_BITS-1:0] block = port_block[port*BUSY_BITS+:BUSY_BITS];
      wire port_free = ~block[due];
      wire guard_allows = ~guard_hold | (guard_serve & (guard_entry == ENTRY));

      assign request[e] = entry_waiting[e] & port_free & guard_allows & pair_effective[e];
      assign candidate[e] = entry_valid[e] & settled[2*e] & settled[2*e+1];
      assign entry_due[e*DUE_BITS+:DUE_BITS] = due;
      assign entry_now[e] = entry_dest_valid[e] & (due == {DUE_BITS{1'b0}});

      for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin : g_port
        assign port_onehot[e*ISSUE_WIDTH+p] = (port == p);
      end
    end
  endgenerate

  // Oldest-first select
  wire [IQ_ENTRIES-1:0] grant;
  wire [IQ_ENTRIES-1:0] oldest_in_thread;
  wire [ISSUE_WIDTH*IQ_ENTRIES-1:0] port_grant;
  wire [ISSUE_WIDTH*ISSUE_WIDTH-1:0] group_older;

  generate
    for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin : g_port_grant
      for (e = 0; e < IQ_ENTRIES; e = e + 1) begin : g_entry
        assign port_grant[p*IQ_ENTRIES+e] = grant[e] & port_onehot[e*ISSUE_WIDTH+p];
      end
    end
  endgenerate

  pyr_sched_age #(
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
      .GUARD_WAIT(GUARD_WAIT)
  ) u_age (
      .clk(clk),
      .rst(rst),
      .disp_port(bound_port),
      .disp_thread(s_disp_thread),
      .disp_onehot(disp_onehot),
      .entry_port(entry_port),
      .entry_thread(entry_thread),
      .request(request),
      .grant(grant),
      .candidate(candidate),
      .oldest_in_thread(oldest_in_thread),
      .port_grant(port_grant),
      .group_older(group_older)
  );

  assign sel_grant = grant;

  // Read the select-cycle broadcast of each port with a one-cycle class
  // straight from the grant. The tags and load bits of entries that broadcast
  // now are gathered per port ahead of select, so the lane waits for one AND-OR
  // after the grant only. A multiply of latency 1 broadcasts here too, also on
  // a port without ALU.
  generate
    for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin : g_now
      if ((PORT_CLASSES[p*MASK_BITS+MASK_ALU] && LAT_ALU == 1)
          || (PORT_CLASSES[p*MASK_BITS+MASK_MUL] && LAT_MUL == 1)) begin : g_now_port
        wire [IQ_ENTRIES-1:0] now_here;

        for (e = 0; e < IQ_ENTRIES; e = e + 1) begin : g_entry
          assign now_here[e] = entry_now[e] & port_onehot[e*ISSUE_WIDTH+p];
        end

        for (b = 0; b < TAG_BITS; b = b + 1) begin : g_tag_bit
          wire [IQ_ENTRIES-1:0] column;

          for (e = 0; e < IQ_ENTRIES; e = e + 1) begin : g_entry
            assign column[e] = now_here[e] & entry_dest_tag[e*TAG_BITS+b];
          end

          assign sel_now_tag[p*TAG_BITS+b] = |(grant & column);
        end

        for (b = 0; b < SPEC_BITS; b = b + 1) begin : g_spec_bit
          wire [IQ_ENTRIES-1:0] column;

          for (e = 0; e < IQ_ENTRIES; e = e + 1) begin : g_entry
            assign column[e] = now_here[e]
                & (src_spec[2*e*SPEC_BITS+b] | src_spec[(2*e+1)*SPEC_BITS+b]);
          end

          assign sel_now_spec[p*SPEC_BITS+b] = |(grant & column) & ~spec_hit[b];
        end

        assign sel_now[p] = |(grant & now_here);
      end else begin : g_other
        assign sel_now[p] = 1'b0;
        assign sel_now_tag[p*TAG_BITS+:TAG_BITS] = {TAG_BITS{1'b0}};
        assign sel_now_spec[p*SPEC_BITS+:SPEC_BITS] = {SPEC_BITS{1'b0}};
      end
    end
  endgenerate

  // Pack the fields of each entry that the selected micro-op carries
  wire [IQ_ENTRIES*PICK_BITS-1:0] payload;

  generate
    for (e = 0; e < IQ_ENTRIES; e = e + 1) begin : g_payload
      localparam [ENTRY_BITS-1:0] ENTRY = e;

      assign payload[e*PICK_BITS+:PICK_BITS] = {
        entry_flush[e],
        entry_due[e*DUE_BITS+:DUE_BITS],
        ENTRY,
        src_spec[2*e*SPEC_BITS+:SPEC_BITS] | src_spec[(2*e+1)*SPEC_BITS+:SPEC_BITS],
        entry_two_beat[e],
        entry_dest_tag[e*TAG_BITS+:TAG_BITS],
        entry_dest_valid[e],
        entry_src1_tag[e*TAG_BITS+:TAG_BITS],
        entry_src1_valid[e],
        entry_src0_tag[e*TAG_BITS+:TAG_BITS],
        entry_src0_valid[e],
        entry_class[e*CLASS_BITS+:CLASS_BITS],
        entry_opcode[e*OP_BITS+:OP_BITS],
        entry_rob[e*ROB_BITS+:ROB_BITS],
        entry_thread[e*THREAD_BITS+:THREAD_BITS]
      };
    end
  endgenerate

  // Read the selected micro-op of each port as an AND-OR over the one-hot grant
  wire [ISSUE_WIDTH*PICK_BITS-1:0] picked;

  generate
    for (b = 0; b < PICK_BITS; b = b + 1) begin : g_pick_bit
      wire [IQ_ENTRIES-1:0] column;

      for (e = 0; e < IQ_ENTRIES; e = e + 1) begin : g_entry
        assign column[e] = payload[e*PICK_BITS+b];
      end

      for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin : g_port
        assign picked[p*PICK_BITS+b] = |(port_grant[p*IQ_ENTRIES+:IQ_ENTRIES] & column);
      end
    end
  endgenerate

  wire [ISSUE_WIDTH*CLASS_BITS-1:0] pick_class;
  wire [ISSUE_WIDTH*OP_BITS-1:0] pick_opcode;
  wire [ISSUE_WIDTH-1:0] pick_src0_valid;
  wire [ISSUE_WIDTH*TAG_BITS-1:0] pick_src0_tag;
  wire [ISSUE_WIDTH-1:0] pick_src1_valid;
  wire [ISSUE_WIDTH*TAG_BITS-1:0] pick_src1_tag;
  wire [ISSUE_WIDTH-1:0] pick_dest_valid;
  wire [ISSUE_WIDTH-1:0] pick_two_beat;
  wire [ISSUE_WIDTH*ENTRY_BITS-1:0] pick_entry;
  wire [ISSUE_WIDTH*SPEC_BITS-1:0] pick_self;
  wire [ISSUE_WIDTH-1:0] pick_flush;

  generate
    for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin : g_pick
      wire [PICK_BITS-1:0] fields = picked[p*PICK_BITS+:PICK_BITS];

      assign sel_any[p] = |port_grant[p*IQ_ENTRIES+:IQ_ENTRIES];
      assign sel_thread[p*THREAD_BITS+:THREAD_BITS] = fields[PICK_THREAD+:THREAD_BITS];
      assign sel_rob[p*ROB_BITS+:ROB_BITS] = fields[PICK_ROB+:ROB_BITS];
      assign pick_opcode[p*OP_BITS+:OP_BITS] = fields[PICK_OPCODE+:OP_BITS];
      assign pick_class[p*CLASS_BITS+:CLASS_BITS] = fields[PICK_CLASS+:CLASS_BITS];
      assign pick_src0_valid[p] = fields[PICK_SRC0_VALID];
      assign pick_src0_tag[p*TAG_BITS+:TAG_BITS] = fields[PICK_SRC0_TAG+:TAG_BITS];
      assign pick_src1_valid[p] = fields[PICK_SRC1_VALID];
      assign pick_src1_tag[p*TAG_BITS+:TAG_BITS] = fields[PICK_SRC1_TAG+:TAG_BITS];
      assign pick_dest_valid[p] = fields[PICK_DEST_VALID];
      assign sel_tag[p*TAG_BITS+:TAG_BITS] = fields[PICK_DEST_TAG+:TAG_BITS];
      assign pick_two_beat[p] = fields[PICK_TWO_BEAT];
      assign sel_spec[p*SPEC_BITS+:SPEC_BITS] = fields[PICK_SPEC+:SPEC_BITS] & ~spec_hit;
      assign pick_entry[p*ENTRY_BITS+:ENTRY_BITS] = fields[PICK_ENTRY+:ENTRY_BITS];
      assign sel_due[p*DUE_BITS+:DUE_BITS] = fields[PICK_DUE+:DUE_BITS];
      assign pick_flush[p] = fields[PICK_FLUSH];
      assign sel_valid[p] = sel_any[p] & fields[PICK_DEST_VALID];
      assign sel_late_set[p] = late_set_of(fields[PICK_CLASS+:CLASS_BITS]);

      // Give each selected load the speculation slot of its broadcast cycle
      if (PORT_CLASSES[p*MASK_BITS+MASK_LOAD]) begin : g_load
        localparam BASE = pyr_load_index(PORT_CLASSES, p) * SPEC_DEPTH;
        localparam [SPEC_BITS-1:0] FIRST = 1;

        wire [PHASE_BITS-1:0] phase = phase_reg + fields[PICK_DUE+:PHASE_BITS];
        wire load = sel_any[p] & (fields[PICK_CLASS+:CLASS_BITS] == CLASS_LOAD);

        assign pick_self[p*SPEC_BITS+:SPEC_BITS] = {SPEC_BITS{load}} & ((FIRST << phase) << BASE);
      end else begin : g_other
        assign pick_self[p*SPEC_BITS+:SPEC_BITS] = {SPEC_BITS{1'b0}};
      end
    end
  endgenerate

  assign sel_spec_self = pick_self;

  // Track result cycles and second read beats per port
  wire [ISSUE_WIDTH*BUSY_BITS-1:0] busy_next;

  generate
    for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin : g_busy
      wire [BUSY_BITS-1:0] taken = {BUSY_BITS{sel_any[p]}}
          & (BUSY_FIRST << sel_due[p*DUE_BITS+:DUE_BITS]);

      assign busy_next[p*BUSY_BITS+:BUSY_BITS] = (busy_live[p*BUSY_BITS+:BUSY_BITS] | taken) >> 1;
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      busy_reg <= {ISSUE_WIDTH * BUSY_BITS{1'b0}};
      second_beat_reg <= {ISSUE_WIDTH{1'b0}};
      phase_reg <= {PHASE_BITS{1'b0}};
    end else begin
      busy_reg <= busy_next;
      second_beat_reg <= sel_any & pick_two_beat;
      phase_reg <= phase_reg + 1'b1;
    end
  end

  // Issue-group register. A micro-op of a thread flushed in its select cycle
  // enters it too and is dropped in arbitration.
  reg [ISSUE_WIDTH*ENTRY_BITS-1:0] ar_entry_reg;
  reg [ISSUE_WIDTH*OP_BITS-1:0] ar_opcode_reg;
  reg [ISSUE_WIDTH*CLASS_BITS-1:0] ar_class_reg;
  reg [ISSUE_WIDTH-1:0] ar_src0_valid_reg;
  reg [ISSUE_WIDTH*TAG_BITS-1:0] ar_src0_tag_reg;
  reg [ISSUE_WIDTH-1:0] ar_src1_valid_reg;
  reg [ISSUE_WIDTH*TAG_BITS-1:0] ar_src1_tag_reg;
  reg [ISSUE_WIDTH-1:0] ar_dest_valid_reg;
  reg [ISSUE_WIDTH*TAG_BITS-1:0] ar_dest_tag_reg;
  reg [ISSUE_WIDTH-1:0] ar_two_beat_reg;
  reg [ISSUE_WIDTH*SPEC_BITS-1:0] ar_spec_reg;
  reg [ISSUE_WIDTH*SPEC_BITS-1:0] ar_spec_self_reg;
  reg [ISSUE_WIDTH*ISSUE_WIDTH-1:0] ar_older_reg;
  reg [COUNT_BITS-1:0] perf_selected_reg;

  // Count the micro-ops entering arbitration
  function [COUNT_BITS-1:0] count_ones;
    input [ISSUE_WIDTH-1:0] bits;
    integer m;
    begin
      count_ones = {COUNT_BITS{1'b0}};
      for (m = 0; m < ISSUE_WIDTH; m = m + 1) begin
        count_ones = count_ones + {{(COUNT_BITS - 1) {1'b0}}, bits[m]};
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      ar_valid_reg <= {ISSUE_WIDTH{1'b0}};
      perf_selected_reg <= {COUNT_BITS{1'b0}};
    end else begin
      ar_valid_reg <= sel_any;
      perf_selected_reg <= count_ones(sel_any);
    end
  end

  always @(posedge clk) begin
    ar_entry_reg <= pick_entry;
    ar_thread_reg <= sel_thread;
    ar_rob_reg <= sel_rob;
    ar_opcode_reg <= pick_opcode;
    ar_class_reg <= pick_class;
    ar_src0_valid_reg <= pick_src0_valid;
    ar_src0_tag_reg <= pick_src0_tag;
    ar_src1_valid_reg <= pick_src1_valid;
    ar_src1_tag_reg <= pick_src1_tag;
    ar_dest_valid_reg <= pick_dest_valid;
    ar_dest_tag_reg <= sel_tag;
    ar_two_beat_reg <= pick_two_beat;
    ar_spec_reg <= sel_spec;
    ar_spec_self_reg <= pick_self;
    ar_older_reg <= group_older;
    ar_due_reg <= sel_due;
    ar_removed_reg <= pick_flush;
  end

  assign ar_valid = ar_valid_reg;
  assign ar_entry = ar_entry_reg;
  assign ar_thread = ar_thread_reg;
  assign ar_rob = ar_rob_reg;
  assign ar_opcode = ar_opcode_reg;
  assign ar_class = ar_class_reg;
  assign ar_src0_valid = ar_src0_valid_reg;
  assign ar_src0_tag = ar_src0_tag_reg;
  assign ar_src1_valid = ar_src1_valid_reg;
  assign ar_src1_tag = ar_src1_tag_reg;
  assign ar_dest_valid = ar_dest_valid_reg;
  assign ar_dest_tag = ar_dest_tag_reg;
  assign ar_two_beat = ar_two_beat_reg;
  assign ar_spec = ar_spec_reg;
  assign ar_spec_self = ar_spec_self_reg;
  assign ar_older = ar_older_reg;
  assign perf_selected = perf_selected_reg;

  // Set the scoreboard for short-latency producers leaving the read stage
  generate
    for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin : g_pass
      wire [ENTRY_BITS-1:0] entry = rd_entry[p*ENTRY_BITS+:ENTRY_BITS];
      wire [CLASS_BITS-1:0] pass_class = entry_class[entry*CLASS_BITS+:CLASS_BITS];
      wire late = late_set_of(pass_class);

      wire short = (pass_class != CLASS_LOAD) & ~late;

      assign pass_set[p] = rd_pass[p] & entry_dest_valid[entry] & short;
      assign pass_tag[p*TAG_BITS+:TAG_BITS] = entry_dest_tag[entry*TAG_BITS+:TAG_BITS];
    end
  endgenerate

  // Decode kills and departures for the guard, counting a free entry as gone
  wire [IQ_ENTRIES-1:0] entry_killed;
  wire [IQ_ENTRIES-1:0] entry_leave;

  generate
    for (e = 0; e < IQ_ENTRIES; e = e + 1) begin : g_leave
      localparam [ENTRY_BITS-1:0] ENTRY = e;

      wire [ISSUE_WIDTH-1:0] ar_here;
      wire [ISSUE_WIDTH-1:0] rd_here;

      for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin : g_port
        assign ar_here[p] = (ar_entry_reg[p*ENTRY_BITS+:ENTRY_BITS] == ENTRY);
        assign rd_here[p] = (rd_entry[p*ENTRY_BITS+:ENTRY_BITS] == ENTRY);
      end

      assign entry_killed[e] = |(ar_kill & ar_here) | |(rd_kill & rd_here);
      assign entry_leave[e]  = entry_flush[e] | ~entry_valid[e] | |(rd_pass & rd_here);
    end
  endgenerate

  pyr_sched_guard #(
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
      .GUARD_WAIT(GUARD_WAIT)
  ) u_guard (
      .clk(clk),
      .rst(rst),
      .oldest_in_thread(oldest_in_thread),
      .entry_thread(entry_thread),
      .entry_killed(entry_killed),
      .entry_leave(entry_leave),
      .guard_hold(guard_hold),
      .guard_serve(guard_serve),
      .guard_entry(guard_entry),
      .guard_fill_pause(guard_fill_pause),
      .guard_active(guard_active),
      .guard_watch_valid(guard_watch_valid),
      .guard_watch_entry(guard_watch_entry),
      .perf_guard(perf_guard)
  );

endmodule
