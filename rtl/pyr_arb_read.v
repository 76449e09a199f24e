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

  localparam RANK_BITS = $clog2(OPERANDS + READ_PORTS);
  localparam [RANK_BITS-1:0] RANK_LIMIT = READ_PORTS[RANK_BITS-1:0];
  localparam [RANK_BITS-1:0] RANK_ONE = 1;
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
  reg [OPERANDS*RANK_BITS-1:0] rank;

  always @* begin : count_rank
    integer o;
    integer e;
    reg [RANK_BITS-1:0] count;
    for (o = 0; o < OPERANDS; o = o + 1) begin
      count = {RANK_BITS{1'b0}};
      for (e = 0; e < OPERANDS; e = e + 1) begin
        if (earlier[o*OPERANDS+e] & same_bank[o*OPERANDS+e] & demand[e]) begin
          count = count + RANK_ONE;
        end
      end
      rank[o*RANK_BITS+:RANK_BITS] = count;
    end
  end

  // Grant ports to the leading demands of each bank
  wire [OPERANDS-1:0] root_grant;
  wire [OPERANDS*BANKS*READ_PORTS-1:0] port_hit;

  generate
    for (p = 0; p < OPERANDS; p = p + 1) begin : g_grant
      wire [RANK_BITS-1:0] position = rank[p*RANK_BITS+:RANK_BITS];
      wire busy = |(bank_hit[p*BANKS+:BANKS] & bank_busy);

      assign root_grant[p] = demand[p] & (position < RANK_LIMIT) & ~busy;

      for (b = 0; b < BANKS; b = b + 1) begin : g_bank_port
        for (k = 0; k < READ_PORTS; k = k + 1) begin : g_port_hit
          assign port_hit[(p*BANKS+b)*READ_PORTS+k] =
              root_grant[p] & bank_hit[p*BANKS+b] & (position == k);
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
  reg [OPERANDS*BANK_PORT_BITS-1:0] root_port;

  always @* begin : encode_root_port
    integer o;
    integer index;
    reg [BANK_PORT_BITS-1:0] code;
    for (o = 0; o < OPERANDS; o = o + 1) begin
      code = {BANK_PORT_BITS{1'b0}};
      for (index = 0; index < BANK_PORTS; index = index + 1) begin
        if (port_hit[o*BANK_PORTS+index]) begin
          code = code | index[BANK_PORT_BITS-1:0];
        end
      end
      root_port[o*BANK_PORT_BITS+:BANK_PORT_BITS] = code;
    end
  end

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
