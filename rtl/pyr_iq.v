// Issue queue entries

module pyr_iq #(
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
    output wire [THREADS-1:0] s_disp_ready,
    input wire [ISSUE_WIDTH*pyr_index_bits(THREADS)-1:0] s_disp_thread,
    input wire [ISSUE_WIDTH*ROB_BITS-1:0] s_disp_rob,
    input wire [ISSUE_WIDTH*OP_BITS-1:0] s_disp_opcode,
    input wire [ISSUE_WIDTH*2-1:0] s_disp_class,
    input wire [ISSUE_WIDTH-1:0] s_disp_src0_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] s_disp_src0_tag,
    input wire [ISSUE_WIDTH-1:0] s_disp_src1_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] s_disp_src1_tag,
    input wire [ISSUE_WIDTH-1:0] s_disp_dest_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] s_disp_dest_tag,

    // Flush
    input wire s_flush_valid,
    input wire [pyr_index_bits(THREADS)-1:0] s_flush_thread,
    input wire [ROB_BITS-1:0] s_flush_rob,

    // Binding and select from pyr_sched
    input wire [ISSUE_WIDTH*$clog2(ISSUE_WIDTH)-1:0] disp_port,
    input wire [ISSUE_WIDTH-1:0] disp_two_beat,
    input wire [IQ_ENTRIES-1:0] sel_grant,
    input wire [ISSUE_WIDTH*$clog2(IQ_ENTRIES)-1:0] ar_entry,

    // Kills and releases
    input wire [ISSUE_WIDTH-1:0] ar_kill,
    input wire [ISSUE_WIDTH-1:0] rd_kill,
    input wire [ISSUE_WIDTH-1:0] rd_pass,
    input wire [ISSUE_WIDTH*$clog2(IQ_ENTRIES)-1:0] rd_entry,

    // Allocation and entry contents to pyr_sched
    output wire [ISSUE_WIDTH-1:0] disp_write,
    output wire [ISSUE_WIDTH*$clog2(IQ_ENTRIES)-1:0] disp_entry,
    output wire [IQ_ENTRIES-1:0] entry_valid,
    output wire [IQ_ENTRIES-1:0] entry_waiting,
    output wire [IQ_ENTRIES-1:0] entry_flush,
    output wire [IQ_ENTRIES*pyr_index_bits(THREADS)-1:0] entry_thread,
    output wire [IQ_ENTRIES*ROB_BITS-1:0] entry_rob,
    output wire [IQ_ENTRIES*OP_BITS-1:0] entry_opcode,
    output wire [IQ_ENTRIES*2-1:0] entry_class,
    output wire [IQ_ENTRIES-1:0] entry_src0_valid,
    output wire [IQ_ENTRIES*$clog2(PREGS)-1:0] entry_src0_tag,
    output wire [IQ_ENTRIES-1:0] entry_src1_valid,
    output wire [IQ_ENTRIES*$clog2(PREGS)-1:0] entry_src1_tag,
    output wire [IQ_ENTRIES-1:0] entry_dest_valid,
    output wire [IQ_ENTRIES*$clog2(PREGS)-1:0] entry_dest_tag,
    output wire [IQ_ENTRIES*$clog2(ISSUE_WIDTH)-1:0] entry_port,
    output wire [IQ_ENTRIES-1:0] entry_two_beat,
    output wire [ISSUE_WIDTH*$clog2(IQ_ENTRIES+1)-1:0] port_count
);

  `include "pyr_defs.vh"

  localparam [OCCUPANCY_BITS-1:0] READY_ENTRIES =
      IQ_THREAD_CAP[OCCUPANCY_BITS-1:0] - ISSUE_WIDTH[OCCUPANCY_BITS-1:0];
  localparam [OCCUPANCY_BITS-1:0] READY_FREE = ISSUE_WIDTH[OCCUPANCY_BITS-1:0];

  // Payload fields, packed per slot and per entry
  localparam THREAD_AT = 0;
  localparam ROB_AT = THREAD_AT + THREAD_BITS;
  localparam OPCODE_AT = ROB_AT + ROB_BITS;
  localparam CLASS_AT = OPCODE_AT + OP_BITS;
  localparam SRC0_VALID_AT = CLASS_AT + CLASS_BITS;
  localparam SRC0_TAG_AT = SRC0_VALID_AT + 1;
  localparam SRC1_VALID_AT = SRC0_TAG_AT + TAG_BITS;
  localparam SRC1_TAG_AT = SRC1_VALID_AT + 1;
  localparam DEST_VALID_AT = SRC1_TAG_AT + TAG_BITS;
  localparam DEST_TAG_AT = DEST_VALID_AT + 1;
  localparam PORT_AT = DEST_TAG_AT + TAG_BITS;
  localparam TWO_BEAT_AT = PORT_AT + PORT_BITS;
  localparam PAYLOAD_BITS = TWO_BEAT_AT + 1;

  // Count the set bits of a slot vector in a tree
  function [COUNT_BITS-1:0] count_slots;
    input [ISSUE_WIDTH-1:0] bits;
    reg [ISSUE_WIDTH*COUNT_BITS-1:0] part;
    integer span;
    integer i;
    begin
      for (i = 0; i < ISSUE_WIDTH; i = i + 1) begin
        part[i*COUNT_BITS+:COUNT_BITS] = {{(COUNT_BITS - 1) {1'b0}}, bits[i]};
      end
      for (span = 1; span < ISSUE_WIDTH; span = span * 2) begin
        for (i = 0; i + span < ISSUE_WIDTH; i = i + 2 * span) begin
          part[i*COUNT_BITS+:COUNT_BITS] =
              part[i*COUNT_BITS+:COUNT_BITS] + part[(i+span)*COUNT_BITS+:COUNT_BITS];
        end
      end
      count_slots = part[COUNT_BITS-1:0];
    end
  endfunction

  // Count the set bits of an entry vector in a tree
  function [OCCUPANCY_BITS-1:0] count_entries;
    input [IQ_ENTRIES-1:0] bits;
    reg [IQ_ENTRIES*OCCUPANCY_BITS-1:0] part;
    integer span;
    integer i;
    begin
      for (i = 0; i < IQ_ENTRIES; i = i + 1) begin
        part[i*OCCUPANCY_BITS+:OCCUPANCY_BITS] = {{(OCCUPANCY_BITS - 1) {1'b0}}, bits[i]};
      end
      for (span = 1; span < IQ_ENTRIES; span = span * 2) begin
        for (i = 0; i + span < IQ_ENTRIES; i = i + 2 * span) begin
          part[i*OCCUPANCY_BITS+:OCCUPANCY_BITS] = part[i*OCCUPANCY_BITS+:OCCUPANCY_BITS]
              + part[(i+span)*OCCUPANCY_BITS+:OCCUPANCY_BITS];
        end
      end
      count_entries = part[OCCUPANCY_BITS-1:0];
    end
  endfunction

  reg [IQ_ENTRIES-1:0] valid_reg;
  reg [IQ_ENTRIES-1:0] window_reg;
  reg [IQ_ENTRIES-1:0] flushed_reg;
  reg [THREAD_BITS-1:0] flushed_thread_reg;
  reg [OCCUPANCY_BITS-1:0] free_count_reg;
  reg [THREADS*OCCUPANCY_BITS-1:0] thread_count_reg;
  reg [ISSUE_WIDTH*OCCUPANCY_BITS-1:0] port_count_reg;
  reg [THREADS-1:0] ready_reg;
  reg [IQ_ENTRIES*PAYLOAD_BITS-1:0] payload_reg;

  genvar e;
  genvar k;
  genvar s;
  genvar t;
  genvar p;
  genvar v;

  // Rank the free entries from registered state
  //
  // The ranking and the slot placement below are modules that synthesis
  // keeps (keep_hierarchy), so each is mapped for its own depth. Synthesis
  // sees the period and not the unit budgets. With both flattened into the
  // queue it took the slots and the flush, due at 0.30 of the period, for as
  // early as the entry state, and it built the slot ranks and the flush
  // compare as long chains behind the ranking, late for the 0.55 budget of
  // disp_write.
  wire [ISSUE_WIDTH*IQ_ENTRIES-1:0] kth_free;
  wire [ISSUE_WIDTH*ENTRY_BITS-1:0] kth_entry;
  wire [ISSUE_WIDTH-1:0] kth_exists;

  pyr_iq_free #(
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
  ) u_free (
      .free(~valid_reg),
      .kth_free(kth_free),
      .kth_entry(kth_entry),
      .kth_exists(kth_exists)
  );

  // Place the dispatch slots and drop those that this cycle's flush removes
  wire [ISSUE_WIDTH*ISSUE_WIDTH-1:0] slot_rank;
  wire [ISSUE_WIDTH-1:0] slot_flush;

  pyr_iq_slot #(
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
  ) u_slot (
      .slot_valid(s_disp_valid),
      .slot_thread(s_disp_thread),
      .slot_rob(s_disp_rob),
      .flush_valid(s_flush_valid),
      .flush_thread(s_flush_thread),
      .flush_rob(s_flush_rob),
      .kth_entry(kth_entry),
      .kth_exists(kth_exists),
      .slot_rank(slot_rank),
      .slot_flush(slot_flush),
      .slot_write(disp_write),
      .slot_entry(disp_entry)
  );

  // Pack the payload of every slot
  wire [ISSUE_WIDTH*ISSUE_WIDTH-1:0] kth_slot;
  wire [ISSUE_WIDTH*PAYLOAD_BITS-1:0] slot_payload;

  generate
    for (s = 0; s < ISSUE_WIDTH; s = s + 1) begin : g_slot
      wire [ISSUE_WIDTH-1:0] rank = slot_rank[s*ISSUE_WIDTH+:ISSUE_WIDTH];

      for (k = 0; k < ISSUE_WIDTH; k = k + 1) begin : g_rank
        assign kth_slot[k*ISSUE_WIDTH+s] = s_disp_valid[s] & rank[k];
      end

      assign slot_payload[s*PAYLOAD_BITS+:PAYLOAD_BITS] = {
        disp_two_beat[s],
        disp_port[s*PORT_BITS+:PORT_BITS],
        s_disp_dest_tag[s*TAG_BITS+:TAG_BITS],
        s_disp_dest_valid[s],
        s_disp_src1_tag[s*TAG_BITS+:TAG_BITS],
        s_disp_src1_valid[s],
        s_disp_src0_tag[s*TAG_BITS+:TAG_BITS],
        s_disp_src0_valid[s],
        s_disp_class[s*CLASS_BITS+:CLASS_BITS],
        s_disp_opcode[s*OP_BITS+:OP_BITS],
        s_disp_rob[s*ROB_BITS+:ROB_BITS],
        s_disp_thread[s*THREAD_BITS+:THREAD_BITS]
      };
    end
  endgenerate

  // Gather the payload of the k-th valid slot
  wire [ISSUE_WIDTH*PAYLOAD_BITS-1:0] kth_payload;
  wire [ISSUE_WIDTH-1:0] kth_written;

  generate
    for (k = 0; k < ISSUE_WIDTH; k = k + 1) begin : g_gather
      wire [ISSUE_WIDTH-1:0] from = kth_slot[k*ISSUE_WIDTH+:ISSUE_WIDTH];
      reg [PAYLOAD_BITS-1:0] payload;
      integer slot;

      always @(*) begin
        payload = {PAYLOAD_BITS{1'b0}};
        for (slot = 0; slot < ISSUE_WIDTH; slot = slot + 1) begin
          payload = payload
              | ({PAYLOAD_BITS{from[slot]}} & slot_payload[slot*PAYLOAD_BITS+:PAYLOAD_BITS]);
        end
      end

      assign kth_payload[k*PAYLOAD_BITS+:PAYLOAD_BITS] = payload;
      assign kth_written[k] = |(from & ~slot_flush);
    end
  endgenerate

  // Write each allocated entry
  wire [IQ_ENTRIES-1:0] alloc;
  reg [IQ_ENTRIES*PAYLOAD_BITS-1:0] payload_next;

  generate
    for (e = 0; e < IQ_ENTRIES; e = e + 1) begin : g_write
      wire [ISSUE_WIDTH-1:0] rank;
      reg [PAYLOAD_BITS-1:0] payload;
      integer r;

      for (k = 0; k < ISSUE_WIDTH; k = k + 1) begin : g_rank
        assign rank[k] = kth_free[k*IQ_ENTRIES+e];
      end

      always @(*) begin
        payload = {PAYLOAD_BITS{1'b0}};
        for (r = 0; r < ISSUE_WIDTH; r = r + 1) begin
          payload = payload | ({PAYLOAD_BITS{rank[r]}} & kth_payload[r*PAYLOAD_BITS+:PAYLOAD_BITS]);
        end
      end

      assign alloc[e] = |(rank & kth_written);

      always @(*) begin
        payload_next[e*PAYLOAD_BITS+:PAYLOAD_BITS] =
            alloc[e] ? payload : payload_reg[e*PAYLOAD_BITS+:PAYLOAD_BITS];
      end
    end
  endgenerate

  always @(posedge clk) begin
    payload_reg <= payload_next;
  end

  // Unpack the entry payloads
  wire [IQ_ENTRIES*THREAD_BITS-1:0] thread_reg;
  wire [IQ_ENTRIES*ROB_BITS-1:0] rob_reg;
  wire [IQ_ENTRIES*PORT_BITS-1:0] port_reg;

  generate
    for (e = 0; e < IQ_ENTRIES; e = e + 1) begin : g_unpack
      wire [PAYLOAD_BITS-1:0] payload = payload_reg[e*PAYLOAD_BITS+:PAYLOAD_BITS];

      assign thread_reg[e*THREAD_BITS+:THREAD_BITS] = payload[THREAD_AT+:THREAD_BITS];
      assign rob_reg[e*ROB_BITS+:ROB_BITS] = payload[ROB_AT+:ROB_BITS];
      assign port_reg[e*PORT_BITS+:PORT_BITS] = payload[PORT_AT+:PORT_BITS];
      assign entry_thread[e*THREAD_BITS+:THREAD_BITS] = payload[THREAD_AT+:THREAD_BITS];
      assign entry_rob[e*ROB_BITS+:ROB_BITS] = payload[ROB_AT+:ROB_BITS];
      assign entry_opcode[e*OP_BITS+:OP_BITS] = payload[OPCODE_AT+:OP_BITS];
      assign entry_class[e*CLASS_BITS+:CLASS_BITS] = payload[CLASS_AT+:CLASS_BITS];
      assign entry_src0_valid[e] = payload[SRC0_VALID_AT];
      assign entry_src0_tag[e*TAG_BITS+:TAG_BITS] = payload[SRC0_TAG_AT+:TAG_BITS];
      assign entry_src1_valid[e] = payload[SRC1_VALID_AT];
      assign entry_src1_tag[e*TAG_BITS+:TAG_BITS] = payload[SRC1_TAG_AT+:TAG_BITS];
      assign entry_dest_valid[e] = payload[DEST_VALID_AT];
      assign entry_dest_tag[e*TAG_BITS+:TAG_BITS] = payload[DEST_TAG_AT+:TAG_BITS];
      assign entry_port[e*PORT_BITS+:PORT_BITS] = payload[PORT_AT+:PORT_BITS];
      assign entry_two_beat[e] = payload[TWO_BEAT_AT];
    end
  endgenerate

  // Compare every entry with the flush
  wire [IQ_ENTRIES-1:0] entry_flush_match;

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
      .ITEMS(IQ_ENTRIES)
  ) u_entry_flush (
      .flush_valid(s_flush_valid),
      .flush_thread(s_flush_thread),
      .flush_rob(s_flush_rob),
      .item_thread(thread_reg),
      .item_rob(rob_reg),
      .item_flush(entry_flush_match)
  );

  // Decode releases and returns by entry
  reg [IQ_ENTRIES-1:0] release_vec;
  reg [IQ_ENTRIES-1:0] return_vec;

  always @(*) begin : decode_release
    integer port;
    release_vec = {IQ_ENTRIES{1'b0}};
    return_vec  = {IQ_ENTRIES{1'b0}};
    for (port = 0; port < ISSUE_WIDTH; port = port + 1) begin
      if (rd_pass[port]) begin
        release_vec[rd_entry[port*ENTRY_BITS+:ENTRY_BITS]] = 1'b1;
      end
      if (rd_kill[port]) begin
        return_vec[rd_entry[port*ENTRY_BITS+:ENTRY_BITS]] = 1'b1;
      end
      if (ar_kill[port]) begin
        return_vec[ar_entry[port*ENTRY_BITS+:ENTRY_BITS]] = 1'b1;
      end
    end
  end

  // Update the entry states
  //
  // A micro-op can pass its read stage in the cycle a flush removes it,
  // because rd_pass ignores that flush. Its entry is freed once and counted
  // as a release only, so it is left out of the flushed entries.
  wire [IQ_ENTRIES-1:0] flushed = valid_reg & entry_flush_match & ~release_vec;
  wire [IQ_ENTRIES-1:0] stay = valid_reg & ~release_vec & ~flushed;
  wire [IQ_ENTRIES-1:0] valid_next = stay | alloc;
  wire [IQ_ENTRIES-1:0] window_next = stay & ((window_reg & ~return_vec) | sel_grant);

  // Keep the waiting state in its own register. The valid bits fan out
  // across the free-entry ranking, and the scheduler needs this early.
  reg [IQ_ENTRIES-1:0] waiting_reg;

  always @(posedge clk) begin
    if (rst) begin
      valid_reg   <= {IQ_ENTRIES{1'b0}};
      window_reg  <= {IQ_ENTRIES{1'b0}};
      waiting_reg <= {IQ_ENTRIES{1'b0}};
      flushed_reg <= {IQ_ENTRIES{1'b0}};
    end else begin
      valid_reg   <= valid_next;
      window_reg  <= window_next;
      waiting_reg <= valid_next & ~window_next;
      flushed_reg <= flushed;
    end
  end

  always @(posedge clk) begin
    flushed_thread_reg <= s_flush_thread;
  end

  // Count allocations and releases by thread and port
  wire [COUNT_BITS-1:0] alloc_total = count_slots(disp_write);
  wire [COUNT_BITS-1:0] release_total = count_slots(rd_pass);
  wire [THREADS*COUNT_BITS-1:0] alloc_thread;
  wire [THREADS*COUNT_BITS-1:0] release_thread;
  wire [ISSUE_WIDTH*ISSUE_WIDTH-1:0] alloc_port;
  wire [ISSUE_WIDTH*THREAD_BITS-1:0] pass_thread;

  generate
    for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin : g_pass_thread
      assign pass_thread[p*THREAD_BITS+:THREAD_BITS] =
          thread_reg[rd_entry[p*ENTRY_BITS+:ENTRY_BITS]*THREAD_BITS+:THREAD_BITS];
    end

    for (t = 0; t < THREADS; t = t + 1) begin : g_thread_count
      reg [ISSUE_WIDTH-1:0] alloc_here;
      reg [ISSUE_WIDTH-1:0] release_here;
      integer slot;

      always @(*) begin
        for (slot = 0; slot < ISSUE_WIDTH; slot = slot + 1) begin
          alloc_here[slot] = disp_write[slot]
              && (s_disp_thread[slot*THREAD_BITS+:THREAD_BITS] == t[THREAD_BITS-1:0]);
          release_here[slot] = rd_pass[slot]
              && (pass_thread[slot*THREAD_BITS+:THREAD_BITS] == t[THREAD_BITS-1:0]);
        end
      end

      assign alloc_thread[t*COUNT_BITS+:COUNT_BITS]   = count_slots(alloc_here);
      assign release_thread[t*COUNT_BITS+:COUNT_BITS] = count_slots(release_here);
    end

    for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin : g_port_count
      reg [ISSUE_WIDTH-1:0] alloc_here;
      integer slot;

      always @(*) begin
        for (slot = 0; slot < ISSUE_WIDTH; slot = slot + 1) begin
          alloc_here[slot] = disp_write[slot]
              && (disp_port[slot*PORT_BITS+:PORT_BITS] == p[PORT_BITS-1:0]);
        end
      end

      assign alloc_port[p*ISSUE_WIDTH+:ISSUE_WIDTH] = pyr_count_at_least(alloc_here);
    end
  endgenerate

  // Credit flushed entries to the free and thread counts one cycle late, to
  // keep the popcount off the ready path. Ready is only pessimistic for that
  // cycle. The port counts take the credit at once, because the group
  // dispatched in the next cycle is bound from them.
  wire [OCCUPANCY_BITS-1:0] flushed_total = count_entries(flushed_reg);
  wire [ISSUE_WIDTH*OCCUPANCY_BITS-1:0] flushed_port;

  generate
    for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin : g_flushed_port
      reg [IQ_ENTRIES-1:0] on_port;
      integer entry;

      always @(*) begin
        for (entry = 0; entry < IQ_ENTRIES; entry = entry + 1) begin
          on_port[entry] = flushed[entry]
              && (port_reg[entry*PORT_BITS+:PORT_BITS] == p[PORT_BITS-1:0]);
        end
      end

      assign flushed_port[p*OCCUPANCY_BITS+:OCCUPANCY_BITS] = count_entries(on_port);
    end
  endgenerate

  // Project the counts to the next cycle, adding the allocations last
  // because they arrive last
  wire [OCCUPANCY_BITS-1:0] free_base = free_count_reg + flushed_total
      + {{(OCCUPANCY_BITS - COUNT_BITS) {1'b0}}, release_total};
  wire [OCCUPANCY_BITS-1:0] free_count_next =
      free_base - {{(OCCUPANCY_BITS - COUNT_BITS) {1'b0}}, alloc_total};
  wire [THREADS*OCCUPANCY_BITS-1:0] thread_count_next;
  wire [ISSUE_WIDTH*OCCUPANCY_BITS-1:0] port_count_next;
  wire [THREADS-1:0] ready_next;

  generate
    for (t = 0; t < THREADS; t = t + 1) begin : g_ready
      wire [OCCUPANCY_BITS-1:0] held = thread_count_reg[t*OCCUPANCY_BITS+:OCCUPANCY_BITS];
      wire [OCCUPANCY_BITS-1:0] gone =
          (flushed_thread_reg == t[THREAD_BITS-1:0]) ? flushed_total : {OCCUPANCY_BITS{1'b0}};
      wire [OCCUPANCY_BITS-1:0] base = held - gone
          - {{(OCCUPANCY_BITS - COUNT_BITS) {1'b0}}, release_thread[t*COUNT_BITS+:COUNT_BITS]};

      assign thread_count_next[t*OCCUPANCY_BITS+:OCCUPANCY_BITS] =
          base + {{(OCCUPANCY_BITS - COUNT_BITS) {1'b0}}, alloc_thread[t*COUNT_BITS+:COUNT_BITS]};
      assign ready_next[t] = (free_count_next >= READY_FREE)
          & (thread_count_next[t*OCCUPANCY_BITS+:OCCUPANCY_BITS] <= READY_ENTRIES);
    end

    // The port of a slot is bound late in the dispatch cycle, so every sum
    // of the base and an allocation count is formed ahead of it and the
    // count only selects one
    for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin : g_port_next
      wire [OCCUPANCY_BITS-1:0] base = port_count_reg[p*OCCUPANCY_BITS+:OCCUPANCY_BITS]
          - {{(OCCUPANCY_BITS - 1) {1'b0}}, rd_pass[p]}
          - flushed_port[p*OCCUPANCY_BITS+:OCCUPANCY_BITS];
      wire [ISSUE_WIDTH+1:0] reaches = {1'b0, alloc_port[p*ISSUE_WIDTH+:ISSUE_WIDTH], 1'b1};
      wire [(ISSUE_WIDTH+1)*OCCUPANCY_BITS-1:0] choice;

      for (v = 0; v <= ISSUE_WIDTH; v = v + 1) begin : g_sum
        localparam [OCCUPANCY_BITS-1:0] ADDED = v;
        wire [OCCUPANCY_BITS-1:0] sum = base + ADDED;

        assign choice[v*OCCUPANCY_BITS+:OCCUPANCY_BITS] =
            {OCCUPANCY_BITS{reaches[v] & ~reaches[v+1]}} & sum;
      end

      reg [OCCUPANCY_BITS-1:0] next;
      integer value;

      always @(*) begin
        next = {OCCUPANCY_BITS{1'b0}};
        for (value = 0; value <= ISSUE_WIDTH; value = value + 1) begin
          next = next | choice[value*OCCUPANCY_BITS+:OCCUPANCY_BITS];
        end
      end

      assign port_count_next[p*OCCUPANCY_BITS+:OCCUPANCY_BITS] = next;
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      free_count_reg <= IQ_ENTRIES[OCCUPANCY_BITS-1:0];
      thread_count_reg <= {THREADS * OCCUPANCY_BITS{1'b0}};
      port_count_reg <= {ISSUE_WIDTH * OCCUPANCY_BITS{1'b0}};
      ready_reg <= {THREADS{1'b0}};
    end else begin
      free_count_reg <= free_count_next;
      thread_count_reg <= thread_count_next;
      port_count_reg <= port_count_next;
      ready_reg <= ready_next;
    end
  end

  // Gate ready with reset, which the register alone misses in the first
  // reset cycle
  assign s_disp_ready = ready_reg & {THREADS{~rst}};

  // Outputs
  assign entry_valid = valid_reg;
  assign entry_waiting = waiting_reg;
  assign entry_flush = valid_reg & entry_flush_match;
  assign port_count = port_count_reg;

endmodule
