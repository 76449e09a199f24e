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
    // The top slot is lower than no other slot, so its valid bit goes unused
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [ISSUE_WIDTH-1:0] s_disp_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [ISSUE_WIDTH*2-1:0] s_disp_class,
    input wire [ISSUE_WIDTH-1:0] s_disp_src0_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] s_disp_src0_tag,
    input wire [ISSUE_WIDTH-1:0] s_disp_src1_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] s_disp_src1_tag,
    // The count of a port that is alone in its class is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [ISSUE_WIDTH*$clog2(IQ_ENTRIES+1)-1:0] port_count,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [ISSUE_WIDTH*$clog2(ISSUE_WIDTH)-1:0] disp_port,
    output wire [ISSUE_WIDTH-1:0] disp_two_beat
);

  `include "pyr_defs.vh"

  localparam MIXED_PORTS = pyr_mixed_ports(ISSUE_WIDTH);
  localparam SUM_LEVELS = $clog2(ISSUE_WIDTH) + 1;
  localparam DIFF_BITS = OCCUPANCY_BITS + 2;

  // Convolve two one-hot counts, dropping sums of W and more
  function [ISSUE_WIDTH-1:0] add_onehot;
    input [ISSUE_WIDTH-1:0] left;
    input [ISSUE_WIDTH-1:0] right;
    integer sum;
    integer a;
    begin
      for (sum = 0; sum < ISSUE_WIDTH; sum = sum + 1) begin
        add_onehot[sum] = 1'b0;
        for (a = 0; a <= sum; a = a + 1) begin
          add_onehot[sum] = add_onehot[sum] | (left[a] & right[sum-a]);
        end
      end
    end
  endfunction

  // Count the set bits of a slot vector as a one-hot value
  //
  // The counts of single bits are convolved in a tree. Only lower slots are
  // counted, so the sum stays below W.
  function [ISSUE_WIDTH-1:0] count_onehot;
    input [ISSUE_WIDTH-1:0] bits;
    reg [ISSUE_WIDTH*ISSUE_WIDTH-1:0] part;
    integer span;
    integer i;
    begin
      part = {ISSUE_WIDTH * ISSUE_WIDTH{1'b0}};
      for (i = 0; i < ISSUE_WIDTH; i = i + 1) begin
        part[i*ISSUE_WIDTH]   = ~bits[i];
        part[i*ISSUE_WIDTH+1] = bits[i];
      end
      for (span = 1; span < ISSUE_WIDTH; span = span * 2) begin
        for (i = 0; i + span < ISSUE_WIDTH; i = i + 2 * span) begin
          part[i*ISSUE_WIDTH+:ISSUE_WIDTH] =
              add_onehot(part[i*ISSUE_WIDTH+:ISSUE_WIDTH], part[(i+span)*ISSUE_WIDTH+:ISSUE_WIDTH]);
        end
      end
      count_onehot = part[ISSUE_WIDTH-1:0];
    end
  endfunction

  // Count the ports of a class
  function integer class_ports;
    input integer kind;
    integer p;
    begin
      class_ports = 0;
      for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin
        if (PORT_CLASSES[p*MASK_BITS+kind]) begin
          class_ports = class_ports + 1;
        end
      end
    end
  endfunction

  // Find the lowest port of a class, zero when it has none
  function [PORT_BITS-1:0] first_port;
    input integer kind;
    integer p;
    begin
      first_port = {PORT_BITS{1'b0}};
      for (p = ISSUE_WIDTH - 1; p >= 0; p = p - 1) begin
        if (PORT_CLASSES[p*MASK_BITS+kind]) begin
          first_port = p[PORT_BITS-1:0];
        end
      end
    end
  endfunction

  // Mark two-beat reads
  genvar k;
  genvar p;
  genvar q;
  genvar j;
  genvar v;
  genvar c;
  genvar step;

  generate
    for (k = 0; k < ISSUE_WIDTH; k = k + 1) begin : g_two_beat
      wire [TAG_BITS-1:0] tag0 = s_disp_src0_tag[k*TAG_BITS+:TAG_BITS];
      wire [TAG_BITS-1:0] tag1 = s_disp_src1_tag[k*TAG_BITS+:TAG_BITS];

      assign disp_two_beat[k] = (TWO_BEAT == 1) && s_disp_src0_valid[k] && s_disp_src1_valid[k]
          && (tag0 != tag1) && (tag0[BANK_BITS-1:0] == tag1[BANK_BITS-1:0]);
    end
  endgenerate

  // Bind each slot to the least loaded port of its class
  generate
    if (MIXED_PORTS == 0) begin : g_bind_rank
      localparam CLASSES = 3;

      // Find the port of every pick of a class
      //
      // Successive picks of one class walk the levels (count + j, port) in
      // order. Pick r lands on port p at level count_p + j when the levels of
      // the other ports of the class below it number r - j. Each other port q
      // has clamp(gap + j, 0, W) of them, where the gap is count_p - count_q,
      // plus one when q is the lower port. The sums are kept one-hot.
      wire [ISSUE_WIDTH*ISSUE_WIDTH-1:0] pick;

      for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin : g_port
        wire [ISSUE_WIDTH*ISSUE_WIDTH-1:0] below;

        for (j = 0; j < ISSUE_WIDTH; j = j + 1) begin : g_level
          wire [ISSUE_WIDTH*ISSUE_WIDTH-1:0] term;

          for (q = 0; q < ISSUE_WIDTH; q = q + 1) begin : g_other
            if (q != p && PORT_CLASSES[q*MASK_BITS+:MASK_BITS]
                == PORT_CLASSES[p*MASK_BITS+:MASK_BITS]) begin : g_same
              wire [OCCUPANCY_BITS-1:0] count = port_count[p*OCCUPANCY_BITS+:OCCUPANCY_BITS];
              wire [OCCUPANCY_BITS-1:0] other = port_count[q*OCCUPANCY_BITS+:OCCUPANCY_BITS];
              wire signed [DIFF_BITS-1:0] gap = $signed(
                  {2'b00, count}
              ) - $signed(
                  {2'b00, other}
              ) + ((q < p) ? 1 : 0);
              for (v = 0; v < ISSUE_WIDTH; v = v + 1) begin : g_value
                if (v == 0) begin : g_none
                  assign term[q*ISSUE_WIDTH+v] = (gap <= -j);
                end else begin : g_some
                  assign term[q*ISSUE_WIDTH+v] = (gap == v - j);
                end
              end
            end else begin : g_none
              assign term[q*ISSUE_WIDTH+:ISSUE_WIDTH] = {{(ISSUE_WIDTH - 1) {1'b0}}, 1'b1};
            end
          end

          // Add the terms in a tree, each level halving their number
          for (step = 0; step < SUM_LEVELS; step = step + 1) begin : g_sum
            localparam NODES = (ISSUE_WIDTH + (1 << step) - 1) >> step;
            localparam PREVIOUS_SIZE = (step > 0) ? (1 << step) / 2 : 1;
            localparam PREVIOUS_NODES = (ISSUE_WIDTH + PREVIOUS_SIZE - 1) / PREVIOUS_SIZE;
            wire [NODES*ISSUE_WIDTH-1:0] total;

            for (q = 0; q < NODES; q = q + 1) begin : g_node
              if (step == 0) begin : g_term
                assign total[q*ISSUE_WIDTH+:ISSUE_WIDTH] = term[q*ISSUE_WIDTH+:ISSUE_WIDTH];
              end else if (2 * q + 1 < PREVIOUS_NODES) begin : g_add
                assign total[q*ISSUE_WIDTH+:ISSUE_WIDTH] = add_onehot(
                    g_sum[step-1].total[2*q*ISSUE_WIDTH+:ISSUE_WIDTH],
                    g_sum[step-1].total[(2*q+1)*ISSUE_WIDTH+:ISSUE_WIDTH]
                );
              end else begin : g_keep
                assign total[q*ISSUE_WIDTH+:ISSUE_WIDTH] = g_sum[step-1].total[2*q*ISSUE_WIDTH+:ISSUE_WIDTH];
              end
            end
          end

          assign below[j*ISSUE_WIDTH+:ISSUE_WIDTH] = g_sum[SUM_LEVELS-1].total;
        end

        // Pick r lands here when some level j has r - j levels below it
        for (j = 0; j < ISSUE_WIDTH; j = j + 1) begin : g_lands
          wire [ISSUE_WIDTH-1:0] hits;

          for (v = 0; v < ISSUE_WIDTH; v = v + 1) begin : g_level
            if (v <= j) begin : g_reach
              assign hits[v] = below[v*ISSUE_WIDTH+j-v];
            end else begin : g_beyond
              assign hits[v] = 1'b0;
            end
          end

          assign pick[p*ISSUE_WIDTH+j] = |hits;
        end
      end

      // Encode the port of each pick of each class
      wire [CLASSES*ISSUE_WIDTH*PORT_BITS-1:0] pick_code;

      for (c = 0; c < CLASSES; c = c + 1) begin : g_class
        for (j = 0; j < ISSUE_WIDTH; j = j + 1) begin : g_pick
          for (v = 0; v < PORT_BITS; v = v + 1) begin : g_bit
            wire [ISSUE_WIDTH-1:0] ports;

            for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin : g_port
              if (PORT_CLASSES[p*MASK_BITS+c] && ((p >> v) % 2 == 1)) begin : g_match
                assign ports[p] = pick[p*ISSUE_WIDTH+j];
              end else begin : g_other
                assign ports[p] = 1'b0;
              end
            end

            assign pick_code[(c*ISSUE_WIDTH+j)*PORT_BITS+v] = |ports;
          end
        end
      end

      // Rank each slot among the valid lower slots of every class
      //
      // The rank also counts lower slots that this cycle's flush removes, to
      // keep the flush compare off the binding. Each slot takes the port of
      // every class and selects by its own class last, because its class bits
      // arrive late with a slow edge and must drive only that select.
      reg [ISSUE_WIDTH*CLASSES-1:0] slot_kind;
      integer slot;
      integer kind;

      always @(*) begin
        for (slot = 0; slot < ISSUE_WIDTH; slot = slot + 1) begin
          for (kind = 0; kind < CLASSES; kind = kind + 1) begin
            slot_kind[slot*CLASSES+kind] = (s_disp_class[slot*CLASS_BITS+:CLASS_BITS] == kind[CLASS_BITS-1:0]);
          end
        end
      end

      for (k = 0; k < ISSUE_WIDTH; k = k + 1) begin : g_slot
        wire [CLASSES*PORT_BITS-1:0] class_port;

        for (c = 0; c < CLASSES; c = c + 1) begin : g_class
          localparam PORTS = class_ports(c);

          if (PORTS < 2) begin : g_fixed
            // A class with one port or none needs no rank
            assign class_port[c*PORT_BITS+:PORT_BITS] = first_port(c);
          end else begin : g_ranked
            // Count the valid lower slots of this class
            reg [ISSUE_WIDTH-1:0] lower;
            integer other;

            always @(*) begin
              for (other = 0; other < ISSUE_WIDTH; other = other + 1) begin
                lower[other] = (other < k) && s_disp_valid[other] && slot_kind[other*CLASSES+c];
              end
            end

            wire [ISSUE_WIDTH-1:0] rank = count_onehot(lower);

            // Take the pick of that rank
            for (j = 0; j < PORT_BITS; j = j + 1) begin : g_port_bit
              wire [ISSUE_WIDTH-1:0] column;

              for (v = 0; v < ISSUE_WIDTH; v = v + 1) begin : g_rank
                assign column[v] = pick_code[(c*ISSUE_WIDTH+v)*PORT_BITS+j];
              end

              assign class_port[c*PORT_BITS+j] = |(rank & column);
            end
          end
        end

        // Select the port of the slot's own class
        wire [CLASSES-1:0] own_kind = slot_kind[k*CLASSES+:CLASSES];

        assign disp_port[k*PORT_BITS+:PORT_BITS] =
            ({PORT_BITS{own_kind[CLASS_ALU]}} & class_port[CLASS_ALU*PORT_BITS+:PORT_BITS])
            | ({PORT_BITS{own_kind[CLASS_MUL]}} & class_port[CLASS_MUL*PORT_BITS+:PORT_BITS])
            | ({PORT_BITS{own_kind[CLASS_LOAD]}} & class_port[CLASS_LOAD*PORT_BITS+:PORT_BITS]);
      end
    end else begin : g_bind_chain
      // A port shared by classes links the picks of all slots, so they are
      // made one after another. The shipped builds of this kind are at most
      // four wide.
      //
      // Between picks, each pair of ports p < q keeps count_p - count_q as a
      // thermometer code (bit x set when the difference is at most
      // x - SPREAD). A pick then only shifts the codes of the winner's pairs.
      // The difference is clamped at SPREAD, which W picks cannot bring back
      // to zero.
      localparam SPREAD = ISSUE_WIDTH + 1;
      localparam CODE_BITS = 2 * SPREAD + 1;
      localparam PAIR_BITS = ISSUE_WIDTH * ISSUE_WIDTH * CODE_BITS;

      for (k = 0; k < ISSUE_WIDTH; k = k + 1) begin : g_pick
        wire [  PAIR_BITS-1:0] code;
        wire [ISSUE_WIDTH-1:0] wins;

        for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin : g_port
          for (q = 0; q < ISSUE_WIDTH; q = q + 1) begin : g_other
            localparam AT = (p * ISSUE_WIDTH + q) * CODE_BITS;

            if (q <= p) begin : g_unused
              assign code[AT+:CODE_BITS] = {CODE_BITS{1'b0}};
            end else if (k == 0) begin : g_start
              wire signed [DIFF_BITS-1:0] gap = $signed(
                  {2'b00, port_count[p*OCCUPANCY_BITS+:OCCUPANCY_BITS]}
              ) - $signed(
                  {2'b00, port_count[q*OCCUPANCY_BITS+:OCCUPANCY_BITS]}
              );

              for (v = 0; v < CODE_BITS; v = v + 1) begin : g_bit
                localparam integer LIMIT_VALUE = v - SPREAD;
                localparam signed [DIFF_BITS-1:0] LIMIT = LIMIT_VALUE[DIFF_BITS-1:0];
                assign code[AT+v] = (gap <= LIMIT);
              end
            end else begin : g_shift
              wire [CODE_BITS-1:0] last = g_pick[k-1].code[AT+:CODE_BITS];
              wire up = s_disp_valid[k-1] & g_pick[k-1].wins[p];
              wire down = s_disp_valid[k-1] & g_pick[k-1].wins[q];

              assign code[AT+:CODE_BITS] = up ? {last[CODE_BITS-2:0], 1'b0}
                  : down ? {1'b1, last[CODE_BITS-1:1]} : last;
            end
          end
        end

        // Pick the port of this slot, the lowest count and then the lowest index
        wire [CLASS_BITS-1:0] slot_class = s_disp_class[k*CLASS_BITS+:CLASS_BITS];
        wire [ISSUE_WIDTH-1:0] carried;
        reg [PORT_BITS-1:0] port_code;
        integer port;

        for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin : g_carried
          assign carried[p] = (slot_class == CLASS_ALU && PORT_CLASSES[p*MASK_BITS+MASK_ALU])
                || (slot_class == CLASS_MUL && PORT_CLASSES[p*MASK_BITS+MASK_MUL])
                || (slot_class == CLASS_LOAD && PORT_CLASSES[p*MASK_BITS+MASK_LOAD]);
        end

        for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin : g_win
          wire [ISSUE_WIDTH-1:0] beaten;

          for (q = 0; q < ISSUE_WIDTH; q = q + 1) begin : g_rival
            localparam AT = (((p < q) ? p : q) * ISSUE_WIDTH + ((p < q) ? q : p)) * CODE_BITS;

            if (q == p) begin : g_self
              assign beaten[q] = 1'b0;
            end else if (p < q) begin : g_higher
              assign beaten[q] = carried[q] & ~code[AT+SPREAD];
            end else begin : g_lower
              assign beaten[q] = carried[q] & code[AT+SPREAD];
            end
          end

          assign wins[p] = carried[p] & ~|beaten;
        end

        always @(*) begin
          port_code = {PORT_BITS{1'b0}};
          for (port = 0; port < ISSUE_WIDTH; port = port + 1) begin
            if (wins[port]) begin
              port_code = port_code | port[PORT_BITS-1:0];
            end
          end
        end

        assign disp_port[k*PORT_BITS+:PORT_BITS] = port_code;
      end
    end
  endgenerate

endmodule
