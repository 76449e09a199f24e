// Speculative and committed maps

module pyr_ren_map #(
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

    // Rename reads and writes
    input wire ren_keep,
    input wire [pyr_ren_index_bits(THREADS)-1:0] ren_thread,
    input wire [WIDTH*$clog2(AREGS)-1:0] s_ren_src0_areg,
    input wire [WIDTH*$clog2(AREGS)-1:0] s_ren_src1_areg,
    input wire [WIDTH*$clog2(AREGS)-1:0] s_ren_dest_areg,
    input wire [WIDTH*WIDTH-1:0] src0_prod,
    input wire [WIDTH*WIDTH-1:0] src1_prod,
    input wire [WIDTH*WIDTH-1:0] dest_prev,
    input wire [WIDTH-1:0] dest_use,
    input wire [WIDTH-1:0] dest_last,
    input wire [WIDTH*$clog2(PREGS)-1:0] new_tag,
    output wire [WIDTH*$clog2(PREGS)-1:0] src0_tag,
    output wire [WIDTH*$clog2(PREGS)-1:0] src1_tag,
    output wire [WIDTH*$clog2(PREGS)-1:0] old_tag,
    output wire [AREGS*$clog2(PREGS)-1:0] snapshot,

    // Restore
    input wire restore_valid,
    input wire [pyr_ren_index_bits(THREADS)-1:0] restore_thread,
    input wire restore_ckpt,
    input wire [AREGS*$clog2(PREGS)-1:0] restore_map,

    // Redo walk
    input wire [THREADS*WIDTH-1:0] redo_valid,
    input wire [THREADS*WIDTH*$clog2(AREGS)-1:0] redo_areg,
    input wire [THREADS*WIDTH*$clog2(PREGS)-1:0] redo_tag,

    // Commit writes
    input wire [WIDTH-1:0] cmt_write_valid,
    input wire [pyr_ren_index_bits(THREADS)-1:0] cmt_write_thread,
    input wire [WIDTH*$clog2(AREGS)-1:0] cmt_write_areg,
    input wire [WIDTH*$clog2(PREGS)-1:0] cmt_write_tag
);

  `include "pyr_ren_defs.vh"

  localparam ENTRIES = THREADS * AREGS;
  localparam [THREADS-1:0] FIRST_THREAD = 1;
  localparam [WIDTH-1:0] FIRST_SLOT = 1;
  localparam [AREGS-1:0] FIRST_AREG = 1;

  genvar t;
  genvar a;
  genvar i;

  reg [ENTRIES*TAG_BITS-1:0] map_reg;
  reg [ENTRIES*TAG_BITS-1:0] cmap_reg;
  wire [ENTRIES*TAG_BITS-1:0] map_next;
  wire [ENTRIES*TAG_BITS-1:0] cmap_next;
  wire [ENTRIES*TAG_BITS-1:0] reset_map;

  // Decode the threads
  wire [THREADS-1:0] ren_onehot = FIRST_THREAD << ren_thread;
  wire [THREADS-1:0] restore_onehot = {THREADS{restore_valid}} & (FIRST_THREAD << restore_thread);
  wire [THREADS-1:0] cmt_onehot = FIRST_THREAD << cmt_write_thread;

  // Read the renaming thread's map
  assign snapshot = select_map(ren_onehot, map_reg);

  // Decoded register writes of each slot and commit lane. A register number of AREGS or
  // above decodes to no register, so it reads zero and writes nothing.
  wire [WIDTH*AREGS-1:0] dest_write;
  wire [WIDTH*AREGS-1:0] cmt_write;

  generate
    for (i = 0; i < WIDTH; i = i + 1) begin : g_slot
      wire [AREGS-1:0] src0_onehot = FIRST_AREG << s_ren_src0_areg[i*AREG_BITS+:AREG_BITS];
      wire [AREGS-1:0] src1_onehot = FIRST_AREG << s_ren_src1_areg[i*AREG_BITS+:AREG_BITS];
      wire [AREGS-1:0] dest_onehot = FIRST_AREG << s_ren_dest_areg[i*AREG_BITS+:AREG_BITS];
      wire [AREGS-1:0] cmt_areg_onehot = FIRST_AREG << cmt_write_areg[i*AREG_BITS+:AREG_BITS];

      // Look only at the slots below, where a producer or earlier writer lies
      localparam [WIDTH-1:0] BELOW = (FIRST_SLOT << i) - FIRST_SLOT;

      wire [WIDTH-1:0] src0_from = src0_prod[i*WIDTH+:WIDTH] & BELOW;
      wire [WIDTH-1:0] src1_from = src1_prod[i*WIDTH+:WIDTH] & BELOW;
      wire [WIDTH-1:0] dest_from = dest_prev[i*WIDTH+:WIDTH] & BELOW;

      // Take a producer slot's new tag, else the map entry
      assign src0_tag[i*TAG_BITS+:TAG_BITS] = ({TAG_BITS{~|src0_from}} & select_areg(
          src0_onehot, snapshot
      )) | select_slot(
          src0_from, new_tag
      );
      assign src1_tag[i*TAG_BITS+:TAG_BITS] = ({TAG_BITS{~|src1_from}} & select_areg(
          src1_onehot, snapshot
      )) | select_slot(
          src1_from, new_tag
      );
      assign old_tag[i*TAG_BITS+:TAG_BITS] = ({TAG_BITS{~|dest_from}} & select_areg(
          dest_onehot, snapshot
      )) | select_slot(
          dest_from, new_tag
      );

      // Write only the youngest writer of each register
      assign dest_write[i*AREGS+:AREGS] = {AREGS{dest_use[i] & dest_last[i]}} & dest_onehot;
      assign cmt_write[i*AREGS+:AREGS] = {AREGS{cmt_write_valid[i]}} & cmt_areg_onehot;
    end
  endgenerate

  // Rename writes of each register, before the thread is applied. They are
  // a module of their own so that synthesis keeps them apart. Inline, their
  // 32 loads on every new_tag bit put the source and old tag selects at the
  // far end of a buffer chain, because those selects are the shorter paths.
  wire [AREGS-1:0] rename_hit;
  wire [AREGS*TAG_BITS-1:0] rename_value;

  pyr_ren_map_write #(
      .THREADS(THREADS),
      .AREGS(AREGS),
      .PREGS(PREGS),
      .WIDTH(WIDTH),
      .ROB_BITS(ROB_BITS),
      .CKPTS(CKPTS),
      .WR_LANES(WR_LANES),
      .OP_BITS(OP_BITS)
  ) u_write (
      .dest_write(dest_write),
      .new_tag(new_tag),
      .rename_hit(rename_hit),
      .rename_value(rename_value)
  );

  // Commit writes of each register, before the thread is applied
  wire [AREGS-1:0] cmt_hit;
  wire [AREGS*TAG_BITS-1:0] cmt_value;

  generate
    for (a = 0; a < AREGS; a = a + 1) begin : g_register
      wire [WIDTH-1:0] cmt_lane;

      for (i = 0; i < WIDTH; i = i + 1) begin : g_slot
        assign cmt_lane[i] = cmt_write[i*AREGS+a];
      end

      assign cmt_hit[a] = |cmt_lane;
      assign cmt_value[a*TAG_BITS+:TAG_BITS] = select_slot(highest(cmt_lane), cmt_write_tag);
    end
  endgenerate

  // Next state of every map entry
  generate
    for (t = 0; t < THREADS; t = t + 1) begin : g_thread
      wire renaming = ren_keep & ren_onehot[t];
      wire restoring = restore_onehot[t];
      wire committing = cmt_onehot[t];
      wire [WIDTH*TAG_BITS-1:0] thread_redo_tag = redo_tag[t*WIDTH*TAG_BITS+:WIDTH*TAG_BITS];

      // Decode the redo lanes
      wire [WIDTH*AREGS-1:0] redo_write;

      for (i = 0; i < WIDTH; i = i + 1) begin : g_lane
        localparam LANE = t * WIDTH + i;

        assign redo_write[i*AREGS+:AREGS] = {AREGS{redo_valid[LANE]}}
            & (FIRST_AREG << redo_areg[LANE*AREG_BITS+:AREG_BITS]);
      end

      for (a = 0; a < AREGS; a = a + 1) begin : g_register
        localparam [31:0] ENTRY = t * AREGS + a;
        localparam [TAG_BITS-1:0] RESET_TAG = ENTRY[TAG_BITS-1:0];

        wire [TAG_BITS-1:0] map_now = map_reg[ENTRY*TAG_BITS+:TAG_BITS];
        wire [TAG_BITS-1:0] cmap_now = cmap_reg[ENTRY*TAG_BITS+:TAG_BITS];
        wire [WIDTH-1:0] redo_lane;

        for (i = 0; i < WIDTH; i = i + 1) begin : g_lane
          assign redo_lane[i] = redo_write[i*AREGS+a];
        end

        // Apply the commit stage to the committed map
        wire [TAG_BITS-1:0] cmap_after = (committing & cmt_hit[a])
            ? cmt_value[a*TAG_BITS+:TAG_BITS] : cmap_now;

        // Restore, redo or hold, then let a rename override
        wire [TAG_BITS-1:0] restore_value = restore_ckpt
            ? restore_map[a*TAG_BITS+:TAG_BITS] : cmap_after;
        wire [TAG_BITS-1:0] redo_value = select_slot(highest(redo_lane), thread_redo_tag);
        wire [TAG_BITS-1:0] early_value = restoring ? restore_value
            : (|redo_lane) ? redo_value : map_now;

        // Keep the rename mux last because new_tag and ren_keep arrive late
        wire take_rename = renaming & rename_hit[a] & ~restoring;

        assign map_next[ENTRY*TAG_BITS+:TAG_BITS] = take_rename
            ? rename_value[a*TAG_BITS+:TAG_BITS] : early_value;
        assign cmap_next[ENTRY*TAG_BITS+:TAG_BITS] = cmap_after;
        assign reset_map[ENTRY*TAG_BITS+:TAG_BITS] = RESET_TAG;
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      map_reg  <= reset_map;
      cmap_reg <= reset_map;
    end else begin
      map_reg  <= map_next;
      cmap_reg <= cmap_next;
    end
  end

  // Keep only the highest set bit
  function [WIDTH-1:0] highest;
    input [WIDTH-1:0] bits;
    integer n;
    reg above;
    begin
      above = 1'b0;
      for (n = WIDTH - 1; n >= 0; n = n - 1) begin
        highest[n] = bits[n] & ~above;
        above = above | bits[n];
      end
    end
  endfunction

  // AND-OR selects by a one-hot
  function [TAG_BITS-1:0] select_slot;
    input [WIDTH-1:0] onehot;
    input [WIDTH*TAG_BITS-1:0] fields;
    integer n;
    begin
      select_slot = {TAG_BITS{1'b0}};
      for (n = 0; n < WIDTH; n = n + 1) begin
        select_slot = select_slot | ({TAG_BITS{onehot[n]}} & fields[n*TAG_BITS+:TAG_BITS]);
      end
    end
  endfunction

  function [TAG_BITS-1:0] select_areg;
    input [AREGS-1:0] onehot;
    input [MAP_BITS-1:0] fields;
    integer n;
    begin
      select_areg = {TAG_BITS{1'b0}};
      for (n = 0; n < AREGS; n = n + 1) begin
        select_areg = select_areg | ({TAG_BITS{onehot[n]}} & fields[n*TAG_BITS+:TAG_BITS]);
      end
    end
  endfunction

  function [MAP_BITS-1:0] select_map;
    input [THREADS-1:0] onehot;
    input [THREADS*MAP_BITS-1:0] fields;
    integer n;
    begin
      select_map = {MAP_BITS{1'b0}};
      for (n = 0; n < THREADS; n = n + 1) begin
        select_map = select_map | ({MAP_BITS{onehot[n]}} & fields[n*MAP_BITS+:MAP_BITS]);
      end
    end
  endfunction

endmodule
