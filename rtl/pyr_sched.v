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
    input wire [ISSUE_WIDTH*((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] s_disp_thread,
    input wire [ISSUE_WIDTH*ROB_BITS-1:0] s_disp_rob,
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
    input wire [((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] s_flush_thread,
    input wire [ROB_BITS-1:0] s_flush_rob,

    // Queue entries from pyr_iq
    input wire [ISSUE_WIDTH-1:0] disp_write,
    input wire [ISSUE_WIDTH*$clog2(IQ_ENTRIES)-1:0] disp_entry,
    input wire [IQ_ENTRIES-1:0] entry_valid,
    input wire [IQ_ENTRIES-1:0] entry_waiting,
    input wire [IQ_ENTRIES-1:0] entry_flush,
    input wire [IQ_ENTRIES*((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] entry_thread,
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

    // Issue group
    output wire [ISSUE_WIDTH-1:0] ar_valid,
    output wire [ISSUE_WIDTH*$clog2(IQ_ENTRIES)-1:0] ar_entry,
    output wire [ISSUE_WIDTH*((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] ar_thread,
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

    // Read stage
    input wire [ISSUE_WIDTH*$clog2(IQ_ENTRIES)-1:0] rd_entry,

    // Repair
    input wire [ISSUE_WIDTH-1:0] ar_kill,
    input wire [ISSUE_WIDTH-1:0] rd_kill,
    input wire [ISSUE_WIDTH-1:0] rd_pass,
    input wire [ISSUE_WIDTH*2-1:0] wake_withdraw,
    input wire [ISSUE_WIDTH*(LAT_ALU > LAT_MUL ? (LAT_ALU > LAT_LOAD ? LAT_ALU : LAT_LOAD) : (LAT_MUL > LAT_LOAD ? LAT_MUL : LAT_LOAD))-1:0] bcast_cancel,
    input wire [pyr_load_ports(PORT_CLASSES)*4-1:0] spec_hit,
    input wire [pyr_load_ports(PORT_CLASSES)*4-1:0] spec_miss,

    // Fill broadcast
    input wire fill_bcast_valid,
    input wire [$clog2(PREGS)-1:0] fill_bcast_tag,
    input wire [((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] fill_bcast_thread,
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

  // Cycles from select to broadcast
  reg [ISSUE_WIDTH*BUSY_BITS-1:0] busy_reg;

  localparam [DUE_BITS-1:0] DUE_ALU = LAT_ALU[DUE_BITS-1:0] - 1'b1;
  localparam [DUE_BITS-1:0] DUE_MUL = LAT_MUL[DUE_BITS-1:0] - 1'b1;
  localparam [DUE_BITS-1:0] DUE_LOAD = LAT_LOAD[DUE_BITS-1:0] - 1'b1;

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

  // Result cycle of a port already taken
  function busy_at;
    input integer port;
    input [DUE_BITS-1:0] due;
    integer m;
    begin
      busy_at = 1'b0;
      for (m = 0; m < BUSY_BITS; m = m + 1) begin
        if (due == m[DUE_BITS-1:0]) begin
          busy_at = busy_reg[port*BUSY_BITS+m];
        end
      end
    end
  endfunction

  // A producer of latency 4 or more sets the scoreboard at its broadcast
  function late_set_of;
    input [CLASS_BITS-1:0] class_code;
    begin
      late_set_of = (class_code != CLASS_LOAD) && (pyr_latency(class_code) > 3);
    end
  endfunction

  integer e;
  integer k;
  integer p;
  integer l;
  integer o;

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
      .s_disp_thread(s_disp_thread),
      .s_disp_rob(s_disp_rob),
      .s_disp_class(s_disp_class),
      .s_disp_src0_valid(s_disp_src0_valid),
      .s_disp_src0_tag(s_disp_src0_tag),
      .s_disp_src1_valid(s_disp_src1_valid),
      .s_disp_src1_tag(s_disp_src1_tag),
      .s_flush_valid(s_flush_valid),
      .s_flush_thread(s_flush_thread),
      .s_flush_rob(s_flush_rob),
      .port_count(port_count),
      .disp_port(bound_port),
      .disp_two_beat(disp_two_beat)
  );

  assign disp_port = bound_port;

  // Decode the entries written this cycle
  reg [ISSUE_WIDTH*IQ_ENTRIES-1:0] disp_onehot;

  always @(*) begin
    for (k = 0; k < ISSUE_WIDTH; k = k + 1) begin
      for (e = 0; e < IQ_ENTRIES; e = e + 1) begin
        disp_onehot[k*IQ_ENTRIES+e] = disp_write[k]
            & (disp_entry[k*ENTRY_BITS+:ENTRY_BITS] == e[ENTRY_BITS-1:0]);
      end
    end
  end

  // Broadcast lanes, dispatch match and scoreboard
  wire [ISSUE_WIDTH-1:0] sel_valid;
  wire [ISSUE_WIDTH*TAG_BITS-1:0] sel_tag;
  wire [ISSUE_WIDTH*SPEC_BITS-1:0] sel_spec;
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
      .s_flush_valid(s_flush_valid),
      .s_flush_thread(s_flush_thread),
      .s_flush_rob(s_flush_rob),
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
  reg [ITEMS-1:0] ready_reg;
  reg [ITEMS*SPEC_BITS-1:0] spec_reg;
  reg [ITEMS*PORT_BITS-1:0] wake_lane_reg;
  reg [ITEMS*WAKE_AGES-1:0] wake_age_reg;
  reg [ISSUE_WIDTH*ENTRY_BITS-1:0] fresh_entry_reg;

  always @(posedge clk) begin
    fresh_entry_reg <= disp_entry;
  end

  wire [ITEMS-1:0] src_tag_valid;
  wire [ITEMS*TAG_BITS-1:0] src_tag;

  genvar i;
  generate
    for (i = 0; i < IQ_ENTRIES; i = i + 1) begin : g_entry_src
      assign src_tag_valid[2*i] = entry_src0_valid[i];
      assign src_tag_valid[2*i+1] = entry_src1_valid[i];
      assign src_tag[2*i*TAG_BITS+:TAG_BITS] = entry_src0_tag[i*TAG_BITS+:TAG_BITS];
      assign src_tag[(2*i+1)*TAG_BITS+:TAG_BITS] = entry_src1_tag[i*TAG_BITS+:TAG_BITS];
    end
  endgenerate

  // Withdrawals of one lane
  function [WAKE_AGES-1:0] withdrawn_by;
    input [PORT_BITS-1:0] lane;
    integer m;
    begin
      withdrawn_by = {WAKE_AGES{1'b0}};
      for (m = 0; m < ISSUE_WIDTH; m = m + 1) begin
        if (lane == m[PORT_BITS-1:0]) begin
          withdrawn_by = wake_withdraw[m*WAKE_AGES+:WAKE_AGES];
        end
      end
    end
  endfunction

  // Clear sources whose wakeup is withdrawn or whose load missed
  reg [ITEMS-1:0] effective;
  reg [ITEMS-1:0] settled;

  always @(*) begin
    for (o = 0; o < ITEMS; o = o + 1) begin
      effective[o] = ready_reg[o] & ~|(wake_age_reg[o*WAKE_AGES+:WAKE_AGES] &
                                       withdrawn_by(wake_lane_reg[o*PORT_BITS+:PORT_BITS])) & ~|(
          spec_reg[o*SPEC_BITS+:SPEC_BITS] & spec_miss);
      settled[o] = ready_reg[o] & ~|spec_reg[o*SPEC_BITS+:SPEC_BITS]
          & ~|wake_age_reg[o*WAKE_AGES+:WAKE_AGES];
    end
  end

  // Wake sources from the lanes, the late catch or the dispatch match
  reg [ITEMS-1:0] ready_next;
  reg [ITEMS*SPEC_BITS-1:0] spec_next;
  reg [ITEMS*PORT_BITS-1:0] wake_lane_next;
  reg [ITEMS*WAKE_AGES-1:0] wake_age_next;
  reg woken;
  reg [SPEC_BITS-1:0] woken_spec;
  reg [PORT_BITS-1:0] woken_lane;
  reg woken_port;
  integer s;

  always @(*) begin
    for (o = 0; o < ITEMS; o = o + 1) begin
      e = o >> 1;
      s = o & 1;
      woken = 1'b0;
      woken_spec = {SPEC_BITS{1'b0}};
      woken_lane = {PORT_BITS{1'b0}};
      woken_port = 1'b0;
      for (l = 0; l < LANES; l = l + 1) begin
        if (lane_valid[l] && lane_tag[l*TAG_BITS+:TAG_BITS] == src_tag[o*TAG_BITS+:TAG_BITS]) begin
          woken = 1'b1;
          woken_spec = woken_spec | (lane_spec[l*SPEC_BITS+:SPEC_BITS] & ~spec_hit);
          if (l < ISSUE_WIDTH) begin
            woken_lane = woken_lane | l[PORT_BITS-1:0];
            woken_port = 1'b1;
          end
        end
      end

      ready_next[o] = effective[o];
      spec_next[o*SPEC_BITS+:SPEC_BITS] =
          effective[o] ? (spec_reg[o*SPEC_BITS+:SPEC_BITS] & ~spec_hit) : {SPEC_BITS{1'b0}};
      wake_lane_next[o*PORT_BITS+:PORT_BITS] = wake_lane_reg[o*PORT_BITS+:PORT_BITS];
      wake_age_next[o*WAKE_AGES+:WAKE_AGES] = effective[o]
          ? (wake_age_reg[o*WAKE_AGES+:WAKE_AGES] << 1) : {WAKE_AGES{1'b0}};

      if (!effective[o] && src_tag_valid[o] && woken) begin
        ready_next[o] = 1'b1;
        spec_next[o*SPEC_BITS+:SPEC_BITS] = woken_spec;
        wake_lane_next[o*PORT_BITS+:PORT_BITS] = woken_lane;
        wake_age_next[o*WAKE_AGES+:WAKE_AGES] = {{(WAKE_AGES - 1) {1'b0}}, woken_port};
      end else begin
        for (k = 0; k < ISSUE_WIDTH; k = k + 1) begin
          if (!effective[o] && catch_valid[2*k+s]
              && fresh_entry_reg[k*ENTRY_BITS+:ENTRY_BITS] == e[ENTRY_BITS-1:0]) begin
            ready_next[o] = 1'b1;
            spec_next[o*SPEC_BITS+:SPEC_BITS] = catch_spec[(2*k+s)*SPEC_BITS+:SPEC_BITS];
            wake_lane_next[o*PORT_BITS+:PORT_BITS] = catch_lane[(2*k+s)*PORT_BITS+:PORT_BITS];
            wake_age_next[o*WAKE_AGES+:WAKE_AGES] = catch_age[(2*k+s)*WAKE_AGES+:WAKE_AGES];
          end
        end
      end

      for (k = 0; k < ISSUE_WIDTH; k = k + 1) begin
        if (disp_onehot[k*IQ_ENTRIES+e]) begin
          ready_next[o] = match_ready[2*k+s];
          spec_next[o*SPEC_BITS+:SPEC_BITS] = match_spec[(2*k+s)*SPEC_BITS+:SPEC_BITS];
          wake_lane_next[o*PORT_BITS+:PORT_BITS] = match_lane[(2*k+s)*PORT_BITS+:PORT_BITS];
          wake_age_next[o*WAKE_AGES+:WAKE_AGES] = match_age[(2*k+s)*WAKE_AGES+:WAKE_AGES];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      ready_reg <= {ITEMS{1'b0}};
      spec_reg <= {ITEMS * SPEC_BITS{1'b0}};
      wake_age_reg <= {ITEMS * WAKE_AGES{1'b0}};
    end else begin
      ready_reg <= ready_next;
      spec_reg <= spec_next;
      wake_age_reg <= wake_age_next;
    end
  end

  always @(posedge clk) begin
    wake_lane_reg <= wake_lane_next;
  end

  // Per-port select limits from earlier selections
  reg [ISSUE_WIDTH-1:0] second_beat_reg;
  reg [PHASE_BITS-1:0] phase_reg;

  // Guard
  wire guard_hold;
  wire guard_serve;
  wire [ENTRY_BITS-1:0] guard_entry;

  // Request select for every waiting entry with both sources effective
  reg [IQ_ENTRIES-1:0] request;
  reg [IQ_ENTRIES*ISSUE_WIDTH-1:0] port_onehot;
  reg [IQ_ENTRIES*DUE_BITS-1:0] entry_due;

  always @(*) begin
    for (e = 0; e < IQ_ENTRIES; e = e + 1) begin
      entry_due[e*DUE_BITS+:DUE_BITS] =
          due_of(entry_class[e*CLASS_BITS+:CLASS_BITS], entry_two_beat[e]);
      request[e] = entry_waiting[e] & effective[2*e] & effective[2*e+1]
          & (~guard_hold | (guard_serve & (guard_entry == e[ENTRY_BITS-1:0])));
      for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin
        port_onehot[e*ISSUE_WIDTH+p] = (entry_port[e*PORT_BITS+:PORT_BITS] == p[PORT_BITS-1:0]);
        if (port_onehot[e*ISSUE_WIDTH+p] && (second_beat_reg[p] || (pyr_mixed_port(
                p
            ) && busy_at(
                p, entry_due[e*DUE_BITS+:DUE_BITS]
            )))) begin
          request[e] = 1'b0;
        end
      end
    end
  end

  // Oldest-first select
  wire [IQ_ENTRIES-1:0] grant;
  wire [IQ_ENTRIES-1:0] oldest_in_thread;
  reg [ISSUE_WIDTH*IQ_ENTRIES-1:0] port_grant;
  wire [ISSUE_WIDTH*ISSUE_WIDTH-1:0] group_older;

  always @(*) begin
    for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin
      for (e = 0; e < IQ_ENTRIES; e = e + 1) begin
        port_grant[p*IQ_ENTRIES+e] = grant[e] & port_onehot[e*ISSUE_WIDTH+p];
      end
    end
  end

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
      .candidate(entry_valid & settled_entry(settled)),
      .oldest_in_thread(oldest_in_thread),
      .port_grant(port_grant),
      .group_older(group_older)
  );

  // Both sources settled
  function [IQ_ENTRIES-1:0] settled_entry;
    input [ITEMS-1:0] bits;
    integer m;
    begin
      for (m = 0; m < IQ_ENTRIES; m = m + 1) begin
        settled_entry[m] = bits[2*m] & bits[2*m+1];
      end
    end
  endfunction

  assign sel_grant = grant & ~entry_flush;

  // Read the selected micro-op of each port
  reg [ISSUE_WIDTH-1:0] sel_any;
  reg [ISSUE_WIDTH-1:0] sel_removed;
  reg [ISSUE_WIDTH*THREAD_BITS-1:0] pick_thread;
  reg [ISSUE_WIDTH*ROB_BITS-1:0] pick_rob;
  reg [ISSUE_WIDTH*OP_BITS-1:0] pick_opcode;
  reg [ISSUE_WIDTH*CLASS_BITS-1:0] pick_class;
  reg [ISSUE_WIDTH-1:0] pick_src0_valid;
  reg [ISSUE_WIDTH*TAG_BITS-1:0] pick_src0_tag;
  reg [ISSUE_WIDTH-1:0] pick_src1_valid;
  reg [ISSUE_WIDTH*TAG_BITS-1:0] pick_src1_tag;
  reg [ISSUE_WIDTH-1:0] pick_dest_valid;
  reg [ISSUE_WIDTH*TAG_BITS-1:0] pick_dest_tag;
  reg [ISSUE_WIDTH-1:0] pick_two_beat;
  reg [ISSUE_WIDTH*SPEC_BITS-1:0] pick_spec;
  reg [ISSUE_WIDTH*ENTRY_BITS-1:0] pick_entry;
  reg [ISSUE_WIDTH*DUE_BITS-1:0] pick_due;

  always @(*) begin
    sel_any = {ISSUE_WIDTH{1'b0}};
    sel_removed = {ISSUE_WIDTH{1'b0}};
    pick_thread = {ISSUE_WIDTH * THREAD_BITS{1'b0}};
    pick_rob = {ISSUE_WIDTH * ROB_BITS{1'b0}};
    pick_opcode = {ISSUE_WIDTH * OP_BITS{1'b0}};
    pick_class = {ISSUE_WIDTH * CLASS_BITS{1'b0}};
    pick_src0_valid = {ISSUE_WIDTH{1'b0}};
    pick_src0_tag = {ISSUE_WIDTH * TAG_BITS{1'b0}};
    pick_src1_valid = {ISSUE_WIDTH{1'b0}};
    pick_src1_tag = {ISSUE_WIDTH * TAG_BITS{1'b0}};
    pick_dest_valid = {ISSUE_WIDTH{1'b0}};
    pick_dest_tag = {ISSUE_WIDTH * TAG_BITS{1'b0}};
    pick_two_beat = {ISSUE_WIDTH{1'b0}};
    pick_spec = {ISSUE_WIDTH * SPEC_BITS{1'b0}};
    pick_entry = {ISSUE_WIDTH * ENTRY_BITS{1'b0}};
    pick_due = {ISSUE_WIDTH * DUE_BITS{1'b0}};
    for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin
      for (e = 0; e < IQ_ENTRIES; e = e + 1) begin
        if (port_grant[p*IQ_ENTRIES+e]) begin
          sel_any[p] = 1'b1;
          sel_removed[p] = sel_removed[p] | entry_flush[e];
          pick_thread[p*THREAD_BITS+:THREAD_BITS] = pick_thread[p*THREAD_BITS+:THREAD_BITS]
              | entry_thread[e*THREAD_BITS+:THREAD_BITS];
          pick_rob[p*ROB_BITS+:ROB_BITS] = pick_rob[p*ROB_BITS+:ROB_BITS]
              | entry_rob[e*ROB_BITS+:ROB_BITS];
          pick_opcode[p*OP_BITS+:OP_BITS] = pick_opcode[p*OP_BITS+:OP_BITS]
              | entry_opcode[e*OP_BITS+:OP_BITS];
          pick_class[p*CLASS_BITS+:CLASS_BITS] = pick_class[p*CLASS_BITS+:CLASS_BITS]
              | entry_class[e*CLASS_BITS+:CLASS_BITS];
          pick_src0_valid[p] = pick_src0_valid[p] | entry_src0_valid[e];
          pick_src0_tag[p*TAG_BITS+:TAG_BITS] = pick_src0_tag[p*TAG_BITS+:TAG_BITS]
              | entry_src0_tag[e*TAG_BITS+:TAG_BITS];
          pick_src1_valid[p] = pick_src1_valid[p] | entry_src1_valid[e];
          pick_src1_tag[p*TAG_BITS+:TAG_BITS] = pick_src1_tag[p*TAG_BITS+:TAG_BITS]
              | entry_src1_tag[e*TAG_BITS+:TAG_BITS];
          pick_dest_valid[p] = pick_dest_valid[p] | entry_dest_valid[e];
          pick_dest_tag[p*TAG_BITS+:TAG_BITS] = pick_dest_tag[p*TAG_BITS+:TAG_BITS]
              | entry_dest_tag[e*TAG_BITS+:TAG_BITS];
          pick_two_beat[p] = pick_two_beat[p] | entry_two_beat[e];
          pick_spec[p*SPEC_BITS+:SPEC_BITS] = pick_spec[p*SPEC_BITS+:SPEC_BITS]
              | ((spec_reg[2*e*SPEC_BITS+:SPEC_BITS] | spec_reg[(2*e+1)*SPEC_BITS+:SPEC_BITS])
              & ~spec_hit);
          pick_entry[p*ENTRY_BITS+:ENTRY_BITS] = pick_entry[p*ENTRY_BITS+:ENTRY_BITS]
              | e[ENTRY_BITS-1:0];
          pick_due[p*DUE_BITS+:DUE_BITS] = pick_due[p*DUE_BITS+:DUE_BITS]
              | entry_due[e*DUE_BITS+:DUE_BITS];
        end
      end
    end
  end

  // Give each selected load the speculation slot of its broadcast cycle
  reg [ISSUE_WIDTH*SPEC_BITS-1:0] pick_self;
  reg [PHASE_BITS-1:0] slot_phase;
  integer phase;

  always @(*) begin
    pick_self = {ISSUE_WIDTH * SPEC_BITS{1'b0}};
    for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin
      slot_phase = phase_reg + pick_due[p*DUE_BITS+:PHASE_BITS];
      for (phase = 0; phase < SPEC_DEPTH; phase = phase + 1) begin
        if (PORT_CLASSES[p*MASK_BITS+MASK_LOAD]
            && pick_class[p*CLASS_BITS+:CLASS_BITS] == CLASS_LOAD
            && slot_phase == phase[PHASE_BITS-1:0]) begin
          pick_self[p*SPEC_BITS+pyr_load_index(PORT_CLASSES, p)*SPEC_DEPTH+phase] = sel_any[p];
        end
      end
    end
  end

  assign sel_valid = sel_any & pick_dest_valid;
  assign sel_tag = pick_dest_tag;
  assign sel_spec = pick_spec;
  assign sel_spec_self = pick_self;
  assign sel_due = pick_due;
  assign sel_thread = pick_thread;
  assign sel_rob = pick_rob;

  generate
    for (i = 0; i < ISSUE_WIDTH; i = i + 1) begin : g_late_set
      assign sel_late_set[i] = late_set_of(pick_class[i*CLASS_BITS+:CLASS_BITS]);
    end
  endgenerate

  // Track result cycles and second read beats per port
  reg [ISSUE_WIDTH*BUSY_BITS-1:0] busy_next;

  always @(*) begin
    for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin
      busy_next[p*BUSY_BITS+:BUSY_BITS] = busy_reg[p*BUSY_BITS+:BUSY_BITS];
      for (l = 0; l < BUSY_BITS; l = l + 1) begin
        if (sel_any[p] && pick_due[p*DUE_BITS+:DUE_BITS] == l[DUE_BITS-1:0]) begin
          busy_next[p*BUSY_BITS+l] = 1'b1;
        end
      end
      busy_next[p*BUSY_BITS+:BUSY_BITS] = busy_next[p*BUSY_BITS+:BUSY_BITS] >> 1;
    end
  end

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

  // Issue-group register, with this cycle's flush applied
  reg [ISSUE_WIDTH-1:0] ar_valid_reg;
  reg [ISSUE_WIDTH*ENTRY_BITS-1:0] ar_entry_reg;
  reg [ISSUE_WIDTH*THREAD_BITS-1:0] ar_thread_reg;
  reg [ISSUE_WIDTH*ROB_BITS-1:0] ar_rob_reg;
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

  wire [ISSUE_WIDTH-1:0] ar_valid_next = sel_any & ~sel_removed;

  // Count the micro-ops entering arbitration
  reg [COUNT_BITS-1:0] selected_count;

  always @(*) begin
    selected_count = {COUNT_BITS{1'b0}};
    for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin
      selected_count = selected_count + {{(COUNT_BITS - 1) {1'b0}}, ar_valid_next[p]};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      ar_valid_reg <= {ISSUE_WIDTH{1'b0}};
      perf_selected_reg <= {COUNT_BITS{1'b0}};
    end else begin
      ar_valid_reg <= ar_valid_next;
      perf_selected_reg <= selected_count;
    end
  end

  always @(posedge clk) begin
    ar_entry_reg <= pick_entry;
    ar_thread_reg <= pick_thread;
    ar_rob_reg <= pick_rob;
    ar_opcode_reg <= pick_opcode;
    ar_class_reg <= pick_class;
    ar_src0_valid_reg <= pick_src0_valid;
    ar_src0_tag_reg <= pick_src0_tag;
    ar_src1_valid_reg <= pick_src1_valid;
    ar_src1_tag_reg <= pick_src1_tag;
    ar_dest_valid_reg <= pick_dest_valid;
    ar_dest_tag_reg <= pick_dest_tag;
    ar_two_beat_reg <= pick_two_beat;
    ar_spec_reg <= pick_spec;
    ar_spec_self_reg <= pick_self;
    ar_older_reg <= group_older;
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
  reg [ISSUE_WIDTH-1:0] pass_set_bits;
  reg [ISSUE_WIDTH*TAG_BITS-1:0] pass_tag_bits;
  reg [CLASS_BITS-1:0] pass_class;
  reg [ENTRY_BITS-1:0] pass_entry;

  always @(*) begin
    for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin
      pass_entry = rd_entry[p*ENTRY_BITS+:ENTRY_BITS];
      pass_class = entry_class[pass_entry*CLASS_BITS+:CLASS_BITS];
      pass_set_bits[p] = rd_pass[p] & entry_dest_valid[pass_entry]
          & (pass_class != CLASS_LOAD) & ~late_set_of(pass_class);
      pass_tag_bits[p*TAG_BITS+:TAG_BITS] = entry_dest_tag[pass_entry*TAG_BITS+:TAG_BITS];
    end
  end

  assign pass_set = pass_set_bits;
  assign pass_tag = pass_tag_bits;

  // Decode kills and departures for the guard, counting a free entry as gone
  reg [IQ_ENTRIES-1:0] entry_killed;
  reg [IQ_ENTRIES-1:0] entry_leave;

  always @(*) begin
    entry_killed = {IQ_ENTRIES{1'b0}};
    entry_leave  = entry_flush | ~entry_valid;
    for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin
      if (ar_kill[p]) begin
        entry_killed[ar_entry_reg[p*ENTRY_BITS+:ENTRY_BITS]] = 1'b1;
      end
      if (rd_kill[p]) begin
        entry_killed[rd_entry[p*ENTRY_BITS+:ENTRY_BITS]] = 1'b1;
      end
      if (rd_pass[p]) begin
        entry_leave[rd_entry[p*ENTRY_BITS+:ENTRY_BITS]] = 1'b1;
      end
    end
  end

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
