// Bypass, issue ports and write lanes

module pyr_byp #(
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

    // Issue group sources
    input wire [ISSUE_WIDTH-1:0] ar_src0_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] ar_src0_tag,
    input wire [ISSUE_WIDTH-1:0] ar_src1_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] ar_src1_tag,
    input wire [ISSUE_WIDTH-1:0] ar_two_beat,

    // Read stage
    input wire [ISSUE_WIDTH-1:0] rd_valid,
    input wire [ISSUE_WIDTH-1:0] rd_last,
    input wire [ISSUE_WIDTH*pyr_index_bits(THREADS)-1:0] rd_thread,
    input wire [ISSUE_WIDTH*ROB_BITS-1:0] rd_rob,
    input wire [ISSUE_WIDTH*OP_BITS-1:0] rd_opcode,
    input wire [ISSUE_WIDTH*2-1:0] rd_class,
    input wire [ISSUE_WIDTH-1:0] rd_src0_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] rd_src0_tag,
    input wire [ISSUE_WIDTH-1:0] rd_src1_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] rd_src1_tag,
    input wire [ISSUE_WIDTH-1:0] rd_dest_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] rd_dest_tag,
    input wire [ISSUE_WIDTH-1:0] rd_hold,
    input wire [ISSUE_WIDTH*4*pyr_load_ports(PORT_CLASSES)-1:0] rd_spec_self,
    input wire [2*ISSUE_WIDTH-1:0] rd_slot_read,

    // Repair
    input wire [ISSUE_WIDTH-1:0] rd_pass,
    input wire [ISSUE_WIDTH-1:0] rd_flush,
    input wire [4*pyr_load_ports(PORT_CLASSES)-1:0] spec_miss,

    // Register file
    input wire [2*ISSUE_WIDTH*DATA_BITS-1:0] slot_data,

    // Claimed fill
    input wire fill_claim_valid,
    input wire fill_claim_dest_valid,
    input wire [pyr_index_bits(THREADS)-1:0] fill_claim_thread,
    input wire [ROB_BITS-1:0] fill_claim_rob,
    input wire [$clog2(PREGS)-1:0] fill_claim_tag,
    input wire [DATA_BITS-1:0] fill_claim_data,

    // Results
    input wire [ISSUE_WIDTH-1:0] s_result_valid,
    input wire [ISSUE_WIDTH*DATA_BITS-1:0] s_result_data,

    // Flush
    input wire s_flush_valid,
    input wire [pyr_index_bits(THREADS)-1:0] s_flush_thread,
    input wire [ROB_BITS-1:0] s_flush_rob,

    // Issue ports
    output wire [ISSUE_WIDTH-1:0] m_issue_valid,
    output wire [ISSUE_WIDTH*pyr_index_bits(THREADS)-1:0] m_issue_thread,
    output wire [ISSUE_WIDTH*ROB_BITS-1:0] m_issue_rob,
    output wire [ISSUE_WIDTH*OP_BITS-1:0] m_issue_opcode,
    output wire [ISSUE_WIDTH*2-1:0] m_issue_class,
    output wire [ISSUE_WIDTH-1:0] m_issue_dest_valid,
    output wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] m_issue_dest_tag,
    output wire [ISSUE_WIDTH*DATA_BITS-1:0] m_issue_operand0,
    output wire [ISSUE_WIDTH*DATA_BITS-1:0] m_issue_operand1,

    // Bypass skip
    output wire [2*ISSUE_WIDTH-1:0] ar_skip,

    // Fill broadcast
    output wire fill_bcast_valid,
    output wire [$clog2(PREGS)-1:0] fill_bcast_tag,
    output wire [pyr_index_bits(THREADS)-1:0] fill_bcast_thread,
    output wire [ROB_BITS-1:0] fill_bcast_rob,

    // Write lanes
    output wire [2*ISSUE_WIDTH:0] wr_due,
    output wire [2*ISSUE_WIDTH:0] wr_valid,
    output wire [(2*ISSUE_WIDTH+1)*$clog2(PREGS)-1:0] wr_tag,
    output wire [(2*ISSUE_WIDTH+1)*DATA_BITS-1:0] wr_data,

    // Completion
    output wire [2*ISSUE_WIDTH:0] m_cmpl_valid,
    output wire [(2*ISSUE_WIDTH+1)*pyr_index_bits(THREADS)-1:0] m_cmpl_thread,
    output wire [(2*ISSUE_WIDTH+1)*ROB_BITS-1:0] m_cmpl_rob
);

  `include "pyr_defs.vh"

  // Producer lookahead: a result due now, and up to three cycles ahead for
  // the issue-port cycle of a two-beat read seen from arbitration.
  localparam DUE_SLOTS = 4;
  localparam DUE_NOW = 0;
  localparam DUE_READ = 1;
  localparam DUE_ISSUE = 2;
  localparam DUE_LATE_ISSUE = 3;
  localparam HOLD_LANE = ISSUE_WIDTH;
  localparam FILL_WRITE_LANE = 2 * ISSUE_WIDTH;

  // Per-port producer timing
  wire [ISSUE_WIDTH*DUE_SLOTS-1:0] port_due_valid;
  wire [ISSUE_WIDTH*DUE_SLOTS*TAG_BITS-1:0] port_due_tag;
  wire [ISSUE_WIDTH-1:0] port_due_hold;
  wire [ISSUE_WIDTH*DUE_SLOTS-1:0] port_read_due;

  // Hold registers
  wire [ISSUE_WIDTH-1:0] hold_valid;
  wire [ISSUE_WIDTH*TAG_BITS-1:0] hold_tag;
  wire [ISSUE_WIDTH*DATA_BITS-1:0] hold_data;

  // Fill delay line
  wire [DUE_SLOTS-1:0] fill_due_valid;
  wire [DUE_SLOTS*TAG_BITS-1:0] fill_due_tag;
  wire [DATA_BITS-1:0] fill_data;

  // Producers by lane, result ports then the fill
  wire [LANES-1:0] now_valid;
  wire [LANES*TAG_BITS-1:0] now_tag;
  wire [LANES-1:0] next_valid;
  wire [LANES*TAG_BITS-1:0] next_tag;
  wire [LANES*DATA_BITS-1:0] lane_data = {fill_data, s_result_data};

  genvar port;
  genvar source;

  generate
    for (port = 0; port < ISSUE_WIDTH; port = port + 1) begin : gen_port
      pyr_byp_port #(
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
          .PORT(port),
          .DUE_SLOTS(DUE_SLOTS)
      ) u_port (
          .clk(clk),
          .rst(rst),
          .rd_valid(rd_valid[port]),
          .rd_last(rd_last[port]),
          .rd_pass(rd_pass[port]),
          .rd_flush(rd_flush[port]),
          .rd_thread(rd_thread[port*THREAD_BITS+:THREAD_BITS]),
          .rd_rob(rd_rob[port*ROB_BITS+:ROB_BITS]),
          .rd_opcode(rd_opcode[port*OP_BITS+:OP_BITS]),
          .rd_class(rd_class[port*CLASS_BITS+:CLASS_BITS]),
          .rd_dest_valid(rd_dest_valid[port]),
          .rd_dest_tag(rd_dest_tag[port*TAG_BITS+:TAG_BITS]),
          .rd_hold(rd_hold[port]),
          .rd_spec_self(rd_spec_self[port*SPEC_BITS+:SPEC_BITS]),
          .spec_miss(spec_miss),
          .s_result_valid(s_result_valid[port]),
          .s_result_data(s_result_data[port*DATA_BITS+:DATA_BITS]),
          .s_flush_valid(s_flush_valid),
          .s_flush_thread(s_flush_thread),
          .s_flush_rob(s_flush_rob),
          .m_issue_valid(m_issue_valid[port]),
          .m_issue_thread(m_issue_thread[port*THREAD_BITS+:THREAD_BITS]),
          .m_issue_rob(m_issue_rob[port*ROB_BITS+:ROB_BITS]),
          .m_issue_opcode(m_issue_opcode[port*OP_BITS+:OP_BITS]),
          .m_issue_class(m_issue_class[port*CLASS_BITS+:CLASS_BITS]),
          .m_issue_dest_valid(m_issue_dest_valid[port]),
          .m_issue_dest_tag(m_issue_dest_tag[port*TAG_BITS+:TAG_BITS]),
          .due_valid(port_due_valid[port*DUE_SLOTS+:DUE_SLOTS]),
          .due_tag(port_due_tag[port*DUE_SLOTS*TAG_BITS+:DUE_SLOTS*TAG_BITS]),
          .due_hold(port_due_hold[port]),
          .read_due_valid(port_read_due[port*DUE_SLOTS+:DUE_SLOTS]),
          .hold_valid(hold_valid[port]),
          .hold_tag(hold_tag[port*TAG_BITS+:TAG_BITS]),
          .hold_data(hold_data[port*DATA_BITS+:DATA_BITS]),
          .direct_write_due(wr_due[port]),
          .direct_write_valid(wr_valid[port]),
          .direct_write_tag(wr_tag[port*TAG_BITS+:TAG_BITS]),
          .direct_write_data(wr_data[port*DATA_BITS+:DATA_BITS]),
          .held_write_due(wr_due[HOLD_LANE+port]),
          .held_write_valid(wr_valid[HOLD_LANE+port]),
          .held_write_tag(wr_tag[(HOLD_LANE+port)*TAG_BITS+:TAG_BITS]),
          .held_write_data(wr_data[(HOLD_LANE+port)*DATA_BITS+:DATA_BITS]),
          .direct_cmpl_valid(m_cmpl_valid[port]),
          .direct_cmpl_thread(m_cmpl_thread[port*THREAD_BITS+:THREAD_BITS]),
          .direct_cmpl_rob(m_cmpl_rob[port*ROB_BITS+:ROB_BITS]),
          .held_cmpl_valid(m_cmpl_valid[HOLD_LANE+port]),
          .held_cmpl_thread(m_cmpl_thread[(HOLD_LANE+port)*THREAD_BITS+:THREAD_BITS]),
          .held_cmpl_rob(m_cmpl_rob[(HOLD_LANE+port)*ROB_BITS+:ROB_BITS])
      );

      // Gather producers by lane
      assign now_valid[port] = port_due_valid[port*DUE_SLOTS+DUE_NOW];
      assign now_tag[port*TAG_BITS+:TAG_BITS] =
          port_due_tag[(port*DUE_SLOTS+DUE_NOW)*TAG_BITS+:TAG_BITS];
      assign next_valid[port] = port_due_valid[port*DUE_SLOTS+DUE_READ];
      assign next_tag[port*TAG_BITS+:TAG_BITS] =
          port_due_tag[(port*DUE_SLOTS+DUE_READ)*TAG_BITS+:TAG_BITS];
    end
  endgenerate

  pyr_byp_fill #(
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
      .DUE_SLOTS(DUE_SLOTS)
  ) u_fill (
      .clk(clk),
      .rst(rst),
      .fill_claim_valid(fill_claim_valid),
      .fill_claim_dest_valid(fill_claim_dest_valid),
      .fill_claim_thread(fill_claim_thread),
      .fill_claim_rob(fill_claim_rob),
      .fill_claim_tag(fill_claim_tag),
      .fill_claim_data(fill_claim_data),
      .s_flush_valid(s_flush_valid),
      .s_flush_thread(s_flush_thread),
      .s_flush_rob(s_flush_rob),
      .fill_bcast_valid(fill_bcast_valid),
      .fill_bcast_tag(fill_bcast_tag),
      .fill_bcast_thread(fill_bcast_thread),
      .fill_bcast_rob(fill_bcast_rob),
      .due_valid(fill_due_valid),
      .due_tag(fill_due_tag),
      .write_due(wr_due[FILL_WRITE_LANE]),
      .write_valid(wr_valid[FILL_WRITE_LANE]),
      .write_tag(wr_tag[FILL_WRITE_LANE*TAG_BITS+:TAG_BITS]),
      .write_data(fill_data),
      .cmpl_valid(m_cmpl_valid[FILL_WRITE_LANE]),
      .cmpl_thread(m_cmpl_thread[FILL_WRITE_LANE*THREAD_BITS+:THREAD_BITS]),
      .cmpl_rob(m_cmpl_rob[FILL_WRITE_LANE*ROB_BITS+:ROB_BITS])
  );

  assign wr_data[FILL_WRITE_LANE*DATA_BITS+:DATA_BITS] = fill_data;

  assign now_valid[FILL_LANE] = fill_due_valid[DUE_NOW];
  assign now_tag[FILL_LANE*TAG_BITS+:TAG_BITS] = fill_due_tag[DUE_NOW*TAG_BITS+:TAG_BITS];
  assign next_valid[FILL_LANE] = fill_due_valid[DUE_READ];
  assign next_tag[FILL_LANE*TAG_BITS+:TAG_BITS] = fill_due_tag[DUE_READ*TAG_BITS+:TAG_BITS];

  // Read-stage and issue-stage bypass per operand slot
  generate
    for (port = 0; port < ISSUE_WIDTH; port = port + 1) begin : gen_issue
      for (source = 0; source < 2; source = source + 1) begin : gen_source
        localparam SLOT = 2 * port + source;

        wire src_valid = (source == 0) ? rd_src0_valid[port] : rd_src1_valid[port];
        wire [TAG_BITS-1:0] src_tag = (source == 0) ? rd_src0_tag[port*TAG_BITS+:TAG_BITS]
            : rd_src1_tag[port*TAG_BITS+:TAG_BITS];
        wire [DATA_BITS-1:0] operand;

        pyr_byp_operand #(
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
        ) u_operand (
            .clk(clk),
            .rst(rst),
            .rd_load(rd_valid[port]),
            .src_valid(src_valid),
            .src_tag(src_tag),
            .slot_read(rd_slot_read[SLOT]),
            .slot_data(slot_data[SLOT*DATA_BITS+:DATA_BITS]),
            .now_valid(now_valid),
            .now_tag(now_tag),
            .lane_data(lane_data),
            .hold_valid(hold_valid),
            .hold_tag(hold_tag),
            .hold_data(hold_data),
            .next_valid(next_valid),
            .next_tag(next_tag),
            .operand(operand)
        );

        if (source == 0) begin : gen_operand0
          assign m_issue_operand0[port*DATA_BITS+:DATA_BITS] = operand;
        end else begin : gen_operand1
          assign m_issue_operand1[port*DATA_BITS+:DATA_BITS] = operand;
        end
      end
    end
  endgenerate

  // Skip information for the arbitration stage
  // An operand is flagged when its value is on a result port, the fill lane
  // or a hold register in its read cycle, or on a result port or the fill
  // lane in its issue-port cycle. A held value written in the second read
  // cycle of a two-beat read was on its result port in the first, so the
  // hold registers are checked one cycle ahead only.
  //
  // A port delivers at most one result per cycle, so the micro-op in the read
  // stage and the one in flight never both fill a port's issue-cycle slot.
  // Each port's slot therefore takes one tag, selected ahead of the compare,
  // which keeps the source tags' fanout and the OR tree of every skip flag
  // small.
  localparam READ_CANDIDATES = 2 * ISSUE_WIDTH + 1;
  localparam ISSUE_CANDIDATES = ISSUE_WIDTH + 1;

  wire [READ_CANDIDATES-1:0] read_valid;
  wire [READ_CANDIDATES*TAG_BITS-1:0] read_tag;
  wire [ISSUE_CANDIDATES-1:0] issue_valid;
  wire [ISSUE_CANDIDATES*TAG_BITS-1:0] issue_tag;
  wire [ISSUE_CANDIDATES-1:0] late_valid;
  wire [ISSUE_CANDIDATES*TAG_BITS-1:0] late_tag;

  // Gather the producers of each cycle
  generate
    for (port = 0; port < ISSUE_WIDTH; port = port + 1) begin : gen_candidate
      wire issue_from_read = port_read_due[port*DUE_SLOTS+DUE_ISSUE];
      wire late_from_read = port_read_due[port*DUE_SLOTS+DUE_LATE_ISSUE];
      wire [TAG_BITS-1:0] read_stage_tag = rd_dest_tag[port*TAG_BITS+:TAG_BITS];

      assign read_valid[2*port] = port_due_hold[port];
      assign read_tag[2*port*TAG_BITS+:TAG_BITS] =
          port_due_tag[(port*DUE_SLOTS+DUE_NOW)*TAG_BITS+:TAG_BITS];
      assign read_valid[2*port+1] = port_due_valid[port*DUE_SLOTS+DUE_READ];
      assign read_tag[(2*port+1)*TAG_BITS+:TAG_BITS] =
          port_due_tag[(port*DUE_SLOTS+DUE_READ)*TAG_BITS+:TAG_BITS];

      assign issue_valid[port] = issue_from_read | port_due_valid[port*DUE_SLOTS+DUE_ISSUE];
      assign issue_tag[port*TAG_BITS+:TAG_BITS] = issue_from_read ? read_stage_tag :
          port_due_tag[(port*DUE_SLOTS+DUE_ISSUE)*TAG_BITS+:TAG_BITS];
      assign late_valid[port] = late_from_read | port_due_valid[port*DUE_SLOTS+DUE_LATE_ISSUE];
      assign late_tag[port*TAG_BITS+:TAG_BITS] = late_from_read ? read_stage_tag :
          port_due_tag[(port*DUE_SLOTS+DUE_LATE_ISSUE)*TAG_BITS+:TAG_BITS];
    end
  endgenerate

  assign read_valid[READ_CANDIDATES-1] = fill_due_valid[DUE_READ];
  assign read_tag[(READ_CANDIDATES-1)*TAG_BITS+:TAG_BITS] =
      fill_due_tag[DUE_READ*TAG_BITS+:TAG_BITS];
  assign issue_valid[ISSUE_CANDIDATES-1] = fill_due_valid[DUE_ISSUE];
  assign issue_tag[(ISSUE_CANDIDATES-1)*TAG_BITS+:TAG_BITS] =
      fill_due_tag[DUE_ISSUE*TAG_BITS+:TAG_BITS];
  assign late_valid[ISSUE_CANDIDATES-1] = fill_due_valid[DUE_LATE_ISSUE];
  assign late_tag[(ISSUE_CANDIDATES-1)*TAG_BITS+:TAG_BITS] =
      fill_due_tag[DUE_LATE_ISSUE*TAG_BITS+:TAG_BITS];

  // Compare every source with the producers
  generate
    for (port = 0; port < ISSUE_WIDTH; port = port + 1) begin : gen_skip
      for (source = 0; source < 2; source = source + 1) begin : gen_source
        localparam SLOT = 2 * port + source;

        wire src_valid = (source == 0) ? ar_src0_valid[port] : ar_src1_valid[port];
        wire [TAG_BITS-1:0] src_tag = (source == 0) ? ar_src0_tag[port*TAG_BITS+:TAG_BITS]
            : ar_src1_tag[port*TAG_BITS+:TAG_BITS];
        wire [READ_CANDIDATES-1:0] read_match;
        wire [ISSUE_CANDIDATES-1:0] issue_match;
        wire [ISSUE_CANDIDATES-1:0] late_match;
        genvar candidate;

        for (candidate = 0; candidate < READ_CANDIDATES; candidate = candidate + 1) begin : gen_read
          assign read_match[candidate] = read_valid[candidate]
              && read_tag[candidate*TAG_BITS+:TAG_BITS] == src_tag;
        end

        for (candidate = 0; candidate < ISSUE_CANDIDATES; candidate = candidate + 1) begin : gen_issue
          assign issue_match[candidate] = issue_valid[candidate]
              && issue_tag[candidate*TAG_BITS+:TAG_BITS] == src_tag;
          assign late_match[candidate] = late_valid[candidate]
              && late_tag[candidate*TAG_BITS+:TAG_BITS] == src_tag;
        end

        assign ar_skip[SLOT] = src_valid
            && (|read_match || |issue_match || (TWO_BEAT != 0 && ar_two_beat[port] && |late_match));
      end
    end
  endgenerate

endmodule
