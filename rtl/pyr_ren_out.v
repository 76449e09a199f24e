// Source-ready stage and output queue

module pyr_ren_out #(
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

    // Renamed group
    input wire ren_keep,
    input wire [pyr_ren_index_bits(THREADS)-1:0] ren_thread,
    input wire [ROB_BITS-1:0] ren_rob,
    input wire [WIDTH-1:0] slot_valid,
    input wire [WIDTH*OP_BITS-1:0] s_ren_opcode,
    input wire [WIDTH*2-1:0] s_ren_class,
    input wire [WIDTH-1:0] src0_use,
    input wire [WIDTH*$clog2(PREGS)-1:0] src0_tag,
    input wire [WIDTH*WIDTH-1:0] src0_prod,
    input wire [WIDTH-1:0] src1_use,
    input wire [WIDTH*$clog2(PREGS)-1:0] src1_tag,
    input wire [WIDTH*WIDTH-1:0] src1_prod,
    input wire [WIDTH-1:0] dest_use,
    input wire [WIDTH*$clog2(PREGS)-1:0] new_tag,

    // Flush
    input wire flush_take,
    input wire [pyr_ren_index_bits(THREADS)-1:0] s_flush_thread,

    // Ready lookups
    output wire [WIDTH*$clog2(PREGS)-1:0] stage_src0_tag,
    output wire [WIDTH*$clog2(PREGS)-1:0] stage_src1_tag,
    input wire [WIDTH-1:0] stage_src0_table,
    input wire [WIDTH-1:0] stage_src1_table,

    // Written tags
    input wire [WR_LANES-1:0] s_wr_valid,
    input wire [WR_LANES*$clog2(PREGS)-1:0] s_wr_tag,

    // Ready term
    output wire out_room_next,

    // Dispatch
    output wire [WIDTH-1:0] m_disp_valid,
    input wire [THREADS-1:0] m_disp_ready,
    output wire [WIDTH*pyr_ren_index_bits(THREADS)-1:0] m_disp_thread,
    output wire [WIDTH*ROB_BITS-1:0] m_disp_rob,
    output wire [WIDTH*OP_BITS-1:0] m_disp_opcode,
    output wire [WIDTH*2-1:0] m_disp_class,
    output wire [WIDTH-1:0] m_disp_src0_valid,
    output wire [WIDTH*$clog2(PREGS)-1:0] m_disp_src0_tag,
    output wire [WIDTH-1:0] m_disp_src0_ready,
    output wire [WIDTH-1:0] m_disp_src1_valid,
    output wire [WIDTH*$clog2(PREGS)-1:0] m_disp_src1_tag,
    output wire [WIDTH-1:0] m_disp_src1_ready,
    output wire [WIDTH-1:0] m_disp_dest_valid,
    output wire [WIDTH*$clog2(PREGS)-1:0] m_disp_dest_tag
);

  `include "pyr_ren_defs.vh"

  // Queue entries, oldest first, then the stage group as the youngest item
  localparam ITEMS = OUT_GROUPS + 1;
  localparam KEPT_BITS = $clog2(ITEMS + 2);
  localparam [KEPT_BITS-1:0] KEPT_LIMIT = OUT_GROUPS - 1;
  localparam THREAD_SPAN = 1 << THREAD_BITS;

  // Group fields, each a vector over the slots
  localparam THREAD_AT = 0;
  localparam ROB_AT = THREAD_AT + THREAD_BITS;
  localparam OPCODE_AT = ROB_AT + WIDTH * ROB_BITS;
  localparam CLASS_AT = OPCODE_AT + WIDTH * OP_BITS;
  localparam SRC0_TAG_AT = CLASS_AT + WIDTH * CLASS_BITS;
  localparam SRC1_TAG_AT = SRC0_TAG_AT + WIDTH * TAG_BITS;
  localparam DEST_TAG_AT = SRC1_TAG_AT + WIDTH * TAG_BITS;
  localparam DATA_BITS = DEST_TAG_AT + WIDTH * TAG_BITS;

  // Group flags, W bits each, with the ready bits on top. A watched source is
  // valid and has no producer in its own group, so written lanes can set its
  // ready bit.
  localparam SLOT_AT = 0;
  localparam SRC0_VALID_AT = SLOT_AT + WIDTH;
  localparam SRC0_WATCH_AT = SRC0_VALID_AT + WIDTH;
  localparam SRC1_VALID_AT = SRC0_WATCH_AT + WIDTH;
  localparam SRC1_WATCH_AT = SRC1_VALID_AT + WIDTH;
  localparam DEST_VALID_AT = SRC1_WATCH_AT + WIDTH;
  localparam SRC0_READY_AT = DEST_VALID_AT + WIDTH;
  localparam SRC1_READY_AT = SRC0_READY_AT + WIDTH;
  localparam FLAG_BITS = SRC1_READY_AT + WIDTH;

  localparam QUEUE_SOURCES = OUT_GROUPS * WIDTH;

  genvar slot;
  genvar group;
  genvar item;
  genvar position;
  genvar source;
  genvar lane;
  genvar t;

  // Find the sources produced inside their own group
  wire [WIDTH-1:0] src0_inside;
  wire [WIDTH-1:0] src1_inside;

  generate
    for (slot = 0; slot < WIDTH; slot = slot + 1) begin : g_inside
      assign src0_inside[slot] = |src0_prod[slot*WIDTH+:WIDTH];
      assign src1_inside[slot] = |src1_prod[slot*WIDTH+:WIDTH];
    end
  endgenerate

  // Source-ready stage
  reg [WIDTH-1:0] stage_slot_reg;
  reg [WIDTH-1:0] stage_src0_valid_reg;
  reg [WIDTH-1:0] stage_src0_watch_reg;
  reg [WIDTH-1:0] stage_src1_valid_reg;
  reg [WIDTH-1:0] stage_src1_watch_reg;
  reg [WIDTH-1:0] stage_dest_valid_reg;
  reg [THREAD_BITS-1:0] stage_thread_reg;
  reg [ROB_BITS-1:0] stage_rob_reg;
  reg [WIDTH*OP_BITS-1:0] stage_opcode_reg;
  reg [WIDTH*CLASS_BITS-1:0] stage_class_reg;
  reg [WIDTH*TAG_BITS-1:0] stage_src0_tag_reg;
  reg [WIDTH*TAG_BITS-1:0] stage_src1_tag_reg;
  reg [WIDTH*TAG_BITS-1:0] stage_dest_tag_reg;

  wire [WIDTH-1:0] keep_slots = {WIDTH{ren_keep}};

  always @(posedge clk) begin
    if (rst) begin
      stage_slot_reg <= {WIDTH{1'b0}};
      stage_src0_valid_reg <= {WIDTH{1'b0}};
      stage_src0_watch_reg <= {WIDTH{1'b0}};
      stage_src1_valid_reg <= {WIDTH{1'b0}};
      stage_src1_watch_reg <= {WIDTH{1'b0}};
      stage_dest_valid_reg <= {WIDTH{1'b0}};
    end else begin
      stage_slot_reg <= keep_slots & slot_valid;
      stage_src0_valid_reg <= keep_slots & src0_use;
      stage_src0_watch_reg <= keep_slots & src0_use & ~src0_inside;
      stage_src1_valid_reg <= keep_slots & src1_use;
      stage_src1_watch_reg <= keep_slots & src1_use & ~src1_inside;
      stage_dest_valid_reg <= keep_slots & dest_use;
    end
  end

  always @(posedge clk) begin
    if (ren_keep) begin
      stage_thread_reg <= ren_thread;
      stage_rob_reg <= ren_rob;
      stage_opcode_reg <= s_ren_opcode;
      stage_class_reg <= s_ren_class;
      stage_src0_tag_reg <= src0_tag;
      stage_src1_tag_reg <= src1_tag;
      stage_dest_tag_reg <= new_tag;
    end
  end

  assign stage_src0_tag = stage_src0_tag_reg;
  assign stage_src1_tag = stage_src1_tag_reg;

  // Number the stage slots from the first ROB id of the group
  wire [WIDTH*ROB_BITS-1:0] stage_rob;

  generate
    for (slot = 0; slot < WIDTH; slot = slot + 1) begin : g_rob
      localparam [ROB_BITS-1:0] OFFSET = slot;

      assign stage_rob[slot*ROB_BITS+:ROB_BITS] = stage_rob_reg + OFFSET;
    end
  endgenerate

  // Look up the sources in this cycle's lanes
  // The tags are compared first and the lane valids applied last, in one
  // AND-OR next to the register, because the lanes arrive late from the
  // ROB.
  wire [WIDTH-1:0] stage_src0_written;
  wire [WIDTH-1:0] stage_src1_written;
  wire [QUEUE_SOURCES*TAG_BITS-1:0] queue_src0_tag;
  wire [QUEUE_SOURCES*TAG_BITS-1:0] queue_src1_tag;
  wire [QUEUE_SOURCES-1:0] queue_src0_written;
  wire [QUEUE_SOURCES-1:0] queue_src1_written;

  // Compare the stage sources with the lane tags, valids last
  generate
    for (slot = 0; slot < WIDTH; slot = slot + 1) begin : g_stage_written
      wire [WR_LANES-1:0] src0_match;
      wire [WR_LANES-1:0] src1_match;

      for (lane = 0; lane < WR_LANES; lane = lane + 1) begin : g_lane
        wire [TAG_BITS-1:0] tag = s_wr_tag[lane*TAG_BITS+:TAG_BITS];

        assign src0_match[lane] = tag == stage_src0_tag_reg[slot*TAG_BITS+:TAG_BITS];
        assign src1_match[lane] = tag == stage_src1_tag_reg[slot*TAG_BITS+:TAG_BITS];
      end

      assign stage_src0_written[slot] = stage_src0_table[slot] | |(src0_match & s_wr_valid);
      assign stage_src1_written[slot] = stage_src1_table[slot] | |(src1_match & s_wr_valid);
    end
  endgenerate

  // Pack the stage group with the ready bits of its lookup
  wire [DATA_BITS-1:0] stage_data;
  wire [FLAG_BITS-1:0] stage_flag;

  assign stage_data[THREAD_AT+:THREAD_BITS] = stage_thread_reg;
  assign stage_data[ROB_AT+:WIDTH*ROB_BITS] = stage_rob;
  assign stage_data[OPCODE_AT+:WIDTH*OP_BITS] = stage_opcode_reg;
  assign stage_data[CLASS_AT+:WIDTH*CLASS_BITS] = stage_class_reg;
  assign stage_data[SRC0_TAG_AT+:WIDTH*TAG_BITS] = stage_src0_tag_reg;
  assign stage_data[SRC1_TAG_AT+:WIDTH*TAG_BITS] = stage_src1_tag_reg;
  assign stage_data[DEST_TAG_AT+:WIDTH*TAG_BITS] = stage_dest_tag_reg;

  assign stage_flag[SLOT_AT+:WIDTH] = stage_slot_reg;
  assign stage_flag[SRC0_VALID_AT+:WIDTH] = stage_src0_valid_reg;
  assign stage_flag[SRC0_WATCH_AT+:WIDTH] = stage_src0_watch_reg;
  assign stage_flag[SRC1_VALID_AT+:WIDTH] = stage_src1_valid_reg;
  assign stage_flag[SRC1_WATCH_AT+:WIDTH] = stage_src1_watch_reg;
  assign stage_flag[DEST_VALID_AT+:WIDTH] = stage_dest_valid_reg;
  assign stage_flag[SRC0_READY_AT+:WIDTH] = stage_src0_watch_reg & stage_src0_written;
  assign stage_flag[SRC1_READY_AT+:WIDTH] = stage_src1_watch_reg & stage_src1_written;

  // Output queue
  reg  [OUT_GROUPS*DATA_BITS-1:0] queue_data_reg;
  reg  [OUT_GROUPS*FLAG_BITS-1:0] queue_flag_reg;

  // Set the ready bits of queued sources written in this cycle
  wire [OUT_GROUPS*FLAG_BITS-1:0] queue_flag;

  generate
    for (group = 0; group < OUT_GROUPS; group = group + 1) begin : g_queue
      wire [FLAG_BITS-1:0] flag = queue_flag_reg[group*FLAG_BITS+:FLAG_BITS];
      wire [WIDTH-1:0] src0_hit =
          flag[SRC0_WATCH_AT+:WIDTH] & queue_src0_written[group*WIDTH+:WIDTH];
      wire [WIDTH-1:0] src1_hit =
          flag[SRC1_WATCH_AT+:WIDTH] & queue_src1_written[group*WIDTH+:WIDTH];

      assign queue_src0_tag[group*WIDTH*TAG_BITS+:WIDTH*TAG_BITS] =
          queue_data_reg[group*DATA_BITS+SRC0_TAG_AT+:WIDTH*TAG_BITS];
      assign queue_src1_tag[group*WIDTH*TAG_BITS+:WIDTH*TAG_BITS] =
          queue_data_reg[group*DATA_BITS+SRC1_TAG_AT+:WIDTH*TAG_BITS];
      assign queue_flag[group*FLAG_BITS+:FLAG_BITS] =
          flag | {src1_hit, src0_hit, {SRC0_READY_AT{1'b0}}};
    end
  endgenerate

  // Compare the queued sources with the lane tags, valids last
  generate
    for (source = 0; source < QUEUE_SOURCES; source = source + 1) begin : g_queue_written
      wire [WR_LANES-1:0] src0_match;
      wire [WR_LANES-1:0] src1_match;

      for (lane = 0; lane < WR_LANES; lane = lane + 1) begin : g_lane
        wire [TAG_BITS-1:0] tag = s_wr_tag[lane*TAG_BITS+:TAG_BITS];

        assign src0_match[lane] = tag == queue_src0_tag[source*TAG_BITS+:TAG_BITS];
        assign src1_match[lane] = tag == queue_src1_tag[source*TAG_BITS+:TAG_BITS];
      end

      assign queue_src0_written[source] = |(src0_match & s_wr_valid);
      assign queue_src1_written[source] = |(src1_match & s_wr_valid);
    end
  endgenerate

  // Select the consumer ready bit of the head thread
  wire [THREAD_SPAN-1:0] thread_ready;

  generate
    if (THREAD_SPAN > THREADS) begin : g_pad
      assign thread_ready = {{(THREAD_SPAN - THREADS) {1'b0}}, m_disp_ready};
    end else begin : g_full
      assign thread_ready = m_disp_ready;
    end
  endgenerate

  wire [THREAD_BITS-1:0] head_thread = queue_data_reg[THREAD_AT+:THREAD_BITS];
  wire head_ready = thread_ready[head_thread];
  wire head_shown = queue_flag_reg[SLOT_AT] & head_ready;

  // Show the head group's slots of a ready thread
  // m_disp_ready passes straight to m_disp_valid, so the slots are decoded by
  // thread ahead of the edge and one AND-OR with the ready bits is left on
  // the path. The queue takes head_shown from its own select above, so that
  // these gates drive the port alone. Reset gates the valid bits, because the
  // queue still holds its groups in the first cycle of reset.
  reg [THREADS*WIDTH-1:0] head_show_reg;

  generate
    for (slot = 0; slot < WIDTH; slot = slot + 1) begin : g_show
      wire [THREADS-1:0] thread_show;

      for (t = 0; t < THREADS; t = t + 1) begin : g_thread
        assign thread_show[t] = head_show_reg[t*WIDTH+slot];
      end

      assign m_disp_valid[slot] = |(thread_show & m_disp_ready) & ~rst;
    end
  endgenerate

  assign m_disp_thread = {WIDTH{head_thread}};
  assign m_disp_rob = queue_data_reg[ROB_AT+:WIDTH*ROB_BITS];
  assign m_disp_opcode = queue_data_reg[OPCODE_AT+:WIDTH*OP_BITS];
  assign m_disp_class = queue_data_reg[CLASS_AT+:WIDTH*CLASS_BITS];
  assign m_disp_src0_valid = queue_flag_reg[SRC0_VALID_AT+:WIDTH];
  assign m_disp_src0_tag = queue_data_reg[SRC0_TAG_AT+:WIDTH*TAG_BITS];
  assign m_disp_src0_ready = queue_flag_reg[SRC0_READY_AT+:WIDTH];
  assign m_disp_src1_valid = queue_flag_reg[SRC1_VALID_AT+:WIDTH];
  assign m_disp_src1_tag = queue_data_reg[SRC1_TAG_AT+:WIDTH*TAG_BITS];
  assign m_disp_src1_ready = queue_flag_reg[SRC1_READY_AT+:WIDTH];
  assign m_disp_dest_valid = queue_flag_reg[DEST_VALID_AT+:WIDTH];
  assign m_disp_dest_tag = queue_data_reg[DEST_TAG_AT+:WIDTH*TAG_BITS];

  // Line up the queue entries and the stage group
  wire [ITEMS*DATA_BITS-1:0] item_data = {stage_data, queue_data_reg};
  wire [ITEMS*FLAG_BITS-1:0] item_flag = {stage_flag, queue_flag};

  // Keep every group that is neither shown nor flushed, and count the kept
  // groups below each item
  wire [ITEMS-1:0] item_keep;
  wire [(ITEMS+1)*KEPT_BITS-1:0] kept_below;

  assign kept_below[0+:KEPT_BITS] = {KEPT_BITS{1'b0}};

  generate
    for (item = 0; item < ITEMS; item = item + 1) begin : g_keep
      wire [THREAD_BITS-1:0] thread = item_data[item*DATA_BITS+THREAD_AT+:THREAD_BITS];
      wire flushed = flush_take & (thread == s_flush_thread);
      wire shown = (item == 0) ? head_shown : 1'b0;

      assign item_keep[item] = item_flag[item*FLAG_BITS+SLOT_AT] & ~flushed & ~shown;
      assign kept_below[(item+1)*KEPT_BITS+:KEPT_BITS] =
          kept_below[item*KEPT_BITS+:KEPT_BITS] + {{(KEPT_BITS - 1) {1'b0}}, item_keep[item]};
    end
  endgenerate

  // Offer room while the groups kept now, a group taken now and one more fit
  wire [KEPT_BITS-1:0] kept_total =
      kept_below[ITEMS*KEPT_BITS+:KEPT_BITS] + {{(KEPT_BITS - 1) {1'b0}}, ren_keep};

  assign out_room_next = kept_total <= KEPT_LIMIT;

  // Move each kept group down to the position of its count
  wire [OUT_GROUPS*DATA_BITS-1:0] queue_data_next;
  wire [OUT_GROUPS*FLAG_BITS-1:0] queue_flag_next;

  generate
    for (position = 0; position < OUT_GROUPS; position = position + 1) begin : g_move
      localparam [KEPT_BITS-1:0] RANK = position;

      wire [ITEMS-1:0] pick;
      reg [DATA_BITS-1:0] data;
      reg [FLAG_BITS-1:0] flag;
      integer from;

      // Leave out the older items, because a group never moves back
      for (item = 0; item < ITEMS; item = item + 1) begin : g_pick
        if (item < position) begin : g_older
          assign pick[item] = 1'b0;
        end else begin : g_candidate
          assign pick[item] = item_keep[item] & (kept_below[item*KEPT_BITS+:KEPT_BITS] == RANK);
        end
      end

      always @(*) begin
        data = {DATA_BITS{1'b0}};
        flag = {FLAG_BITS{1'b0}};
        for (from = 0; from < ITEMS; from = from + 1) begin
          data = data | ({DATA_BITS{pick[from]}} & item_data[from*DATA_BITS+:DATA_BITS]);
          flag = flag | ({FLAG_BITS{pick[from]}} & item_flag[from*FLAG_BITS+:FLAG_BITS]);
        end
      end

      assign queue_data_next[position*DATA_BITS+:DATA_BITS] = data;
      assign queue_flag_next[position*FLAG_BITS+:FLAG_BITS] = flag;
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      queue_flag_reg <= {(OUT_GROUPS * FLAG_BITS) {1'b0}};
    end else begin
      queue_flag_reg <= queue_flag_next;
    end
  end

  always @(posedge clk) begin
    queue_data_reg <= queue_data_next;
  end

  // Decode the next head group by thread
  wire [THREAD_BITS-1:0] head_thread_next = queue_data_next[THREAD_AT+:THREAD_BITS];
  wire [THREADS*WIDTH-1:0] head_show_next;

  generate
    for (t = 0; t < THREADS; t = t + 1) begin : g_head_show
      localparam [THREAD_BITS-1:0] INDEX = t;

      assign head_show_next[t*WIDTH+:WIDTH] =
          queue_flag_next[SLOT_AT+:WIDTH] & {WIDTH{head_thread_next == INDEX}};
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      head_show_reg <= {(THREADS * WIDTH) {1'b0}};
    end else begin
      head_show_reg <= head_show_next;
    end
  end

endmodule
