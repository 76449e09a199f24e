// Dispatch port binding

module pyr_sched_bind #(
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
    input wire [ISSUE_WIDTH-1:0] s_disp_valid,
    input wire [ISSUE_WIDTH*((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] s_disp_thread,
    input wire [ISSUE_WIDTH*ROB_BITS-1:0] s_disp_rob,
    input wire [ISSUE_WIDTH*2-1:0] s_disp_class,
    input wire [ISSUE_WIDTH-1:0] s_disp_src0_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] s_disp_src0_tag,
    input wire [ISSUE_WIDTH-1:0] s_disp_src1_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] s_disp_src1_tag,
    input wire s_flush_valid,
    input wire [((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] s_flush_thread,
    input wire [ROB_BITS-1:0] s_flush_rob,
    input wire [ISSUE_WIDTH*$clog2(IQ_ENTRIES+1)-1:0] port_count,
    output wire [ISSUE_WIDTH*$clog2(ISSUE_WIDTH)-1:0] disp_port,
    output wire [ISSUE_WIDTH-1:0] disp_two_beat
);

  `include "pyr_defs.vh"

  integer k;
  integer p;

  localparam MIXED_PORTS = pyr_mixed_ports(ISSUE_WIDTH);

  // Drop slots that this cycle's flush removes
  wire [ISSUE_WIDTH-1:0] slot_flush;
  wire [ISSUE_WIDTH-1:0] slot_live = s_disp_valid & ~slot_flush;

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
      .ITEMS(ISSUE_WIDTH)
  ) u_slot_flush (
      .flush_valid(s_flush_valid),
      .flush_thread(s_flush_thread),
      .flush_rob(s_flush_rob),
      .item_thread(s_disp_thread),
      .item_rob(s_disp_rob),
      .item_flush(slot_flush)
  );

  // Mark two-beat reads
  reg [ISSUE_WIDTH-1:0] two_beat;

  always @(*) begin
    for (k = 0; k < ISSUE_WIDTH; k = k + 1) begin
      two_beat[k] = (TWO_BEAT == 1) && s_disp_src0_valid[k] && s_disp_src1_valid[k]
          && (s_disp_src0_tag[k*TAG_BITS+:TAG_BITS] != s_disp_src1_tag[k*TAG_BITS+:TAG_BITS])
          && (s_disp_src0_tag[k*TAG_BITS+:BANK_BITS] == s_disp_src1_tag[k*TAG_BITS+:BANK_BITS]);
    end
  end

  // Bind each slot to the least loaded port of its class
  reg [ISSUE_WIDTH*PORT_BITS-1:0] bound_port;

  generate
    if (MIXED_PORTS == 0) begin : g_bind_rank
      localparam SUM_BITS = $clog2(ISSUE_WIDTH * ISSUE_WIDTH + 1);
      localparam LEVEL_BITS = OCCUPANCY_BITS + 2;
      localparam SPAN = 2 * ISSUE_WIDTH;
      localparam [LEVEL_BITS-1:0] LEVEL_WIDTH = ISSUE_WIDTH[LEVEL_BITS-1:0];
      localparam [LEVEL_BITS-1:0] LEVEL_SPAN = SPAN[LEVEL_BITS-1:0];
      localparam [SUM_BITS-1:0] GAP_WIDTH = ISSUE_WIDTH[SUM_BITS-1:0];
      localparam [SUM_BITS-1:0] GAP_SPAN = SPAN[SUM_BITS-1:0];

      // Compare each pair of ports of a class once. The gap is the count of
      // port p less that of port q, plus one when q is the lower port, held
      // as an offset of W and clamped to 0..2W.
      reg [ISSUE_WIDTH*ISSUE_WIDTH*SUM_BITS-1:0] gap;
      reg [LEVEL_BITS-1:0] level;
      reg [LEVEL_BITS-1:0] other;
      integer q;

      always @(*) begin
        gap = {ISSUE_WIDTH * ISSUE_WIDTH * SUM_BITS{1'b0}};
        for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin
          for (q = 0; q < ISSUE_WIDTH; q = q + 1) begin
            level = {2'b00, port_count[p*OCCUPANCY_BITS+:OCCUPANCY_BITS]} + LEVEL_WIDTH;
            if (q < p) begin
              level = level + 1'b1;
            end
            other = {2'b00, port_count[q*OCCUPANCY_BITS+:OCCUPANCY_BITS]};
            if (level >= other + LEVEL_SPAN) begin
              gap[(p*ISSUE_WIDTH+q)*SUM_BITS+:SUM_BITS] = GAP_SPAN;
            end else if (level > other) begin
              gap[(p*ISSUE_WIDTH+q)*SUM_BITS+:SUM_BITS] = level[SUM_BITS-1:0] - other[SUM_BITS-1:0];
            end
          end
        end
      end

      // Find the port of every pick of a class. Successive picks of one class
      // walk the levels (count + j, port) in order, so pick r lands on port p
      // at level count_p + j when exactly r levels of the other ports of the
      // class lie below it.
      reg [ISSUE_WIDTH*ISSUE_WIDTH-1:0] pick_port;
      reg [SUM_BITS-1:0] below;
      reg [SUM_BITS-1:0] reach;
      integer j;
      integer r;

      always @(*) begin
        pick_port = {ISSUE_WIDTH * ISSUE_WIDTH{1'b0}};
        for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin
          for (j = 0; j < ISSUE_WIDTH; j = j + 1) begin
            below = j[SUM_BITS-1:0];
            for (q = 0; q < ISSUE_WIDTH; q = q + 1) begin
              if (q != p && PORT_CLASSES[q*MASK_BITS+:MASK_BITS]
                  == PORT_CLASSES[p*MASK_BITS+:MASK_BITS]) begin
                reach = gap[(p*ISSUE_WIDTH+q)*SUM_BITS+:SUM_BITS] + j[SUM_BITS-1:0];
                if (reach >= GAP_SPAN) begin
                  below = below + GAP_WIDTH;
                end else if (reach > GAP_WIDTH) begin
                  below = below + reach - GAP_WIDTH;
                end
              end
            end
            for (r = 0; r < ISSUE_WIDTH; r = r + 1) begin
              if (below == r[SUM_BITS-1:0]) begin
                pick_port[p*ISSUE_WIDTH+r] = 1'b1;
              end
            end
          end
        end
      end

      // Rank each slot among the valid lower slots of its class
      reg [  PORT_BITS-1:0] rank;
      reg [ISSUE_WIDTH-1:0] pick_row;

      always @(*) begin
        for (k = 0; k < ISSUE_WIDTH; k = k + 1) begin
          rank = {PORT_BITS{1'b0}};
          for (j = 0; j < k; j = j + 1) begin
            if (slot_live[j] && s_disp_class[j*CLASS_BITS+:CLASS_BITS]
                == s_disp_class[k*CLASS_BITS+:CLASS_BITS]) begin
              rank = rank + 1'b1;
            end
          end
          bound_port[k*PORT_BITS+:PORT_BITS] = {PORT_BITS{1'b0}};
          for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin
            pick_row = pick_port[p*ISSUE_WIDTH+:ISSUE_WIDTH];
            if (pyr_carries(p, s_disp_class[k*CLASS_BITS+:CLASS_BITS]) && pick_row[rank]) begin
              bound_port[k*PORT_BITS+:PORT_BITS] = p[PORT_BITS-1:0];
            end
          end
        end
      end
    end else begin : g_bind_chain
      // A port shared by classes links the picks of all slots, so they are
      // made one after another. The shipped builds of this kind are at most
      // four wide.
      reg [ISSUE_WIDTH*OCCUPANCY_BITS-1:0] load_level;
      reg found;
      reg [PORT_BITS-1:0] best;

      always @(*) begin
        load_level = port_count;
        for (k = 0; k < ISSUE_WIDTH; k = k + 1) begin
          found = 1'b0;
          best  = {PORT_BITS{1'b0}};
          for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin
            if (pyr_carries(
                    p, s_disp_class[k*CLASS_BITS+:CLASS_BITS]
                ) && (!found || load_level[p*OCCUPANCY_BITS+:OCCUPANCY_BITS] <
                      load_level[best*OCCUPANCY_BITS+:OCCUPANCY_BITS])) begin
              found = 1'b1;
              best  = p[PORT_BITS-1:0];
            end
          end
          bound_port[k*PORT_BITS+:PORT_BITS] = best;
          if (slot_live[k]) begin
            load_level[best*OCCUPANCY_BITS+:OCCUPANCY_BITS] =
                load_level[best*OCCUPANCY_BITS+:OCCUPANCY_BITS] + 1'b1;
          end
        end
      end
    end
  endgenerate

  assign disp_port = bound_port;
  assign disp_two_beat = two_beat;

endmodule
