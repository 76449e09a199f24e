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
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] sel_tag,
    input wire [ISSUE_WIDTH*pyr_load_ports(PORT_CLASSES)*4-1:0] sel_spec,
    input wire [ISSUE_WIDTH*pyr_load_ports(PORT_CLASSES)*4-1:0] sel_spec_self,
    input wire [ISSUE_WIDTH*3-1:0] sel_due,
    input wire [ISSUE_WIDTH-1:0] sel_late_set,
    input wire [ISSUE_WIDTH*((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] sel_thread,
    input wire [ISSUE_WIDTH*ROB_BITS-1:0] sel_rob,

    // Producers leaving the read stage
    input wire [ISSUE_WIDTH-1:0] pass_set,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] pass_tag,

    // Repair
    input wire [ISSUE_WIDTH*2-1:0] wake_withdraw,
    input wire [ISSUE_WIDTH*(LAT_ALU > LAT_MUL ? (LAT_ALU > LAT_LOAD ? LAT_ALU : LAT_LOAD) : (LAT_MUL > LAT_LOAD ? LAT_MUL : LAT_LOAD))-1:0] bcast_cancel,
    input wire [pyr_load_ports(PORT_CLASSES)*4-1:0] spec_hit,
    input wire [pyr_load_ports(PORT_CLASSES)*4-1:0] spec_miss,

    // Fill broadcast
    input wire fill_bcast_valid,
    input wire [$clog2(PREGS)-1:0] fill_bcast_tag,
    input wire [((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] fill_bcast_thread,
    input wire [ROB_BITS-1:0] fill_bcast_rob,

    // Flush
    input wire s_flush_valid,
    input wire [((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] s_flush_thread,
    input wire [ROB_BITS-1:0] s_flush_rob,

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
  localparam FLUSH_ITEMS = PENDING + RECENT + SPEC_BITS + ISSUE_WIDTH + 1;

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

  reg [PREGS-1:0] written_reg;

  // Compare everything held with the flush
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
      .flush_valid(s_flush_valid),
      .flush_thread(s_flush_thread),
      .flush_rob(s_flush_rob),
      .item_thread({
        fill_bcast_thread, sel_thread, load_thread_reg, recent_thread_reg, pend_thread_reg
      }),
      .item_rob({fill_bcast_rob, sel_rob, load_rob_reg, recent_rob_reg, pend_rob_reg}),
      .item_flush(removed)
  );

  wire [PENDING-1:0] pend_removed = removed[PENDING-1:0];
  wire [RECENT-1:0] recent_removed = removed[PENDING+:RECENT];
  wire [SPEC_BITS-1:0] load_removed = removed[PENDING+RECENT+:SPEC_BITS];
  wire [ISSUE_WIDTH-1:0] sel_removed = removed[PENDING+RECENT+SPEC_BITS+:ISSUE_WIDTH];
  wire fill_removed = removed[FLUSH_ITEMS-1];

  // Drop cancelled, missed and flushed pending broadcasts
  reg [PENDING-1:0] pend_live;
  integer n;

  always @(*) begin
    for (n = 0; n < PENDING; n = n + 1) begin
      pend_live[n] = pend_valid_reg[n] & ~bcast_cancel[n] & ~pend_removed[n]
          & ~|(pend_spec_reg[n*SPEC_BITS+:SPEC_BITS] & spec_miss);
    end
  end

  // Drive the lanes. A pending broadcast and one from this cycle's select
  // never fall in the same cycle on one port, so the pending one steers the
  // mux and keeps the grant off its select input.
  reg [LANES-1:0] lane_valid_all;
  reg [LANES*TAG_BITS-1:0] lane_tag_all;
  reg [LANES*SPEC_BITS-1:0] lane_spec_all;
  reg [LANES-1:0] lane_record;
  reg [LANES*THREAD_BITS-1:0] lane_thread;
  reg [LANES*ROB_BITS-1:0] lane_rob;
  reg [ISSUE_WIDTH-1:0] lane_late_set;
  reg [ISSUE_WIDTH*SPEC_BITS-1:0] lane_self;
  integer p;

  always @(*) begin
    for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin
      if (!pend_live[p*CANCEL_SLOTS]) begin
        lane_valid_all[p] = sel_valid[p] & (sel_due[p*DUE_BITS+:DUE_BITS] == 0);
        lane_record[p] = lane_valid_all[p] & ~sel_removed[p];
        lane_tag_all[p*TAG_BITS+:TAG_BITS] = sel_tag[p*TAG_BITS+:TAG_BITS];
        lane_spec_all[p*SPEC_BITS+:SPEC_BITS] = sel_spec[p*SPEC_BITS+:SPEC_BITS];
        lane_thread[p*THREAD_BITS+:THREAD_BITS] = sel_thread[p*THREAD_BITS+:THREAD_BITS];
        lane_rob[p*ROB_BITS+:ROB_BITS] = sel_rob[p*ROB_BITS+:ROB_BITS];
        lane_late_set[p] = 1'b0;
        lane_self[p*SPEC_BITS+:SPEC_BITS] = {SPEC_BITS{1'b0}};
      end else begin
        lane_valid_all[p] = pend_live[p*CANCEL_SLOTS];
        lane_record[p] = pend_live[p*CANCEL_SLOTS];
        lane_tag_all[p*TAG_BITS+:TAG_BITS] = pend_tag_reg[p*CANCEL_SLOTS*TAG_BITS+:TAG_BITS];
        lane_spec_all[p*SPEC_BITS+:SPEC_BITS] =
            (pend_spec_reg[p*CANCEL_SLOTS*SPEC_BITS+:SPEC_BITS]
            | pend_self_reg[p*CANCEL_SLOTS*SPEC_BITS+:SPEC_BITS]) & ~spec_hit;
        lane_thread[p*THREAD_BITS+:THREAD_BITS] =
            pend_thread_reg[p*CANCEL_SLOTS*THREAD_BITS+:THREAD_BITS];
        lane_rob[p*ROB_BITS+:ROB_BITS] = pend_rob_reg[p*CANCEL_SLOTS*ROB_BITS+:ROB_BITS];
        lane_late_set[p] = pend_set_reg[p*CANCEL_SLOTS];
        lane_self[p*SPEC_BITS+:SPEC_BITS] = pend_self_reg[p*CANCEL_SLOTS*SPEC_BITS+:SPEC_BITS];
      end
    end
    lane_valid_all[FILL_LANE] = fill_bcast_valid;
    lane_record[FILL_LANE] = fill_bcast_valid & ~fill_removed;
    lane_tag_all[FILL_LANE*TAG_BITS+:TAG_BITS] = fill_bcast_tag;
    lane_spec_all[FILL_LANE*SPEC_BITS+:SPEC_BITS] = {SPEC_BITS{1'b0}};
    lane_thread[FILL_LANE*THREAD_BITS+:THREAD_BITS] = fill_bcast_thread;
    lane_rob[FILL_LANE*ROB_BITS+:ROB_BITS] = fill_bcast_rob;
  end

  assign lane_valid = lane_valid_all;
  assign lane_tag   = lane_tag_all;
  assign lane_spec  = lane_spec_all;

  // Shift pending broadcasts and add the new ones
  reg [PENDING-1:0] pend_valid_next;
  reg [PENDING*TAG_BITS-1:0] pend_tag_next;
  reg [PENDING*SPEC_BITS-1:0] pend_spec_next;
  reg [PENDING*SPEC_BITS-1:0] pend_self_next;
  reg [PENDING-1:0] pend_set_next;
  reg [PENDING*THREAD_BITS-1:0] pend_thread_next;
  reg [PENDING*ROB_BITS-1:0] pend_rob_next;
  integer d;

  always @(*) begin
    pend_valid_next = {PENDING{1'b0}};
    pend_tag_next = pend_tag_reg;
    pend_spec_next = pend_spec_reg;
    pend_self_next = pend_self_reg;
    pend_set_next = pend_set_reg;
    pend_thread_next = pend_thread_reg;
    pend_rob_next = pend_rob_reg;
    for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin
      for (d = 0; d + 1 < CANCEL_SLOTS; d = d + 1) begin
        n = p * CANCEL_SLOTS + d;
        pend_valid_next[n] = pend_live[n+1];
        pend_tag_next[n*TAG_BITS+:TAG_BITS] = pend_tag_reg[(n+1)*TAG_BITS+:TAG_BITS];
        pend_spec_next[n*SPEC_BITS+:SPEC_BITS] = pend_spec_reg[(n+1)*SPEC_BITS+:SPEC_BITS] & ~spec_hit;
        pend_self_next[n*SPEC_BITS+:SPEC_BITS] = pend_self_reg[(n+1)*SPEC_BITS+:SPEC_BITS];
        pend_set_next[n] = pend_set_reg[n+1];
        pend_thread_next[n*THREAD_BITS+:THREAD_BITS] = pend_thread_reg[(n+1)*THREAD_BITS+:THREAD_BITS];
        pend_rob_next[n*ROB_BITS+:ROB_BITS] = pend_rob_reg[(n+1)*ROB_BITS+:ROB_BITS];
      end
      for (d = 0; d < CANCEL_SLOTS; d = d + 1) begin
        n = p * CANCEL_SLOTS + d;
        if (sel_valid[p] && !sel_removed[p] && sel_due[p*DUE_BITS+:DUE_BITS] == d[DUE_BITS-1:0] + 1'b1) begin
          pend_valid_next[n] = 1'b1;
          pend_tag_next[n*TAG_BITS+:TAG_BITS] = sel_tag[p*TAG_BITS+:TAG_BITS];
          pend_spec_next[n*SPEC_BITS+:SPEC_BITS] = sel_spec[p*SPEC_BITS+:SPEC_BITS];
          pend_self_next[n*SPEC_BITS+:SPEC_BITS] = sel_spec_self[p*SPEC_BITS+:SPEC_BITS];
          pend_set_next[n] = sel_late_set[p];
          pend_thread_next[n*THREAD_BITS+:THREAD_BITS] = sel_thread[p*THREAD_BITS+:THREAD_BITS];
          pend_rob_next[n*ROB_BITS+:ROB_BITS] = sel_rob[p*ROB_BITS+:ROB_BITS];
        end
      end
    end
  end

  // Mask recent broadcasts by this cycle's withdrawals, misses and flush
  reg [RECENT-1:0] recent_live;
  integer l;
  integer a;

  always @(*) begin
    for (l = 0; l < LANES; l = l + 1) begin
      for (a = 1; a <= RECENT_AGES; a = a + 1) begin
        n = l * RECENT_AGES + a - 1;
        recent_live[n] = recent_valid_reg[n] & ~recent_removed[n]
            & ~|(recent_spec_reg[n*SPEC_BITS+:SPEC_BITS] & spec_miss);
        if (l < ISSUE_WIDTH && a <= WAKE_AGES) begin
          recent_live[n] = recent_live[n] & ~wake_withdraw[l*WAKE_AGES+a-1];
        end
      end
    end
  end

  // Age the recent broadcasts and record this cycle's
  reg [RECENT-1:0] recent_valid_next;
  reg [RECENT*TAG_BITS-1:0] recent_tag_next;
  reg [RECENT*SPEC_BITS-1:0] recent_spec_next;
  reg [RECENT*THREAD_BITS-1:0] recent_thread_next;
  reg [RECENT*ROB_BITS-1:0] recent_rob_next;

  always @(*) begin
    for (l = 0; l < LANES; l = l + 1) begin
      n = l * RECENT_AGES;
      recent_valid_next[n] = lane_record[l] & ~|(lane_spec_all[l*SPEC_BITS+:SPEC_BITS] & spec_miss);
      recent_tag_next[n*TAG_BITS+:TAG_BITS] = lane_tag_all[l*TAG_BITS+:TAG_BITS];
      recent_spec_next[n*SPEC_BITS+:SPEC_BITS] = lane_spec_all[l*SPEC_BITS+:SPEC_BITS] & ~spec_hit;
      recent_thread_next[n*THREAD_BITS+:THREAD_BITS] = lane_thread[l*THREAD_BITS+:THREAD_BITS];
      recent_rob_next[n*ROB_BITS+:ROB_BITS] = lane_rob[l*ROB_BITS+:ROB_BITS];
      for (a = 1; a < RECENT_AGES; a = a + 1) begin
        n = l * RECENT_AGES + a;
        recent_valid_next[n] = recent_live[n-1];
        recent_tag_next[n*TAG_BITS+:TAG_BITS] = recent_tag_reg[(n-1)*TAG_BITS+:TAG_BITS];
        recent_spec_next[n*SPEC_BITS+:SPEC_BITS] =
            recent_spec_reg[(n-1)*SPEC_BITS+:SPEC_BITS] & ~spec_hit;
        recent_thread_next[n*THREAD_BITS+:THREAD_BITS] =
            recent_thread_reg[(n-1)*THREAD_BITS+:THREAD_BITS];
        recent_rob_next[n*ROB_BITS+:ROB_BITS] = recent_rob_reg[(n-1)*ROB_BITS+:ROB_BITS];
      end
    end
  end

  // Record each load broadcast under its speculation slot
  reg [SPEC_BITS-1:0] load_valid_next;
  reg [SPEC_BITS*TAG_BITS-1:0] load_tag_next;
  reg [SPEC_BITS*THREAD_BITS-1:0] load_thread_next;
  reg [SPEC_BITS*ROB_BITS-1:0] load_rob_next;
  integer b;

  always @(*) begin
    load_valid_next = load_valid_reg & ~load_removed & ~spec_hit & ~spec_miss;
    load_tag_next = load_tag_reg;
    load_thread_next = load_thread_reg;
    load_rob_next = load_rob_reg;
    for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin
      for (b = 0; b < SPEC_BITS; b = b + 1) begin
        if (lane_record[p] && lane_self[p*SPEC_BITS+b]) begin
          load_valid_next[b] = 1'b1;
          load_tag_next[b*TAG_BITS+:TAG_BITS] = lane_tag_all[p*TAG_BITS+:TAG_BITS];
          load_thread_next[b*THREAD_BITS+:THREAD_BITS] = lane_thread[p*THREAD_BITS+:THREAD_BITS];
          load_rob_next[b*ROB_BITS+:ROB_BITS] = lane_rob[p*ROB_BITS+:ROB_BITS];
        end
      end
    end
  end

  // Set and clear the scoreboard. A dispatch clear wins because a set for
  // the same tag can only come from its previous, finished producer.
  reg [PREGS-1:0] written_next;
  integer r;

  always @(*) begin
    written_next = written_reg;
    for (r = 0; r < PREGS; r = r + 1) begin
      for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin
        if (pass_set[p] && pass_tag[p*TAG_BITS+:TAG_BITS] == r[TAG_BITS-1:0]) begin
          written_next[r] = 1'b1;
        end
        if (lane_record[p] && lane_late_set[p]
            && lane_tag_all[p*TAG_BITS+:TAG_BITS] == r[TAG_BITS-1:0]) begin
          written_next[r] = 1'b1;
        end
      end
      for (b = 0; b < SPEC_BITS; b = b + 1) begin
        if (load_valid_reg[b] && !load_removed[b] && spec_hit[b]
            && load_tag_reg[b*TAG_BITS+:TAG_BITS] == r[TAG_BITS-1:0]) begin
          written_next[r] = 1'b1;
        end
      end
      if (lane_record[FILL_LANE] && fill_bcast_tag == r[TAG_BITS-1:0]) begin
        written_next[r] = 1'b1;
      end
      for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin
        if (disp_write[p] && s_disp_dest_valid[p]
            && s_disp_dest_tag[p*TAG_BITS+:TAG_BITS] == r[TAG_BITS-1:0]) begin
          written_next[r] = 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      pend_valid_reg <= {PENDING{1'b0}};
      recent_valid_reg <= {RECENT{1'b0}};
      load_valid_reg <= {SPEC_BITS{1'b0}};
      written_reg <= {PREGS{1'b1}};
    end else begin
      pend_valid_reg <= pend_valid_next;
      recent_valid_reg <= recent_valid_next;
      load_valid_reg <= load_valid_next;
      written_reg <= written_next;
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
        reg in_group;
        reg [RECENT-1:0] hit;
        reg [SPEC_BITS-1:0] spec;
        reg [PORT_BITS-1:0] lane;
        reg [WAKE_AGES-1:0] age;
        integer j;
        integer m;
        integer x;

        // Find the source among this cycle's destinations and the recent broadcasts
        always @(*) begin
          in_group = 1'b0;
          for (j = 0; j < k; j = j + 1) begin
            if (s_disp_valid[j] && s_disp_dest_valid[j]
                && s_disp_dest_tag[j*TAG_BITS+:TAG_BITS] == tag) begin
              in_group = 1'b1;
            end
          end
          spec = {SPEC_BITS{1'b0}};
          lane = {PORT_BITS{1'b0}};
          age  = {WAKE_AGES{1'b0}};
          for (m = 0; m < LANES; m = m + 1) begin
            for (x = 1; x <= RECENT_AGES; x = x + 1) begin
              hit[m*RECENT_AGES+x-1] = recent_live[m*RECENT_AGES+x-1]
                  & (recent_tag_reg[(m*RECENT_AGES+x-1)*TAG_BITS+:TAG_BITS] == tag);
              if (hit[m*RECENT_AGES+x-1]) begin
                spec = spec | (recent_spec_reg[(m*RECENT_AGES+x-1)*SPEC_BITS+:SPEC_BITS] & ~spec_hit);
                if (m < ISSUE_WIDTH && x < WAKE_AGES) begin
                  lane   = lane | m[PORT_BITS-1:0];
                  age[x] = 1'b1;
                end
              end
            end
          end
        end

        wire settled = src_ready_all[OPERAND] | written_reg[tag];
        wire ready = ~src_valid_all[OPERAND] | (~in_group & (settled | (|hit)));
        wire use_match = src_valid_all[OPERAND] & ~in_group & ~settled;

        assign match_ready[OPERAND] = ready;
        assign match_spec[OPERAND*SPEC_BITS+:SPEC_BITS] = use_match ? spec : {SPEC_BITS{1'b0}};
        assign match_lane[OPERAND*PORT_BITS+:PORT_BITS] = use_match ? lane : {PORT_BITS{1'b0}};
        assign match_age[OPERAND*WAKE_AGES+:WAKE_AGES] = use_match ? age : {WAKE_AGES{1'b0}};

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
        reg caught;
        reg caught_port;
        reg [SPEC_BITS-1:0] catch_bits;
        reg [PORT_BITS-1:0] catch_from;

        always @(*) begin
          caught = 1'b0;
          caught_port = 1'b0;
          catch_bits = {SPEC_BITS{1'b0}};
          catch_from = {PORT_BITS{1'b0}};
          for (m = 0; m < LANES; m = m + 1) begin
            if (recent_live[m*RECENT_AGES]
                && recent_tag_reg[m*RECENT_AGES*TAG_BITS+:TAG_BITS]
                == wait_tag_reg[OPERAND*TAG_BITS+:TAG_BITS]) begin
              caught = 1'b1;
              catch_bits = catch_bits | (recent_spec_reg[m*RECENT_AGES*SPEC_BITS+:SPEC_BITS] & ~spec_hit);
              if (m < ISSUE_WIDTH) begin
                caught_port = 1'b1;
                catch_from  = catch_from | m[PORT_BITS-1:0];
              end
            end
          end
        end

        assign catch_valid[OPERAND] = wait_reg[OPERAND] & caught;
        assign catch_spec[OPERAND*SPEC_BITS+:SPEC_BITS] = catch_bits;
        assign catch_lane[OPERAND*PORT_BITS+:PORT_BITS] = catch_from;
        assign catch_age[OPERAND*WAKE_AGES+:WAKE_AGES] = caught_port ? CATCH_AGE : {WAKE_AGES{1'b0}};
      end
    end
  endgenerate

endmodule
