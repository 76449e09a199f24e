// Source wakeup

module pyr_sched_wake #(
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

    // Sources of the queue entries
    input wire [IQ_ENTRIES-1:0] entry_src0_valid,
    input wire [IQ_ENTRIES*$clog2(PREGS)-1:0] entry_src0_tag,
    input wire [IQ_ENTRIES-1:0] entry_src1_valid,
    input wire [IQ_ENTRIES*$clog2(PREGS)-1:0] entry_src1_tag,

    // Entries written this cycle and in the last cycle, slot-major
    input wire [ISSUE_WIDTH*IQ_ENTRIES-1:0] disp_onehot,
    input wire [ISSUE_WIDTH*IQ_ENTRIES-1:0] fresh_onehot,

    // Broadcasts of this cycle, lane ISSUE_WIDTH being the fill
    input wire [ISSUE_WIDTH:0] lane_valid,
    input wire [(ISSUE_WIDTH+1)*$clog2(PREGS)-1:0] lane_tag,
    input wire [(ISSUE_WIDTH+1)*pyr_load_ports(PORT_CLASSES)*4-1:0] lane_spec,

    // Source state for the entries written this cycle, operand 2k+s
    input wire [2*ISSUE_WIDTH-1:0] match_ready,
    input wire [2*ISSUE_WIDTH*pyr_load_ports(PORT_CLASSES)*4-1:0] match_spec,
    input wire [2*ISSUE_WIDTH*$clog2(ISSUE_WIDTH)-1:0] match_lane,
    input wire [2*ISSUE_WIDTH*2-1:0] match_age,

    // Late wakeups of the entries written last cycle, operand 2k+s
    input wire [2*ISSUE_WIDTH-1:0] catch_valid,
    input wire [2*ISSUE_WIDTH*pyr_load_ports(PORT_CLASSES)*4-1:0] catch_spec,
    input wire [2*ISSUE_WIDTH*$clog2(ISSUE_WIDTH)-1:0] catch_lane,
    input wire [2*ISSUE_WIDTH*2-1:0] catch_age,

    // Repair
    input wire [ISSUE_WIDTH*2-1:0] wake_withdraw,
    input wire [pyr_load_ports(PORT_CLASSES)*4-1:0] spec_hit,
    input wire [pyr_load_ports(PORT_CLASSES)*4-1:0] spec_miss,

    // Entries with both sources effective
    output wire [IQ_ENTRIES-1:0] pair_effective,

    // Source state, operand 2e+s is source s of entry e
    output wire [2*IQ_ENTRIES-1:0] src_settled,
    output wire [2*IQ_ENTRIES*pyr_load_ports(PORT_CLASSES)*4-1:0] src_spec
);

  `include "pyr_defs.vh"

  localparam RECORD_BITS = ISSUE_WIDTH * WAKE_AGES;

  genvar e;
  genvar s;
  genvar l;
  genvar k;
  genvar a;

  // Wake records, one bit per lane and age, and load bits of every source
  wire [2*IQ_ENTRIES*RECORD_BITS-1:0] src_record;
  wire [2*IQ_ENTRIES-1:0] src_ready;

  generate
    for (e = 0; e < IQ_ENTRIES; e = e + 1) begin : g_entry
      for (s = 0; s < 2; s = s + 1) begin : g_src
        localparam OPERAND = 2 * e + s;

        wire tag_valid = (s == 0) ? entry_src0_valid[e] : entry_src1_valid[e];
        wire [TAG_BITS-1:0] tag = (s == 0) ? entry_src0_tag[e*TAG_BITS+:TAG_BITS]
            : entry_src1_tag[e*TAG_BITS+:TAG_BITS];

        reg ready_reg;
        reg [SPEC_BITS-1:0] spec_reg;
        reg [PORT_BITS-1:0] lane_reg;
        reg [WAKE_AGES-1:0] age_reg;

        // Expand the wake record to one bit per lane and age
        wire [RECORD_BITS-1:0] record;

        for (l = 0; l < ISSUE_WIDTH; l = l + 1) begin : g_record
          for (a = 0; a < WAKE_AGES; a = a + 1) begin : g_age
            assign record[l*WAKE_AGES+a] = age_reg[a] & (lane_reg == l);
          end
        end

        // Clear a source whose wakeup is withdrawn or whose load missed
        wire withdrawn = |(record & wake_withdraw);
        wire missed = |(spec_reg & spec_miss);
        wire effective = ready_reg & ~withdrawn & ~missed;

        // Compare the source with every lane
        wire [LANES-1:0] hit;
        wire [LANES*SPEC_BITS-1:0] hit_spec;
        wire [ISSUE_WIDTH*PORT_BITS-1:0] hit_lane;

        for (l = 0; l < LANES; l = l + 1) begin : g_lane
          assign hit[l] = lane_valid[l] & (lane_tag[l*TAG_BITS+:TAG_BITS] == tag);
          assign hit_spec[l*SPEC_BITS+:SPEC_BITS] =
              {SPEC_BITS{hit[l]}} & lane_spec[l*SPEC_BITS+:SPEC_BITS];
          if (l < ISSUE_WIDTH) begin : g_port
            localparam [PORT_BITS-1:0] LANE_INDEX = l;
            assign hit_lane[l*PORT_BITS+:PORT_BITS] = {PORT_BITS{hit[l]}} & LANE_INDEX;
          end
        end

        // Take the lane fields without waiting for the OR of all hits. A lane
        // field is zero unless its lane hits, and the lanes clear the resolved
        // load bits themselves.
        wire woken = tag_valid & (|hit);
        wire woken_port = |hit[ISSUE_WIDTH-1:0];
        wire [SPEC_BITS-1:0] woken_spec = or_spec(hit_spec);
        wire [PORT_BITS-1:0] woken_lane = or_lane(hit_lane);
        wire [WAKE_AGES-1:0] woken_age = {{(WAKE_AGES - 1) {1'b0}}, woken_port};

        // Pick the late catch and the dispatch match of this entry's slot
        wire [ISSUE_WIDTH-1:0] caught;
        wire [ISSUE_WIDTH-1:0] written;
        wire [ISSUE_WIDTH*SPEC_BITS-1:0] slot_catch_spec;
        wire [ISSUE_WIDTH*PORT_BITS-1:0] slot_catch_lane;
        wire [ISSUE_WIDTH*WAKE_AGES-1:0] slot_catch_age;
        wire [ISSUE_WIDTH-1:0] slot_match_ready;
        wire [ISSUE_WIDTH*SPEC_BITS-1:0] slot_match_spec;
        wire [ISSUE_WIDTH*PORT_BITS-1:0] slot_match_lane;
        wire [ISSUE_WIDTH*WAKE_AGES-1:0] slot_match_age;

        for (k = 0; k < ISSUE_WIDTH; k = k + 1) begin : g_slot
          localparam SLOT_OPERAND = 2 * k + s;

          assign caught[k] = fresh_onehot[k*IQ_ENTRIES+e] & catch_valid[SLOT_OPERAND];
          assign written[k] = disp_onehot[k*IQ_ENTRIES+e];
          assign slot_catch_spec[k*SPEC_BITS+:SPEC_BITS] =
              {SPEC_BITS{caught[k]}} & catch_spec[SLOT_OPERAND*SPEC_BITS+:SPEC_BITS];
          assign slot_catch_lane[k*PORT_BITS+:PORT_BITS] =
              {PORT_BITS{caught[k]}} & catch_lane[SLOT_OPERAND*PORT_BITS+:PORT_BITS];
          assign slot_catch_age[k*WAKE_AGES+:WAKE_AGES] =
              {WAKE_AGES{caught[k]}} & catch_age[SLOT_OPERAND*WAKE_AGES+:WAKE_AGES];
          assign slot_match_ready[k] = written[k] & match_ready[SLOT_OPERAND];
          assign slot_match_spec[k*SPEC_BITS+:SPEC_BITS] =
              {SPEC_BITS{written[k]}} & match_spec[SLOT_OPERAND*SPEC_BITS+:SPEC_BITS];
          assign slot_match_lane[k*PORT_BITS+:PORT_BITS] =
              {PORT_BITS{written[k]}} & match_lane[SLOT_OPERAND*PORT_BITS+:PORT_BITS];
          assign slot_match_age[k*WAKE_AGES+:WAKE_AGES] =
              {WAKE_AGES{written[k]}} & match_age[SLOT_OPERAND*WAKE_AGES+:WAKE_AGES];
        end

        wire dispatched = |written;
        wire catch_any = |caught;

        // Choose one source of the next state: dispatch, hold, lane or catch
        wire use_match = dispatched;
        wire use_hold = ~dispatched & effective;
        wire use_wake = ~dispatched & ~effective & tag_valid;
        wire use_catch = ~dispatched & ~effective & ~woken & catch_any;

        wire ready_next = dispatched ? (|slot_match_ready) : (effective | woken | catch_any);

        wire [SPEC_BITS-1:0] entry_match_spec = or_spec({{SPEC_BITS{1'b0}}, slot_match_spec});
        wire [SPEC_BITS-1:0] entry_catch_spec = or_spec({{SPEC_BITS{1'b0}}, slot_catch_spec});
        wire [PORT_BITS-1:0] entry_match_lane = or_lane(slot_match_lane);
        wire [PORT_BITS-1:0] entry_catch_lane = or_lane(slot_catch_lane);
        wire [WAKE_AGES-1:0] entry_match_age = or_age(slot_match_age);
        wire [WAKE_AGES-1:0] entry_catch_age = or_age(slot_catch_age);

        wire [SPEC_BITS-1:0] spec_next = ({SPEC_BITS{use_match}} & entry_match_spec)
            | ({SPEC_BITS{use_hold}} & spec_reg & ~spec_hit) | ({SPEC_BITS{use_wake}} & woken_spec)
            | ({SPEC_BITS{use_catch}} & entry_catch_spec);

        wire [PORT_BITS-1:0] lane_next = ({PORT_BITS{use_match}} & entry_match_lane)
            | ({PORT_BITS{use_hold}} & lane_reg) | ({PORT_BITS{use_wake}} & woken_lane)
            | ({PORT_BITS{use_catch}} & entry_catch_lane);

        wire [WAKE_AGES-1:0] age_next = ({WAKE_AGES{use_match}} & entry_match_age)
            | ({WAKE_AGES{use_hold}} & (age_reg << 1)) | ({WAKE_AGES{use_wake}} & woken_age)
            | ({WAKE_AGES{use_catch}} & entry_catch_age);

        always @(posedge clk) begin
          if (rst) begin
            ready_reg <= 1'b0;
            spec_reg  <= {SPEC_BITS{1'b0}};
            age_reg   <= {WAKE_AGES{1'b0}};
          end else begin
            ready_reg <= ready_next;
            spec_reg  <= spec_next;
            age_reg   <= age_next;
          end
        end

        always @(posedge clk) begin
          lane_reg <= lane_next;
        end

        assign src_record[OPERAND*RECORD_BITS+:RECORD_BITS] = record;
        assign src_ready[OPERAND] = ready_reg;
        assign src_settled[OPERAND] = ready_reg & ~|spec_reg & ~|age_reg;
        assign src_spec[OPERAND*SPEC_BITS+:SPEC_BITS] = spec_reg;
      end

      // Clear both sources of an entry with one AND-OR ahead of its request
      wire [RECORD_BITS-1:0] pair_record = src_record[2*e*RECORD_BITS+:RECORD_BITS]
          | src_record[(2*e+1)*RECORD_BITS+:RECORD_BITS];
      wire [SPEC_BITS-1:0] pair_spec = src_spec[2*e*SPEC_BITS+:SPEC_BITS]
          | src_spec[(2*e+1)*SPEC_BITS+:SPEC_BITS];
      wire pair_lost = |(pair_record & wake_withdraw) | |(pair_spec & spec_miss);

      assign pair_effective[e] = src_ready[2*e] & src_ready[2*e+1] & ~pair_lost;
    end
  endgenerate

  // OR the fields of all lanes or slots
  function [SPEC_BITS-1:0] or_spec;
    input [LANES*SPEC_BITS-1:0] fields;
    integer f;
    begin
      or_spec = {SPEC_BITS{1'b0}};
      for (f = 0; f < LANES; f = f + 1) begin
        or_spec = or_spec | fields[f*SPEC_BITS+:SPEC_BITS];
      end
    end
  endfunction

  function [PORT_BITS-1:0] or_lane;
    input [ISSUE_WIDTH*PORT_BITS-1:0] fields;
    integer f;
    begin
      or_lane = {PORT_BITS{1'b0}};
      for (f = 0; f < ISSUE_WIDTH; f = f + 1) begin
        or_lane = or_lane | fields[f*PORT_BITS+:PORT_BITS];
      end
    end
  endfunction

  function [WAKE_AGES-1:0] or_age;
    input [ISSUE_WIDTH*WAKE_AGES-1:0] fields;
    integer f;
    begin
      or_age = {WAKE_AGES{1'b0}};
      for (f = 0; f < ISSUE_WIDTH; f = f + 1) begin
        or_age = or_age | fields[f*WAKE_AGES+:WAKE_AGES];
      end
    end
  endfunction

endmodule
