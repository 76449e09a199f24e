// Free list

module pyr_ren_free #(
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

    // Pops of the renamed group
    input wire ren_keep,
    input wire [WIDTH-1:0] dest_use,
    input wire [WIDTH*WIDTH-1:0] dest_rank,
    output wire [WIDTH*$clog2(PREGS)-1:0] new_tag,

    // Pushes
    input wire [WIDTH-1:0] cmt_push_valid,
    input wire [WIDTH*$clog2(PREGS)-1:0] cmt_push_tag,
    input wire [2*WIDTH-1:0] rec_push_valid,
    input wire [2*WIDTH*$clog2(PREGS)-1:0] rec_push_tag,

    // Ready term
    output wire free_room_next
);

  `include "pyr_ren_defs.vh"

  // Position p lies in bank p mod BANKS, row p / BANKS. A power of two at
  // least WIDTH keeps the bank and row as bit fields of the position, and
  // the W tags at the head then come from W different banks.
  localparam BANK_BITS = SLOT_BITS;
  localparam BANKS = 1 << BANK_BITS;
  localparam ROWS = (FREE_DEPTH + BANKS - 1) / BANKS;
  localparam ROW_BITS = pyr_ren_index_bits(ROWS);
  localparam POSITIONS = ROWS * BANKS;
  localparam POS_BITS = ROW_BITS + BANK_BITS;

  // Push lanes, commit lanes first
  localparam PUSH_LANES = CMT_LANES + REC_LANES;
  localparam PUSH_BITS = $clog2(PUSH_LANES + 1);

  // Prefix count levels over the recovery lanes
  localparam REC_LEVELS = $clog2(REC_LANES);
  localparam REC_LAST = REC_LEVELS * REC_LANES;

  // Offset of a push from the first position of the tail's row. A distance
  // has one bit more, so that a target behind the first lane of a group
  // matches no offset.
  localparam REACH = BANKS - 1 + PUSH_LANES;
  localparam REACH_BITS = PUSH_BITS + 1;
  localparam DISTANCE_BITS = REACH_BITS + 1;
  localparam STEPS = (REACH + BANKS - 1) / BANKS;

  // Wide enough for a position or a count plus every push
  localparam POS_SUM_BITS = POS_BITS + 2;
  localparam COUNT_SUM_BITS = FREE_COUNT_BITS + 2;

  localparam TAIL_START = (FREE_DEPTH == POSITIONS) ? 0 : FREE_DEPTH;
  localparam [POS_BITS-1:0] TAIL_RESET = TAIL_START[POS_BITS-1:0];
  localparam [FREE_COUNT_BITS-1:0] COUNT_RESET = FREE_DEPTH[FREE_COUNT_BITS-1:0];
  localparam [POS_SUM_BITS-1:0] POSITION_LIMIT = POSITIONS[POS_SUM_BITS-1:0];
  localparam [POS_BITS-1:0] WRAP_STEP = POSITIONS[POS_BITS-1:0];
  localparam [COUNT_SUM_BITS-1:0] ROOM = WIDTH[COUNT_SUM_BITS-1:0];

  reg [POSITIONS*TAG_BITS-1:0] slot_tag_reg;
  wire [POSITIONS*TAG_BITS-1:0] slot_tag_next;
  wire [POSITIONS*TAG_BITS-1:0] slot_tag_reset;
  reg [POS_BITS-1:0] head_reg;
  wire [POS_BITS-1:0] head_next;
  // The tail has its own register, always equal to head + count, to keep an
  // adder off the push path.
  reg [POS_BITS-1:0] tail_reg;
  wire [POS_BITS-1:0] tail_next;
  reg [FREE_COUNT_BITS-1:0] count_reg;
  wire [FREE_COUNT_BITS-1:0] count_next;

  wire [BANK_BITS-1:0] head_bank = head_reg[BANK_BITS-1:0];
  wire [ROW_BITS-1:0] head_row = head_reg[POS_BITS-1:BANK_BITS];
  wire [BANK_BITS-1:0] tail_bank = tail_reg[BANK_BITS-1:0];
  wire [ROW_BITS-1:0] tail_row = tail_reg[POS_BITS-1:BANK_BITS];

  // Decode the head and tail rows
  wire [ROWS-1:0] head_row_hot;
  wire [ROWS-1:0] tail_row_hot;

  genvar b;
  genvar r;
  genvar s;
  genvar k;
  genvar l;
  genvar v;
  generate
    for (r = 0; r < ROWS; r = r + 1) begin : g_row_decode
      localparam [ROW_BITS-1:0] ROW = r;

      assign head_row_hot[r] = (head_row == ROW);
      assign tail_row_hot[r] = (tail_row == ROW);
    end
  endgenerate

  // Read one tag per bank, from the row after the head's for banks below it
  wire [BANKS*TAG_BITS-1:0] bank_tag;

  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_read
      wire [ROWS-1:0] read_hot;
      wire [ROWS*TAG_BITS-1:0] column;

      if (b == BANKS - 1) begin : g_last
        assign read_hot = head_row_hot;
      end else begin : g_later
        localparam [BANK_BITS-1:0] BANK = b;

        wire next_row = (BANK < head_bank);

        assign read_hot = next_row ? {head_row_hot[ROWS-2:0], head_row_hot[ROWS-1]} : head_row_hot;
      end

      for (r = 0; r < ROWS; r = r + 1) begin : g_column
        assign column[r*TAG_BITS+:TAG_BITS] = slot_tag_reg[(r*BANKS+b)*TAG_BITS+:TAG_BITS];
      end

      assign bank_tag[b*TAG_BITS+:TAG_BITS] = select_row(read_hot, column);
    end
  endgenerate

  // Rotate the banks so that entry k is the tag at head + k
  wire [WIDTH*TAG_BITS-1:0] window;

  generate
    for (k = 0; k < WIDTH; k = k + 1) begin : g_window
      localparam [BANK_BITS-1:0] STEP = k;

      wire [BANK_BITS-1:0] bank = head_bank + STEP;

      assign window[k*TAG_BITS+:TAG_BITS] = bank_tag[bank*TAG_BITS+:TAG_BITS];
    end
  endgenerate

  // Give each destination the window entry of its rank
  generate
    for (k = 0; k < WIDTH; k = k + 1) begin : g_new_tag
      assign new_tag[k*TAG_BITS+:TAG_BITS] = select_slot(dest_rank[k*WIDTH+:WIDTH], window);
    end
  endgenerate

  // Pop the group's destinations, never more than the tags held. The ready
  // rule already prevents that, and the clamp only keeps the state consistent.
  wire [COUNT_BITS-1:0] dest_count = count_ones(dest_use);
  wire [FREE_COUNT_BITS-1:0] dest_wide = {{(FREE_COUNT_BITS - COUNT_BITS) {1'b0}}, dest_count};
  wire too_few = (dest_wide > count_reg);
  wire [COUNT_BITS-1:0] pop_kept = too_few ? count_reg[COUNT_BITS-1:0] : dest_count;
  wire [COUNT_BITS-1:0] pop_count = ren_keep ? pop_kept : {COUNT_BITS{1'b0}};

  // Split the pushes into their two groups
  wire [PUSH_LANES-1:0] push_valid = {rec_push_valid, cmt_push_valid};
  wire [PUSH_LANES*TAG_BITS-1:0] push_tag = {rec_push_tag, cmt_push_tag};
  wire [REC_LANES-1:0] rec_valid = push_valid[PUSH_LANES-1:CMT_LANES];
  wire [PUSH_BITS-1:0] cmt_count = count_lanes(push_valid, CMT_LANES);

  // Count the recovery pushes up to each lane in a prefix tree of adds,
  // because their valids arrive late. The commit lanes keep a serial count.
  wire [(REC_LEVELS+1)*REC_LANES*PUSH_BITS-1:0] rec_prefix;

  generate
    for (l = 0; l < REC_LANES; l = l + 1) begin : g_rec_leaf
      assign rec_prefix[l*PUSH_BITS+:PUSH_BITS] = {{(PUSH_BITS - 1) {1'b0}}, rec_valid[l]};
    end

    for (v = 1; v <= REC_LEVELS; v = v + 1) begin : g_rec_level
      localparam HALF = 1 << (v - 1);
      localparam SOURCE = (v - 1) * REC_LANES;
      localparam RESULT = v * REC_LANES;

      for (l = 0; l < REC_LANES; l = l + 1) begin : g_lane
        wire [PUSH_BITS-1:0] own = rec_prefix[(SOURCE+l)*PUSH_BITS+:PUSH_BITS];

        if ((l / HALF) % 2 == 1) begin : g_add
          localparam BELOW = (l / HALF) * HALF - 1;

          assign rec_prefix[(RESULT+l)*PUSH_BITS+:PUSH_BITS] =
              own + rec_prefix[(SOURCE+BELOW)*PUSH_BITS+:PUSH_BITS];
        end else begin : g_pass
          assign rec_prefix[(RESULT+l)*PUSH_BITS+:PUSH_BITS] = own;
        end
      end
    end
  endgenerate

  wire [PUSH_BITS-1:0] rec_count = rec_prefix[(REC_LAST+REC_LANES-1)*PUSH_BITS+:PUSH_BITS];

  // Offset each push by the valid lanes below it in its group
  wire [PUSH_LANES*DISTANCE_BITS-1:0] push_offset;

  generate
    for (l = 0; l < PUSH_LANES; l = l + 1) begin : g_offset
      if (l < CMT_LANES) begin : g_cmt
        wire [PUSH_BITS-1:0] offset = count_lanes(push_valid, l);

        assign push_offset[l*DISTANCE_BITS+:DISTANCE_BITS] =
            {{(DISTANCE_BITS - PUSH_BITS) {1'b0}}, offset};
      end else if (l == CMT_LANES) begin : g_rec_first
        assign push_offset[l*DISTANCE_BITS+:DISTANCE_BITS] = {DISTANCE_BITS{1'b0}};
      end else begin : g_rec
        localparam BELOW = REC_LAST + l - CMT_LANES - 1;

        assign push_offset[l*DISTANCE_BITS+:DISTANCE_BITS] =
            {{(DISTANCE_BITS - PUSH_BITS) {1'b0}}, rec_prefix[BELOW*PUSH_BITS+:PUSH_BITS]};
      end
    end
  endgenerate

  // Start each group at the tail bank, the recovery group after the commit
  // pushes
  wire [DISTANCE_BITS-1:0] cmt_start = {{(DISTANCE_BITS - BANK_BITS) {1'b0}}, tail_bank};
  wire [DISTANCE_BITS-1:0] rec_start =
      cmt_start + {{(DISTANCE_BITS - PUSH_BITS) {1'b0}}, cmt_count};

  // Gather the pushes of each bank by row step past the tail's row
  wire [BANKS*STEPS-1:0] step_valid;
  wire [BANKS*STEPS*TAG_BITS-1:0] step_tag;

  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank_push
      for (s = 0; s < STEPS; s = s + 1) begin : g_step
        localparam [DISTANCE_BITS-1:0] TARGET = s * BANKS + b;

        // Compare the late recovery offsets with a distance found early
        wire [DISTANCE_BITS-1:0] cmt_distance = TARGET - cmt_start;
        wire [DISTANCE_BITS-1:0] rec_distance = TARGET - rec_start;
        wire [PUSH_LANES-1:0] hit;

        for (l = 0; l < PUSH_LANES; l = l + 1) begin : g_lane
          wire [DISTANCE_BITS-1:0] distance = (l < CMT_LANES) ? cmt_distance : rec_distance;

          assign hit[l] = push_valid[l] & (push_offset[l*DISTANCE_BITS+:DISTANCE_BITS] == distance);
        end

        assign step_valid[b*STEPS+s] = |hit;
        assign step_tag[(b*STEPS+s)*TAG_BITS+:TAG_BITS] = select_lane(hit, push_tag);
      end
    end
  endgenerate

  // Rotate the tail row by each step, wrapping at ROWS
  wire [STEPS*ROWS-1:0] step_row_hot;

  generate
    for (s = 0; s < STEPS; s = s + 1) begin : g_step_row
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        assign step_row_hot[s*ROWS+(r+s)%ROWS] = tail_row_hot[r];
      end
    end
  endgenerate

  // Write each position from the step that lands on its row
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_write_bank
      for (r = 0; r < ROWS; r = r + 1) begin : g_write_row
        localparam P = r * BANKS + b;
        localparam RESET_NUMBER = (P < FREE_DEPTH) ? THREADS * AREGS + P : 0;
        localparam [TAG_BITS-1:0] RESET_TAG = RESET_NUMBER[TAG_BITS-1:0];

        wire [STEPS-1:0] write_hit;

        for (s = 0; s < STEPS; s = s + 1) begin : g_hit
          assign write_hit[s] = step_valid[b*STEPS+s] & step_row_hot[s*ROWS+r];
        end

        wire [STEPS*TAG_BITS-1:0] bank_steps = step_tag[b*STEPS*TAG_BITS+:STEPS*TAG_BITS];

        wire [TAG_BITS-1:0] pushed = select_step(write_hit, bank_steps);

        assign slot_tag_next[P*TAG_BITS+:TAG_BITS] =
            (|write_hit) ? pushed : slot_tag_reg[P*TAG_BITS+:TAG_BITS];
        assign slot_tag_reset[P*TAG_BITS+:TAG_BITS] = RESET_TAG;
      end
    end
  endgenerate

  // Advance the head past the pops
  wire [POS_SUM_BITS-1:0] head_sum =
      {2'b00, head_reg} + {{(POS_SUM_BITS - COUNT_BITS) {1'b0}}, pop_count};

  assign head_next = wrap_position(head_sum);

  // Advance the tail past the pushes
  wire [PUSH_BITS-1:0] push_count = cmt_count + rec_count;
  wire [POS_SUM_BITS-1:0] tail_sum =
      {2'b00, tail_reg} + {{(POS_SUM_BITS - PUSH_BITS) {1'b0}}, push_count};

  assign tail_next = wrap_position(tail_sum);

  // Count the tags held before the recovery pushes, kept or not
  wire [COUNT_SUM_BITS-1:0] kept_wide = {{(COUNT_SUM_BITS - COUNT_BITS) {1'b0}}, pop_kept};
  wire [COUNT_SUM_BITS-1:0] cmt_wide = {{(COUNT_SUM_BITS - PUSH_BITS) {1'b0}}, cmt_count};
  wire [COUNT_SUM_BITS-1:0] held_idle = {2'b00, count_reg} + cmt_wide;
  wire [COUNT_SUM_BITS-1:0] held_kept = {2'b00, count_reg} - kept_wide + cmt_wide;
  wire [FREE_COUNT_BITS-1:0] held =
      ren_keep ? held_kept[FREE_COUNT_BITS-1:0] : held_idle[FREE_COUNT_BITS-1:0];

  // Add the recovery pushes
  wire [COUNT_SUM_BITS-1:0] rec_wide = {{(COUNT_SUM_BITS - PUSH_BITS) {1'b0}}, rec_count};

  assign count_next = held + rec_wide[FREE_COUNT_BITS-1:0];

  // Compare the recovery count with the tags short of W, with and without
  // the group's pops. The recovery count is too late for the whole sum and
  // compare, and ren_keep later still, so it only picks the result.
  wire room_idle = (rec_wide >= shortfall(held_idle));
  wire room_kept = (rec_wide >= shortfall(held_kept));

  assign free_room_next = ren_keep ? room_kept : room_idle;

  always @(posedge clk) begin
    if (rst) begin
      slot_tag_reg <= slot_tag_reset;
      head_reg <= {POS_BITS{1'b0}};
      tail_reg <= TAIL_RESET;
      count_reg <= COUNT_RESET;
    end else begin
      slot_tag_reg <= slot_tag_next;
      head_reg <= head_next;
      tail_reg <= tail_next;
      count_reg <= count_next;
    end
  end

  // Wrap a position sum once at POSITIONS
  function [POS_BITS-1:0] wrap_position;
    input [POS_SUM_BITS-1:0] sum;
    begin
      wrap_position = sum[POS_BITS-1:0];
      if (sum >= POSITION_LIMIT) begin
        wrap_position = wrap_position - WRAP_STEP;
      end
    end
  endfunction

  // Tags still needed for W, at most W
  function [COUNT_SUM_BITS-1:0] shortfall;
    input [COUNT_SUM_BITS-1:0] held_tags;
    begin
      shortfall = (held_tags >= ROOM) ? {COUNT_SUM_BITS{1'b0}} : ROOM - held_tags;
    end
  endfunction

  // Count the set bits of a W-bit field
  function [COUNT_BITS-1:0] count_ones;
    input [WIDTH-1:0] bits;
    integer f;
    begin
      count_ones = {COUNT_BITS{1'b0}};
      for (f = 0; f < WIDTH; f = f + 1) begin
        count_ones = count_ones + {{(COUNT_BITS - 1) {1'b0}}, bits[f]};
      end
    end
  endfunction

  // Count the valid push lanes below a lane
  function [PUSH_BITS-1:0] count_lanes;
    input [PUSH_LANES-1:0] bits;
    input integer limit;
    integer f;
    begin
      count_lanes = {PUSH_BITS{1'b0}};
      for (f = 0; f < limit; f = f + 1) begin
        count_lanes = count_lanes + {{(PUSH_BITS - 1) {1'b0}}, bits[f]};
      end
    end
  endfunction

  // One-hot selects
  function [TAG_BITS-1:0] select_row;
    input [ROWS-1:0] hot;
    input [ROWS*TAG_BITS-1:0] tags;
    integer f;
    begin
      select_row = {TAG_BITS{1'b0}};
      for (f = 0; f < ROWS; f = f + 1) begin
        select_row = select_row | ({TAG_BITS{hot[f]}} & tags[f*TAG_BITS+:TAG_BITS]);
      end
    end
  endfunction

  function [TAG_BITS-1:0] select_slot;
    input [WIDTH-1:0] hot;
    input [WIDTH*TAG_BITS-1:0] tags;
    integer f;
    begin
      select_slot = {TAG_BITS{1'b0}};
      for (f = 0; f < WIDTH; f = f + 1) begin
        select_slot = select_slot | ({TAG_BITS{hot[f]}} & tags[f*TAG_BITS+:TAG_BITS]);
      end
    end
  endfunction

  function [TAG_BITS-1:0] select_lane;
    input [PUSH_LANES-1:0] hot;
    input [PUSH_LANES*TAG_BITS-1:0] tags;
    integer f;
    begin
      select_lane = {TAG_BITS{1'b0}};
      for (f = 0; f < PUSH_LANES; f = f + 1) begin
        select_lane = select_lane | ({TAG_BITS{hot[f]}} & tags[f*TAG_BITS+:TAG_BITS]);
      end
    end
  endfunction

  function [TAG_BITS-1:0] select_step;
    input [STEPS-1:0] hot;
    input [STEPS*TAG_BITS-1:0] tags;
    integer f;
    begin
      select_step = {TAG_BITS{1'b0}};
      for (f = 0; f < STEPS; f = f + 1) begin
        select_step = select_step | ({TAG_BITS{hot[f]}} & tags[f*TAG_BITS+:TAG_BITS]);
      end
    end
  endfunction

endmodule
