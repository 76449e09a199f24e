// Bank read port assignment

module pyr_arb_read #(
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
    input wire [ISSUE_WIDTH-1:0] live,
    input wire [ISSUE_WIDTH-1:0] src0_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] src0_tag,
    input wire [ISSUE_WIDTH-1:0] src1_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] src1_tag,
    input wire [ISSUE_WIDTH-1:0] two_beat,
    input wire [2*ISSUE_WIDTH-1:0] skip,
    input wire [ISSUE_WIDTH*ISSUE_WIDTH-1:0] older,
    input wire [BANKS-1:0] bank_busy,
    output wire [ISSUE_WIDTH-1:0] read_conflict,
    output reg [BANKS*READ_PORTS-1:0] bank_read_en,
    output reg [BANKS*READ_PORTS*$clog2(PREGS/BANKS)-1:0] bank_read_row,
    output wire [2*ISSUE_WIDTH-1:0] slot_read,
    output reg [2*ISSUE_WIDTH*$clog2(BANKS*READ_PORTS)-1:0] slot_port,
    output wire [ISSUE_WIDTH-1:0] beat_read,
    output reg [BANKS-1:0] beat_busy
);

  `include "pyr_defs.vh"

  localparam PAIRS = OPERANDS * OPERANDS;

  // Operand fields, slot 2p+s
  wire [OPERANDS*TAG_BITS-1:0] tag;
  wire [OPERANDS*BANKS-1:0] bank_hit;
  wire [OPERANDS-1:0] skip_used = (BYPASS_SKIP != 0) ? skip : {OPERANDS{1'b0}};
  wire [OPERANDS-1:0] reader;

  genvar p;
  genvar s;
  genvar q;
  genvar t;
  genvar b;
  genvar k;
  generate
    for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin : g_port
      assign tag[2*p*TAG_BITS+:TAG_BITS] = src0_tag[p*TAG_BITS+:TAG_BITS];
      assign tag[(2*p+1)*TAG_BITS+:TAG_BITS] = src1_tag[p*TAG_BITS+:TAG_BITS];
      assign reader[2*p] = live[p] & src0_valid[p] & ~skip_used[2*p];

      // Leave source 1 of a two-beat read to the second beat
      assign reader[2*p+1] = live[p] & src1_valid[p] & ~skip_used[2*p+1] & ~two_beat[p];
      assign beat_read[p] = live[p] & src1_valid[p] & ~skip_used[2*p+1] & two_beat[p];
    end

    for (p = 0; p < OPERANDS; p = p + 1) begin : g_bank
      for (b = 0; b < BANKS; b = b + 1) begin : g_hit
        assign bank_hit[p*BANKS+b] = (tag[p*TAG_BITS+:BANK_BITS] == b);
      end
    end
  endgenerate

  // Pair matrices, bit o*OPERANDS+e compares operand o with operand e
  wire [PAIRS-1:0] earlier;
  wire [PAIRS-1:0] same_bank;
  wire [PAIRS-1:0] share_pair;

  generate
    for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin : g_row_port
      for (s = 0; s < 2; s = s + 1) begin : g_row_source
        for (q = 0; q < ISSUE_WIDTH; q = q + 1) begin : g_column_port
          for (t = 0; t < 2; t = t + 1) begin : g_column_source
            wire [TAG_BITS-1:0] row_tag = tag[(2*p+s)*TAG_BITS+:TAG_BITS];
            wire [TAG_BITS-1:0] column_tag = tag[(2*q+t)*TAG_BITS+:TAG_BITS];
            wire precedes;
            wire share_allowed;

            if (p == q) begin : g_same_port
              assign precedes = (t < s);
              assign share_allowed = precedes;
            end else begin : g_other_port
              assign precedes = older[q*ISSUE_WIDTH+p];
              assign share_allowed = (READ_SHARE != 0) & precedes;
            end

            assign earlier[(2*p+s)*OPERANDS+2*q+t] = precedes;
            assign same_bank[(2*p+s)*OPERANDS+2*q+t] =
                (row_tag[BANK_BITS-1:0] == column_tag[BANK_BITS-1:0]);
            assign share_pair[(2*p+s)*OPERANDS+2*q+t] = share_allowed & (row_tag == column_tag);
          end
        end
      end
    end
  endgenerate

  // Share the first read of a tag
  wire [OPERANDS-1:0] shared;
  wire [OPERANDS-1:0] demand;

  generate
    for (p = 0; p < OPERANDS; p = p + 1) begin : g_share
      assign shared[p] = reader[p] & |(share_pair[p*OPERANDS+:OPERANDS] & reader);
    end
  endgenerate

  assign demand = reader & ~shared;

  // Rank demands per bank
  //
  // Every operand counts the earlier demands of its bank in a tree of
  // thermometer codes that saturate at READ_PORTS (bit j set: more than j
  // ahead). An adder chain here was the longest path of the stage.
  function [READ_PORTS-1:0] merge_count;
    input [READ_PORTS-1:0] left;
    input [READ_PORTS-1:0] right;
    integer total;
    integer split;
    reg [READ_PORTS:0] left_at_least;
    reg [READ_PORTS:0] right_at_least;
    begin
      left_at_least = {left, 1'b1};
      right_at_least = {right, 1'b1};
      merge_count = {READ_PORTS{1'b0}};
      for (total = 1; total <= READ_PORTS; total = total + 1) begin
        for (split = 0; split <= total; split = split + 1) begin
          merge_count[total-1] = merge_count[total-1] |
              (left_at_least[split] & right_at_least[total-split]);
        end
      end
    end
  endfunction

  localparam RANK_LEAVES = 1 << $clog2(OPERANDS);
  localparam RANK_NODES = 2 * RANK_LEAVES - 1;
  localparam [READ_PORTS-1:0] COUNT_ONE = 1;

  wire [OPERANDS*READ_PORTS-1:0] ahead;
  wire [OPERANDS*READ_PORTS-1:0] place;
  wire [OPERANDS-1:0] root_grant;
  wire [OPERANDS*BANKS*READ_PORTS-1:0] port_hit;

  generate
    for (p = 0; p < OPERANDS; p = p + 1) begin : g_rank
      wire [RANK_NODES*READ_PORTS-1:0] node;
      wire [READ_PORTS:0] at_least = {ahead[p*READ_PORTS+:READ_PORTS], 1'b1};
      wire busy = |(bank_hit[p*BANKS+:BANKS] & bank_busy);

      for (t = 0; t < RANK_LEAVES; t = t + 1) begin : g_leaf
        if (t < OPERANDS) begin : g_operand
          assign node[(RANK_LEAVES-1+t)*READ_PORTS+:READ_PORTS] =
              (earlier[p*OPERANDS+t] & same_bank[p*OPERANDS+t] & demand[t]) ?
              COUNT_ONE : {READ_PORTS{1'b0}};
        end else begin : g_pad
          assign node[(RANK_LEAVES-1+t)*READ_PORTS+:READ_PORTS] = {READ_PORTS{1'b0}};
        end
      end

      for (t = 0; t < RANK_LEAVES - 1; t = t + 1) begin : g_node
        assign node[t*READ_PORTS+:READ_PORTS] = merge_count(
            node[(2*t+1)*READ_PORTS+:READ_PORTS], node[(2*t+2)*READ_PORTS+:READ_PORTS]
        );
      end

      assign ahead[p*READ_PORTS+:READ_PORTS] = node[0+:READ_PORTS];

      // Grant ports to the leading demands of each bank
      assign root_grant[p] = demand[p] & ~ahead[p*READ_PORTS+READ_PORTS-1] & ~busy;

      for (k = 0; k < READ_PORTS; k = k + 1) begin : g_place
        assign place[p*READ_PORTS+k] = root_grant[p] & at_least[k] & ~at_least[k+1];
      end

      for (b = 0; b < BANKS; b = b + 1) begin : g_bank_port
        for (k = 0; k < READ_PORTS; k = k + 1) begin : g_port_hit
          assign port_hit[(p*BANKS+b)*READ_PORTS+k] =
              place[p*READ_PORTS+k] & bank_hit[p*BANKS+b];
        end
      end
    end
  endgenerate

  // Drive bank ports and rows
  always @* begin : drive_bank_ports
    integer o;
    integer index;
    bank_read_en  = {BANKS * READ_PORTS{1'b0}};
    bank_read_row = {BANKS * READ_PORTS * ROW_BITS{1'b0}};
    for (index = 0; index < BANK_PORTS; index = index + 1) begin
      for (o = 0; o < OPERANDS; o = o + 1) begin
        if (port_hit[o*BANK_PORTS+index]) begin
          bank_read_en[index] = 1'b1;
          bank_read_row[index*ROW_BITS+:ROW_BITS] = bank_read_row[index*ROW_BITS+:ROW_BITS] |
              tag[o*TAG_BITS+BANK_BITS+:ROW_BITS];
        end
      end
    end
  end

  // Encode the port of every granted read
  //
  // The bank part of the port number comes straight from the tag, so only
  // the place in the bank waits for the rank.
  wire [OPERANDS*BANK_PORT_BITS-1:0] root_port;

  generate
    for (p = 0; p < OPERANDS; p = p + 1) begin : g_root_port
      wire [BANKS*BANK_PORT_BITS-1:0] base_term;
      wire [READ_PORTS*BANK_PORT_BITS-1:0] port_term;
      reg [BANK_PORT_BITS-1:0] base;
      reg [BANK_PORT_BITS-1:0] code;

      for (b = 0; b < BANKS; b = b + 1) begin : g_base
        localparam integer BASE_NUMBER = b * READ_PORTS;
        localparam [BANK_PORT_BITS-1:0] BASE = BASE_NUMBER[BANK_PORT_BITS-1:0];
        assign base_term[b*BANK_PORT_BITS+:BANK_PORT_BITS] =
            {BANK_PORT_BITS{bank_hit[p*BANKS+b]}} & BASE;
      end

      for (k = 0; k < READ_PORTS; k = k + 1) begin : g_port
        localparam [BANK_PORT_BITS-1:0] PLACE = k;
        assign port_term[k*BANK_PORT_BITS+:BANK_PORT_BITS] =
            {BANK_PORT_BITS{place[p*READ_PORTS+k]}} & (base + PLACE);
      end

      always @* begin : merge_terms
        integer term;
        base = {BANK_PORT_BITS{1'b0}};
        code = {BANK_PORT_BITS{1'b0}};
        for (term = 0; term < BANKS; term = term + 1) begin
          base = base | base_term[term*BANK_PORT_BITS+:BANK_PORT_BITS];
        end
        for (term = 0; term < READ_PORTS; term = term + 1) begin
          code = code | port_term[term*BANK_PORT_BITS+:BANK_PORT_BITS];
        end
      end

      assign root_port[p*BANK_PORT_BITS+:BANK_PORT_BITS] = code;
    end
  endgenerate

  // Give each sharer the grant and port of its root
  wire [OPERANDS-1:0] granted;

  generate
    for (p = 0; p < OPERANDS; p = p + 1) begin : g_sharer
      wire [OPERANDS-1:0] root = share_pair[p*OPERANDS+:OPERANDS] & demand;
      assign granted[p] = root_grant[p] | (shared[p] & |(root & root_grant));
    end
  endgenerate

  always @* begin : select_slot_port
    integer o;
    integer e;
    reg [BANK_PORT_BITS-1:0] code;
    for (o = 0; o < OPERANDS; o = o + 1) begin
      code = root_port[o*BANK_PORT_BITS+:BANK_PORT_BITS];
      for (e = 0; e < OPERANDS; e = e + 1) begin
        if (shared[o] & share_pair[o*OPERANDS+e] & demand[e]) begin
          code = code | root_port[e*BANK_PORT_BITS+:BANK_PORT_BITS];
        end
      end
      slot_port[o*BANK_PORT_BITS+:BANK_PORT_BITS] = code;
    end
  end

  assign slot_read = granted;

  // Reserve second-beat ports
  wire [ISSUE_WIDTH-1:0] beat_lost;

  generate
    for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin : g_beat
      wire [BANKS-1:0] beat_bank = bank_hit[(2*p+1)*BANKS+:BANKS];
      wire [ISSUE_WIDTH-1:0] rival;

      for (q = 0; q < ISSUE_WIDTH; q = q + 1) begin : g_rival
        if (q == p) begin : g_self
          assign rival[q] = 1'b0;
        end else begin : g_other
          assign rival[q] = beat_read[q] & older[q*ISSUE_WIDTH+p] &
              |(bank_hit[(2*q+1)*BANKS+:BANKS] & beat_bank);
        end
      end

      assign beat_lost[p] = beat_read[p] & |rival;
    end
  endgenerate

  // Keep the port for second beats whose first beat got its ports
  always @* begin : mark_beat_busy
    integer u;
    beat_busy = {BANKS{1'b0}};
    for (u = 0; u < ISSUE_WIDTH; u = u + 1) begin
      if (beat_read[u] && !read_conflict[u]) begin
        beat_busy = beat_busy | bank_hit[(2*u+1)*BANKS+:BANKS];
      end
    end
  end

  // Kill micro-ops with an operand left over
  generate
    for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin : g_conflict
      assign read_conflict[p] = (reader[2*p] & ~granted[2*p]) |
          (reader[2*p+1] & ~granted[2*p+1]) | beat_lost[p];
    end
  endgenerate

endmodule
