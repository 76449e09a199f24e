// Helper invariants for the induction proofs

module pyr_formal_lemmas #(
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
    parameter GUARD_WAIT = 64,
    parameter FILL_ENTRIES = 2,
    parameter FILL_STAGES = 9,
    parameter FLIGHT_HOLDERS = 9,
    parameter STAGES = 4,
    parameter SPEC_BITS = 4,
    parameter WRITE_COLUMNS = 6,
    parameter DRAIN_CYCLES = 5,
    parameter WAIT_BITS = 3
) (
    input wire clk,
    input wire rst,

    // Harness tables
    input wire [THREADS*(1<<ROB_BITS)-1:0] live_reg,
    input wire [THREADS*(1<<ROB_BITS)-1:0] issued_reg,
    input wire [THREADS*(1<<ROB_BITS)-1:0] waiting_reg,
    input wire [THREADS*(1<<ROB_BITS)-1:0] fill_owed_reg,
    input wire [THREADS*(1<<ROB_BITS)-1:0] fill_pending_reg,
    input wire [THREADS*(1<<ROB_BITS)-1:0] dest_valid_reg,
    input wire [THREADS*(1<<ROB_BITS)*$clog2(PREGS)-1:0] dest_tag_reg,

    // Harness execution stages, stage i holding the micro-op issued i+1 cycles ago
    input wire [ISSUE_WIDTH*STAGES-1:0] exec_valid,
    input wire [ISSUE_WIDTH*STAGES-1:0] exec_alive,
    input wire [ISSUE_WIDTH*STAGES*2-1:0] exec_class,
    input wire [ISSUE_WIDTH*STAGES*((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] exec_thread,
    input wire [ISSUE_WIDTH*STAGES*ROB_BITS-1:0] exec_rob,

    // Check the queue entries
    input wire [IQ_ENTRIES-1:0] entry_valid,
    input wire [IQ_ENTRIES-1:0] entry_waiting,
    input wire [IQ_ENTRIES*((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] entry_thread,
    input wire [IQ_ENTRIES*ROB_BITS-1:0] entry_rob,
    input wire [IQ_ENTRIES*2-1:0] entry_class,
    input wire [IQ_ENTRIES-1:0] entry_dest_valid,
    input wire [IQ_ENTRIES*$clog2(PREGS)-1:0] entry_dest_tag,
    input wire [IQ_ENTRIES*$clog2(ISSUE_WIDTH)-1:0] entry_port,
    input wire [IQ_ENTRIES-1:0] entry_src0_valid,
    input wire [IQ_ENTRIES*$clog2(PREGS)-1:0] entry_src0_tag,
    input wire [IQ_ENTRIES-1:0] entry_src1_valid,
    input wire [IQ_ENTRIES*$clog2(PREGS)-1:0] entry_src1_tag,
    input wire [IQ_ENTRIES-1:0] entry_two_beat,

    // Age matrix pair bits
    input wire [IQ_ENTRIES*IQ_ENTRIES-1:0] age_same_port,
    input wire [IQ_ENTRIES*IQ_ENTRIES-1:0] age_same_thread,

    // Issue group
    input wire [ISSUE_WIDTH-1:0] ar_valid,
    input wire [ISSUE_WIDTH*$clog2(IQ_ENTRIES)-1:0] ar_entry,
    input wire [ISSUE_WIDTH*((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] ar_thread,
    input wire [ISSUE_WIDTH*ROB_BITS-1:0] ar_rob,
    input wire [ISSUE_WIDTH*2-1:0] ar_class,
    input wire [ISSUE_WIDTH-1:0] ar_dest_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] ar_dest_tag,
    input wire [ISSUE_WIDTH*ISSUE_WIDTH-1:0] ar_older,
    input wire [ISSUE_WIDTH-1:0] ar_flush,
    input wire [ISSUE_WIDTH-1:0] ar_src0_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] ar_src0_tag,
    input wire [ISSUE_WIDTH-1:0] ar_src1_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] ar_src1_tag,
    input wire [ISSUE_WIDTH-1:0] ar_two_beat,
    input wire [ISSUE_WIDTH*SPEC_BITS-1:0] ar_spec_self,

    // Read stage
    input wire [ISSUE_WIDTH-1:0] rd_valid,
    input wire [ISSUE_WIDTH*$clog2(IQ_ENTRIES)-1:0] rd_entry,
    input wire [ISSUE_WIDTH*((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] rd_thread,
    input wire [ISSUE_WIDTH*ROB_BITS-1:0] rd_rob,
    input wire [ISSUE_WIDTH*2-1:0] rd_class,
    input wire [ISSUE_WIDTH-1:0] rd_dest_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] rd_dest_tag,
    input wire [ISSUE_WIDTH-1:0] rd_src0_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] rd_src0_tag,
    input wire [ISSUE_WIDTH-1:0] rd_src1_valid,
    input wire [ISSUE_WIDTH*$clog2(PREGS)-1:0] rd_src1_tag,
    input wire [ISSUE_WIDTH-1:0] rd_two_beat,
    input wire [ISSUE_WIDTH*SPEC_BITS-1:0] rd_spec_self,

    // Check the fill holders
    input wire [FILL_ENTRIES-1:0] buffer_valid,
    input wire [FILL_ENTRIES*((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] buffer_thread,
    input wire [FILL_ENTRIES*ROB_BITS-1:0] buffer_rob,
    input wire [FILL_STAGES-1:0] stage_valid,
    input wire [FILL_STAGES*((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] stage_thread,
    input wire [FILL_STAGES*ROB_BITS-1:0] stage_rob,
    input wire fill_cmpl_valid,
    input wire [((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] fill_cmpl_thread,
    input wire [ROB_BITS-1:0] fill_cmpl_rob,

    // Issue, flight, hold and completion registers of each port
    input wire [THREADS*(1<<ROB_BITS)-1:0] issuing,
    input wire [ISSUE_WIDTH-1:0] issue_valid,
    input wire [ISSUE_WIDTH*((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] issue_thread,
    input wire [ISSUE_WIDTH*ROB_BITS-1:0] issue_rob,
    input wire [ISSUE_WIDTH*2-1:0] issue_class,
    input wire [ISSUE_WIDTH*FLIGHT_HOLDERS-1:0] flight_valid,
    input wire [ISSUE_WIDTH*FLIGHT_HOLDERS*((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] flight_thread,
    input wire [ISSUE_WIDTH*FLIGHT_HOLDERS*ROB_BITS-1:0] flight_rob,
    input wire [ISSUE_WIDTH*(FLIGHT_HOLDERS-4)-1:0] flight_spec_any,
    input wire [ISSUE_WIDTH*(FLIGHT_HOLDERS-4)*SPEC_BITS-1:0] flight_spec,

    // Load resolution
    input wire [ISSUE_WIDTH*(LAT_LOAD-1)-1:0] load_valid,
    input wire [ISSUE_WIDTH*(LAT_LOAD-1)*4-1:0] load_slot,
    input wire [ISSUE_WIDTH*(LAT_LOAD-1)*((THREADS > 1) ? $clog2(THREADS) : 1)-1:0] load_thread,
    input wire [ISSUE_WIDTH*(LAT_LOAD-1)*ROB_BITS-1:0] load_rob,
    input wire [ISSUE_WIDTH-1:0] resolve_valid,
    input wire [ISSUE_WIDTH-1:0] resolve_hit,
    input wire [ISSUE_WIDTH*4-1:0] resolve_slot,
    input wire [ISSUE_WIDTH*STAGES-1:0] exec_miss,

    // Select limits
    input wire [ISSUE_WIDTH*(STAGES+1)-1:0] busy,
    input wire [ISSUE_WIDTH-1:0] second_beat,
    input wire [ISSUE_WIDTH-1:0] rd_last,
    input wire [ISSUE_WIDTH*3-1:0] ar_due_held,

    // Progress guard and the state its drain empties
    input wire guard_active,
    input wire guard_draining,
    input wire [2:0] guard_drain,
    input wire [$clog2(IQ_ENTRIES)-1:0] guard_entry,
    input wire [4:0] guard_cycles,
    input wire [2*IQ_ENTRIES-1:0] source_settled,
    input wire [ISSUE_WIDTH*SPEC_BITS-1:0] ar_spec,
    input wire [BANKS*WRITE_COLUMNS*((WRITE_PORTS > 1) ? 2 : 1)-1:0] write_table,
    input wire [BANKS-1:0] bank_busy,

    // Harness wait counts
    input wire [THREADS*(1<<ROB_BITS)*WAIT_BITS-1:0] wait_count,
    input wire [THREADS*(1<<ROB_BITS)*2-1:0] op_class
);

  localparam PORT_BITS = $clog2(ISSUE_WIDTH);
  localparam THREAD_BITS = (THREADS > 1) ? $clog2(THREADS) : 1;
  localparam TAG_BITS = $clog2(PREGS);
  localparam ENTRY_BITS = $clog2(IQ_ENTRIES);
  localparam ROB_IDS = 1 << ROB_BITS;
  localparam MICRO_OPS = THREADS * ROB_IDS;
  localparam ID_BITS = THREAD_BITS + ROB_BITS;
  localparam FILL_HOLDERS = FILL_ENTRIES + FILL_STAGES + 1;
  localparam BANK_BITS = $clog2(BANKS);
  localparam TWO_BEAT = (READ_PORTS == 1) ? 1 : 0;

  // Index of an issue port among the load ports
  function automatic integer load_index(input integer port);
    integer count;
    count = 0;
    for (integer p = 0; p < port; p = p + 1) begin
      if (PORT_CLASSES[3*p+2]) count = count + 1;
    end
    return count;
  endfunction

  // Latency of a class
  function automatic integer latency(input [1:0] class_code);
    case (class_code)
      2'd1: return LAT_MUL;
      2'd2: return LAT_LOAD;
      default: return LAT_ALU;
    endcase
  endfunction

  // Two-beat read of a pair of sources, as the dispatch binding marks it
  function automatic logic two_beat_of(input src0_valid, input [TAG_BITS-1:0] src0_tag,
                                       input src1_valid, input [TAG_BITS-1:0] src1_tag);
    return TWO_BEAT == 1 && src0_valid && src1_valid && src0_tag != src1_tag
        && src0_tag[BANK_BITS-1:0] == src1_tag[BANK_BITS-1:0];
  endfunction

  // Micro-op of a thread and ROB id, as an index into the harness tables
  function automatic [ID_BITS-1:0] id_of(input [THREAD_BITS-1:0] thread, input [ROB_BITS-1:0] rob);
    return {thread, rob};
  endfunction

  genvar i;
  genvar j;

`ifdef PYR_FORMAL_LEMMA_AGE
  // Check the age matrix
  generate
    for (i = 0; i < IQ_ENTRIES; i = i + 1) begin : g_age
      for (j = i + 1; j < IQ_ENTRIES; j = j + 1) begin : g_pair
        wire both = entry_valid[i] && entry_valid[j];

        lemma_age_port :
        assert property (@(posedge clk) rst || !both
            || age_same_port[i*IQ_ENTRIES+j]
            == (entry_port[i*PORT_BITS+:PORT_BITS] == entry_port[j*PORT_BITS+:PORT_BITS]));
        lemma_age_thread :
        assert property (@(posedge clk) rst || !both
            || age_same_thread[i*IQ_ENTRIES+j]
            == (entry_thread[i*THREAD_BITS+:THREAD_BITS] == entry_thread[j*THREAD_BITS+:THREAD_BITS]));
      end
    end

    for (i = 0; i < ISSUE_WIDTH; i = i + 1) begin : g_group
      for (j = i + 1; j < ISSUE_WIDTH; j = j + 1) begin : g_pair
        lemma_group_order :
        assert property (@(posedge clk) rst || !(ar_valid[i] && ar_valid[j])
            || ar_older[i*ISSUE_WIDTH+j] != ar_older[j*ISSUE_WIDTH+i]);
      end
    end
  endgenerate
`endif

`ifdef PYR_FORMAL_LEMMA_QUEUE
  // Queue entries
  generate
    for (i = 0; i < IQ_ENTRIES; i = i + 1) begin : g_entry
      wire [THREAD_BITS-1:0] thread = entry_thread[i*THREAD_BITS+:THREAD_BITS];
      wire [ID_BITS-1:0] id = id_of(thread, entry_rob[i*ROB_BITS+:ROB_BITS]);
      wire [1:0] class_code = entry_class[i*2+:2];
      wire [PORT_BITS-1:0] port = entry_port[i*PORT_BITS+:PORT_BITS];
      logic in_group;

      always_comb begin
        in_group = 1'b0;
        for (int p = 0; p < ISSUE_WIDTH; p++) begin
          if (ar_valid[p] && ar_entry[p*ENTRY_BITS+:ENTRY_BITS] == ENTRY_BITS'(i)) in_group = 1'b1;
          if (rd_valid[p] && rd_entry[p*ENTRY_BITS+:ENTRY_BITS] == ENTRY_BITS'(i)) in_group = 1'b1;
        end
      end

      lemma_entry_live :
      assert property (@(posedge clk) rst || !entry_valid[i]
          || (int'(thread) < THREADS && live_reg[id] && !issued_reg[id]));
      lemma_entry_dest :
      assert property (@(posedge clk) rst || !entry_valid[i]
          || (entry_dest_valid[i] == dest_valid_reg[id]
              && (!entry_dest_valid[i]
                  || entry_dest_tag[i*TAG_BITS+:TAG_BITS] == dest_tag_reg[id*TAG_BITS+:TAG_BITS])));
      lemma_entry_class :
      assert property (@(posedge clk) rst || !entry_valid[i]
          || (class_code <= 2'd2 && int'(port) < ISSUE_WIDTH
              && PORT_CLASSES[3*int'(port)+int'(class_code)]));
      lemma_entry_two_beat :
      assert property (@(posedge clk) rst || !entry_valid[i] || entry_two_beat[i] == two_beat_of(
          entry_src0_valid[i],
          entry_src0_tag[i*TAG_BITS+:TAG_BITS],
          entry_src1_valid[i],
          entry_src1_tag[i*TAG_BITS+:TAG_BITS]
      ));
      lemma_entry_selected :
      assert property (@(posedge clk) rst || !entry_valid[i] || entry_waiting[i] || in_group);

      for (j = i + 1; j < IQ_ENTRIES; j = j + 1) begin : g_pair
        lemma_entry_distinct :
        assert property (@(posedge clk) rst || !(entry_valid[i] && entry_valid[j]) || id != id_of(
            entry_thread[j*THREAD_BITS+:THREAD_BITS], entry_rob[j*ROB_BITS+:ROB_BITS]
        ));
      end
    end
  endgenerate

  // Check the issue group and read stage
  generate
    for (i = 0; i < ISSUE_WIDTH; i = i + 1) begin : g_stage
      wire [ENTRY_BITS-1:0] ar_at = ar_entry[i*ENTRY_BITS+:ENTRY_BITS];
      wire [ENTRY_BITS-1:0] rd_at = rd_entry[i*ENTRY_BITS+:ENTRY_BITS];

      lemma_group_entry :
      assert property (@(posedge clk) rst || !(ar_valid[i] && !ar_flush[i])
          || (entry_valid[ar_at] && !entry_waiting[ar_at]
              && int'(entry_port[ar_at*PORT_BITS+:PORT_BITS]) == i
              && entry_thread[ar_at*THREAD_BITS+:THREAD_BITS] == ar_thread[i*THREAD_BITS+:THREAD_BITS]
              && entry_rob[ar_at*ROB_BITS+:ROB_BITS] == ar_rob[i*ROB_BITS+:ROB_BITS]
              && entry_class[ar_at*2+:2] == ar_class[i*2+:2]
              && entry_dest_valid[ar_at] == ar_dest_valid[i]
              && entry_dest_tag[ar_at*TAG_BITS+:TAG_BITS] == ar_dest_tag[i*TAG_BITS+:TAG_BITS]
              && entry_src0_valid[ar_at] == ar_src0_valid[i]
              && entry_src0_tag[ar_at*TAG_BITS+:TAG_BITS] == ar_src0_tag[i*TAG_BITS+:TAG_BITS]
              && entry_src1_valid[ar_at] == ar_src1_valid[i]
              && entry_src1_tag[ar_at*TAG_BITS+:TAG_BITS] == ar_src1_tag[i*TAG_BITS+:TAG_BITS]
              && entry_two_beat[ar_at] == ar_two_beat[i]));
      lemma_read_entry :
      assert property (@(posedge clk) rst || !rd_valid[i]
          || (entry_valid[rd_at] && !entry_waiting[rd_at]
              && int'(entry_port[rd_at*PORT_BITS+:PORT_BITS]) == i
              && entry_thread[rd_at*THREAD_BITS+:THREAD_BITS] == rd_thread[i*THREAD_BITS+:THREAD_BITS]
              && entry_rob[rd_at*ROB_BITS+:ROB_BITS] == rd_rob[i*ROB_BITS+:ROB_BITS]
              && entry_class[rd_at*2+:2] == rd_class[i*2+:2]
              && entry_dest_valid[rd_at] == rd_dest_valid[i]
              && entry_dest_tag[rd_at*TAG_BITS+:TAG_BITS] == rd_dest_tag[i*TAG_BITS+:TAG_BITS]
              && entry_src0_valid[rd_at] == rd_src0_valid[i]
              && entry_src0_tag[rd_at*TAG_BITS+:TAG_BITS] == rd_src0_tag[i*TAG_BITS+:TAG_BITS]
              && entry_src1_valid[rd_at] == rd_src1_valid[i]
              && entry_src1_tag[rd_at*TAG_BITS+:TAG_BITS] == rd_src1_tag[i*TAG_BITS+:TAG_BITS]
              && (entry_two_beat[rd_at] && TWO_BEAT == 1) == rd_two_beat[i]));
      wire [SPEC_BITS-1:0] ar_self = ar_spec_self[i*SPEC_BITS+:SPEC_BITS];
      wire [SPEC_BITS-1:0] rd_self = rd_spec_self[i*SPEC_BITS+:SPEC_BITS];

      lemma_group_self :
      assert property (@(posedge clk) rst || !ar_valid[i]
          || (ar_class[i*2+:2] == 2'd2 ? (ar_self != '0 && (ar_self & (ar_self - 1'b1)) == '0)
                                       : ar_self == '0));
      lemma_read_self :
      assert property (@(posedge clk) rst || !rd_valid[i]
          || (rd_class[i*2+:2] == 2'd2 ? (rd_self != '0 && (rd_self & (rd_self - 1'b1)) == '0)
                                       : rd_self == '0));
      lemma_group_not_read :
      assert property (@(posedge clk) rst || !ar_valid[i] || !(rd_valid[i] && rd_at == ar_at));

      for (j = 0; j < ISSUE_WIDTH; j = j + 1) begin : g_other
        if (j != i) begin : g_pair
          lemma_stage_distinct :
          assert property (@(posedge clk) rst
              || !((ar_valid[i] || rd_valid[i]) && (ar_valid[j] || rd_valid[j]))
              || ((!ar_valid[i] || ((!ar_valid[j] || ar_at != ar_entry[j*ENTRY_BITS+:ENTRY_BITS])
                                     && (!rd_valid[j] || ar_at != rd_entry[j*ENTRY_BITS+:ENTRY_BITS])))
                  && (!rd_valid[i] || !rd_valid[j] || rd_at != rd_entry[j*ENTRY_BITS+:ENTRY_BITS])));
        end
      end
    end
  endgenerate
`endif

`ifdef PYR_FORMAL_LEMMA_TABLE
  // Check that the harness table states nest
  generate
    for (i = 0; i < MICRO_OPS; i = i + 1) begin : g_table
      lemma_waiting_live :
      assert property (@(posedge clk) rst || !waiting_reg[i] || (live_reg[i] && issued_reg[i]));
      lemma_owed_live :
      assert property (@(posedge clk) rst || !fill_owed_reg[i]
          || (live_reg[i] && issued_reg[i] && !waiting_reg[i] && !fill_pending_reg[i]));
      lemma_pending_live :
      assert property (@(posedge clk) rst || !fill_pending_reg[i]
          || (live_reg[i] && issued_reg[i] && !waiting_reg[i]));
    end
  endgenerate
`endif

`ifdef PYR_FORMAL_LEMMA_TABLE
  // Check the execution stages before the result
  generate
    for (i = 0; i < ISSUE_WIDTH * STAGES; i = i + 1) begin : g_exec
      wire [1:0] class_code = exec_class[i*2+:2];
      wire [ID_BITS-1:0] id = id_of(
          exec_thread[i*THREAD_BITS+:THREAD_BITS], exec_rob[i*ROB_BITS+:ROB_BITS]
      );
      wire before_result = (i % STAGES) < latency(
          class_code
      ) && !(class_code == 2'd2 && (i % STAGES) > LAT_LOAD - 2);

      lemma_stage_class :
      assert property (@(posedge clk) rst || !exec_alive[i]
          || (class_code <= 2'd2 && PORT_CLASSES[3*(i/STAGES)+int'(class_code)]));
      lemma_stage_waiting :
      assert property (@(posedge clk) rst || !(exec_alive[i] && before_result)
          || (int'(id) < MICRO_OPS && live_reg[id] && issued_reg[id] && waiting_reg[id]
              && !fill_owed_reg[id] && !fill_pending_reg[id]));
    end
  endgenerate
`endif

`ifdef PYR_FORMAL_LEMMA_TIME
  // Check the wait counts
  localparam HOLD = FLIGHT_HOLDERS - 2;
  localparam DIRECT_CMPL = FLIGHT_HOLDERS - 3;
  localparam HELD_CMPL = FLIGHT_HOLDERS - 4;

  generate
    for (i = 0; i < MICRO_OPS; i = i + 1) begin : g_wait
      wire [WAIT_BITS-1:0] waited = wait_count[i*WAIT_BITS+:WAIT_BITS];
      wire [1:0] class_code = op_class[i*2+:2];
      logic staged;
      logic held;
      logic reported;

      always_comb begin
        staged = 1'b0;
        held = 1'b0;
        reported = 1'b0;
        for (int p = 0; p < ISSUE_WIDTH; p++) begin
          for (int a = 0; a < STAGES; a++) begin
            if (int'(waited) == a + 1 && exec_alive[p*STAGES+a]
                && exec_class[(p*STAGES+a)*2+:2] == class_code
                && id_of(
                    exec_thread[(p*STAGES+a)*THREAD_BITS+:THREAD_BITS],
                    exec_rob[(p*STAGES+a)*ROB_BITS+:ROB_BITS]
                ) == ID_BITS'(i)) begin
              staged = 1'b1;
            end
          end
          for (int h = 0; h < FLIGHT_HOLDERS; h++) begin
            if (flight_valid[p*FLIGHT_HOLDERS+h] && id_of(
                    flight_thread[(p*FLIGHT_HOLDERS+h)*THREAD_BITS+:THREAD_BITS],
                    flight_rob[(p*FLIGHT_HOLDERS+h)*ROB_BITS+:ROB_BITS]
                ) == ID_BITS'(i)) begin
              if (h == HOLD || h == DIRECT_CMPL) held = 1'b1;
              if (h == HELD_CMPL) reported = 1'b1;
            end
          end
        end
      end

      lemma_wait_stage :
      assert property (@(posedge clk) rst || !waiting_reg[i] || (int'(waited) <= latency(
          class_code
      ) ? staged : int'(waited) == latency(
          class_code
      ) + 1 ? held : (int'(waited) == latency(
          class_code
      ) + 2 && reported)));
    end
  endgenerate
`endif

`ifdef PYR_FORMAL_LEMMA_GUARD
  // Check the guarded micro-op and the drain
  localparam COUNT_BITS = (WRITE_PORTS > 1) ? 2 : 1;
  wire [ENTRY_BITS-1:0] e = guard_entry;
  wire guard_settled = source_settled[2*e] && source_settled[2*e+1];
  wire serving = guard_active && !guard_draining;
  logic [BANKS*WRITE_COLUMNS-1:0] column_used;

  always_comb begin
    for (int k = 0; k < BANKS * WRITE_COLUMNS; k++) begin
      column_used[k] = write_table[k*COUNT_BITS+:COUNT_BITS] != '0;
    end
  end

  function automatic logic columns_free(input integer first, input integer last);
    columns_free = 1'b1;
    for (int b = 0; b < BANKS; b++) begin
      for (int c = first; c <= last; c++) begin
        if (column_used[b*WRITE_COLUMNS+c]) columns_free = 1'b0;
      end
    end
  endfunction

  lemma_guard_settled :
  assert property (@(posedge clk) rst || !(guard_active && entry_valid[e]) || guard_settled);
  lemma_guard_drain :
  assert property (@(posedge clk) rst || !(guard_active && guard_draining)
      || int'(guard_cycles) + int'(guard_drain) == DRAIN_CYCLES - 1);
  lemma_guard_drained :
  assert property (@(posedge clk) rst || !serving || int'(guard_cycles) >= DRAIN_CYCLES);
  lemma_guard_serve_start :
  assert property (@(posedge clk) rst || !(serving && int'(guard_cycles) == DRAIN_CYCLES)
      || (ar_valid == '0 && rd_valid == '0 && busy == '0 && second_beat == '0
          && bank_busy == '0 && columns_free(
      1, WRITE_COLUMNS - 1
  )));
  lemma_guard_serve_group :
  assert property (@(posedge clk) rst || !(serving && int'(guard_cycles) == DRAIN_CYCLES + 1)
      || (rd_valid == '0 && bank_busy == '0 && columns_free(
      0, WRITE_COLUMNS - 2
  )));

  generate
    for (i = 0; i < ISSUE_WIDTH; i = i + 1) begin : g_guard_port
      lemma_guard_alone :
      assert property (@(posedge clk) rst || !serving
          || ((!ar_valid[i] || ar_entry[i*ENTRY_BITS+:ENTRY_BITS] == e)
              && (!rd_valid[i] || rd_entry[i*ENTRY_BITS+:ENTRY_BITS] == e)));
      lemma_guard_spec :
      assert property (@(posedge clk) rst
          || !(guard_active && ar_valid[i] && ar_entry[i*ENTRY_BITS+:ENTRY_BITS] == e)
          || ar_spec[i*SPEC_BITS+:SPEC_BITS] == '0);
    end
  endgenerate
`endif

`ifdef PYR_FORMAL_LEMMA_FILL
  // Fill holders
  wire [FILL_HOLDERS-1:0] holder_valid = {fill_cmpl_valid, stage_valid, buffer_valid};
  wire [FILL_HOLDERS*ID_BITS-1:0] holder_id;

  generate
    for (i = 0; i < FILL_ENTRIES; i = i + 1) begin : g_buffer
      assign holder_id[i*ID_BITS+:ID_BITS] = id_of(
          buffer_thread[i*THREAD_BITS+:THREAD_BITS], buffer_rob[i*ROB_BITS+:ROB_BITS]
      );
    end
    for (i = 0; i < FILL_STAGES; i = i + 1) begin : g_delay
      assign holder_id[(FILL_ENTRIES+i)*ID_BITS+:ID_BITS] = id_of(
          stage_thread[i*THREAD_BITS+:THREAD_BITS], stage_rob[i*ROB_BITS+:ROB_BITS]
      );
    end
    assign holder_id[(FILL_HOLDERS-1)*ID_BITS+:ID_BITS] = id_of(fill_cmpl_thread, fill_cmpl_rob);

    for (i = 0; i < FILL_HOLDERS; i = i + 1) begin : g_holder
      wire [ID_BITS-1:0] id = holder_id[i*ID_BITS+:ID_BITS];

      lemma_fill_pending :
      assert property (@(posedge clk) rst || !holder_valid[i]
          || (int'(id) < MICRO_OPS && fill_pending_reg[id]));

      for (j = i + 1; j < FILL_HOLDERS; j = j + 1) begin : g_pair
        lemma_fill_distinct :
        assert property (@(posedge clk) rst || !(holder_valid[i] && holder_valid[j])
            || id != holder_id[j*ID_BITS+:ID_BITS]);
      end
    end
  endgenerate
`endif

`ifdef PYR_FORMAL_LEMMA_FLIGHT
  // Check the flight holders
  generate
    for (i = 0; i < ISSUE_WIDTH * FLIGHT_HOLDERS; i = i + 1) begin : g_flight
      wire [ID_BITS-1:0] id = id_of(
          flight_thread[i*THREAD_BITS+:THREAD_BITS], flight_rob[i*ROB_BITS+:ROB_BITS]
      );

      lemma_flight_issued :
      assert property (@(posedge clk) rst || !flight_valid[i]
          || (int'(id) < MICRO_OPS && live_reg[id] && (issued_reg[id] || issuing[id])
              && (waiting_reg[id] || issuing[id])));

      // The issue register and the flight slot of its latency hold one
      // micro-op in the issue cycle, so the issue register is left out.
      if (i % FLIGHT_HOLDERS != FLIGHT_HOLDERS - 1) begin : g_held
        for (j = i + 1; j < ISSUE_WIDTH * FLIGHT_HOLDERS; j = j + 1) begin : g_pair
          if (j % FLIGHT_HOLDERS != FLIGHT_HOLDERS - 1) begin : g_other
            lemma_flight_distinct :
            assert property (@(posedge clk) rst || !(flight_valid[i] && flight_valid[j])
                || id != id_of(
                flight_thread[j*THREAD_BITS+:THREAD_BITS], flight_rob[j*ROB_BITS+:ROB_BITS]
            ));
          end
        end
      end
    end
  endgenerate
`endif

`ifdef PYR_FORMAL_LEMMA_STAGE
  // Match the flight slots with the execution stages
  //
  // A micro-op i+1 cycles past its issue port sits in slot L-1-i until its
  // result, and one on the issue port in slot L.
  localparam SLOTS = FLIGHT_HOLDERS - 4;

  generate
    for (i = 0; i < ISSUE_WIDTH; i = i + 1) begin : g_port
      localparam BASE = i * FLIGHT_HOLDERS;
      wire [ID_BITS-1:0] issue_id = id_of(
          issue_thread[i*THREAD_BITS+:THREAD_BITS], issue_rob[i*ROB_BITS+:ROB_BITS]
      );

      // Check the pending result cycles
      //
      // Select checks only cycles four or more ahead, and only on a port with
      // several classes, so only those must be marked taken.
      localparam MIXED = (PORT_CLASSES[3*i] + PORT_CLASSES[3*i+1] + PORT_CLASSES[3*i+2]) > 1;
      wire [31:0] ar_due = latency(ar_class[i*2+:2]) + (ar_two_beat[i] ? 1 : 0) + 2;
      wire [31:0] rd_due = latency(rd_class[i*2+:2]) + (rd_last[i] ? 1 : 2);

      lemma_group_due :
      assert property (@(posedge clk) rst || !ar_valid[i]
          || ((ar_due > SLOTS - 1 || !flight_valid[BASE+ar_due])
              && !(rd_valid[i] && rd_due == ar_due)
              && (!MIXED || ar_due < 4 || busy[i*(STAGES+1)+ar_due-4])
              && (!ar_two_beat[i] || TWO_BEAT == 0 || second_beat[i])));
      lemma_group_due_held :
      assert property (@(posedge clk) rst || !ar_valid[i]
          || int'(ar_due_held[i*3+:3]) == latency(ar_class[i*2+:2]) - 1 + (ar_two_beat[i] ? 1 : 0));
      lemma_read_due :
      assert property (@(posedge clk) rst || !rd_valid[i]
          || ((rd_due > SLOTS - 1 || !flight_valid[BASE+rd_due])
              && (!MIXED || rd_due < 4 || busy[i*(STAGES+1)+rd_due-4])));

      for (j = 4; j < SLOTS; j = j + 1) begin : g_busy
        lemma_flight_due :
        assert property (@(posedge clk) rst || !MIXED || !flight_valid[BASE+j]
            || busy[i*(STAGES+1)+j-4]);
      end

      lemma_issue_class :
      assert property (@(posedge clk) rst || !issue_valid[i]
          || (issue_class[i*2+:2] <= 2'd2 && PORT_CLASSES[3*i+int'(issue_class[i*2+:2])]));

      wire [31:0] issue_slot = latency(issue_class[i*2+:2]);

      lemma_issue_flight :
      assert property (@(posedge clk) rst || !issue_valid[i]
          || (issue_slot < SLOTS && flight_valid[BASE+issue_slot] && issue_id == id_of(
          flight_thread[(BASE+issue_slot)*THREAD_BITS+:THREAD_BITS],
          flight_rob[(BASE+issue_slot)*ROB_BITS+:ROB_BITS]
      )));

      for (j = 0; j < SLOTS; j = j + 1) begin : g_slot
        wire [ID_BITS-1:0] slot_id = id_of(
            flight_thread[(BASE+j)*THREAD_BITS+:THREAD_BITS],
            flight_rob[(BASE+j)*ROB_BITS+:ROB_BITS]
        );
        logic staged;

        always_comb begin
          staged = issue_valid[i] && issue_id == slot_id && latency(issue_class[i*2+:2]) == j;
          for (int a = 0; a < STAGES; a++) begin
            if (exec_alive[i*STAGES+a] && latency(
                    exec_class[(i*STAGES+a)*2+:2]
                ) - 1 - a == j && id_of(
                    exec_thread[(i*STAGES+a)*THREAD_BITS+:THREAD_BITS],
                    exec_rob[(i*STAGES+a)*ROB_BITS+:ROB_BITS]
                ) == slot_id) begin
              staged = 1'b1;
            end
          end
        end

        lemma_flight_staged :
        assert property (@(posedge clk) rst || !flight_valid[BASE+j] || staged);
      end

      // Match loads with the resolution pipeline
      if (PORT_CLASSES[3*i+2]) begin : g_load
        localparam LOAD_STAGES = LAT_LOAD - 1;
        localparam LOAD_INDEX = load_index(i);

        for (j = 0; j < LOAD_STAGES; j = j + 1) begin : g_stage
          localparam S = i * LOAD_STAGES + j;
          wire [ID_BITS-1:0] id = id_of(
              load_thread[S*THREAD_BITS+:THREAD_BITS], load_rob[S*ROB_BITS+:ROB_BITS]
          );
          wire [3:0] slot = load_slot[S*4+:4];
          wire [3:0] spec = flight_spec[((i*SLOTS)+LAT_LOAD-j)*SPEC_BITS+LOAD_INDEX*4+:4];
          wire staged = (j == 0)
              ? (issue_valid[i] && issue_class[i*2+:2] == 2'd2 && issue_id == id)
              : (exec_alive[i*STAGES+j-1] && exec_class[(i*STAGES+j-1)*2+:2] == 2'd2
                 && id == id_of(
              exec_thread[(i*STAGES+j-1)*THREAD_BITS+:THREAD_BITS],
              exec_rob[(i*STAGES+j-1)*ROB_BITS+:ROB_BITS]
          ));

          lemma_load_staged :
          assert property (@(posedge clk) rst || !load_valid[S]
              || (staged && (slot != 4'd0 && (slot & (slot - 4'd1)) == 4'd0) && spec == slot));
        end

        // The resolution applied this cycle, sampled at the last load stage
        // of the cycle before, carries no id, so its slot is matched instead
        localparam R = i * STAGES + LAT_LOAD - 2;
        wire [3:0] resolved = resolve_slot[i*4+:4];

        lemma_load_resolved :
        assert property (@(posedge clk) rst || !resolve_valid[i]
            || (exec_alive[R] && exec_class[R*2+:2] == 2'd2 && resolve_hit[i] == !exec_miss[R]
                && (resolved & (resolved - 4'd1)) == 4'd0
                && flight_spec[(i*SLOTS+1)*SPEC_BITS+LOAD_INDEX*4+:4] == resolved));
        lemma_load_resolving :
        assert property (@(posedge clk) rst
            || !(exec_alive[R] && exec_class[R*2+:2] == 2'd2) || resolve_valid[i]);

        lemma_load_issued :
        assert property (@(posedge clk) rst
            || !(issue_valid[i] && issue_class[i*2+:2] == 2'd2)
            || (load_valid[i*LOAD_STAGES] && issue_id == id_of(
            load_thread[i*LOAD_STAGES*THREAD_BITS+:THREAD_BITS],
            load_rob[i*LOAD_STAGES*ROB_BITS+:ROB_BITS]
        )));

        for (j = 0; j + 1 < LOAD_STAGES; j = j + 1) begin : g_exec_load
          localparam E = i * STAGES + j;
          localparam S = i * LOAD_STAGES + j + 1;

          lemma_load_tracked :
          assert property (@(posedge clk) rst
              || !(exec_alive[E] && exec_class[E*2+:2] == 2'd2)
              || (load_valid[S] && id_of(
              load_thread[S*THREAD_BITS+:THREAD_BITS], load_rob[S*ROB_BITS+:ROB_BITS]
          ) == id_of(
              exec_thread[E*THREAD_BITS+:THREAD_BITS], exec_rob[E*ROB_BITS+:ROB_BITS]
          )));
        end
      end

      // Check the results owed by the execution unit
      //
      // Removed micro-ops still get their results, so their cycles must stay
      // free.
      for (j = 0; j < STAGES; j = j + 1) begin : g_due
        localparam E = i * STAGES + j;
        wire [31:0] due = latency(exec_class[E*2+:2]) - 1 - j;
        wire owed = exec_valid[E] && latency(exec_class[E*2+:2]) > j;

        lemma_stage_alive :
        assert property (@(posedge clk) rst || !exec_alive[E] || exec_valid[E]);
        lemma_stage_carried :
        assert property (@(posedge clk) rst || !exec_valid[E]
            || (exec_class[E*2+:2] <= 2'd2 && PORT_CLASSES[3*i+int'(exec_class[E*2+:2])]));
        lemma_stage_free :
        assert property (@(posedge clk) rst || !owed || exec_alive[E] || !flight_valid[BASE+due]);

        for (genvar k = j + 1; k < STAGES; k = k + 1) begin : g_pair
          localparam F = i * STAGES + k;

          lemma_stage_apart :
          assert property (@(posedge clk) rst || !(owed && exec_valid[F] && latency(
              exec_class[F*2+:2]
          ) > k) || due != latency(
              exec_class[F*2+:2]
          ) - 1 - k);
        end
      end

      for (j = 0; j < STAGES; j = j + 1) begin : g_exec
        localparam E = i * STAGES + j;
        wire [1:0] class_code = exec_class[E*2+:2];
        wire before_result = j < latency(class_code) && !(class_code == 2'd2 && j > LAT_LOAD - 2);
        wire [ID_BITS-1:0] id = id_of(
            exec_thread[E*THREAD_BITS+:THREAD_BITS], exec_rob[E*ROB_BITS+:ROB_BITS]
        );
        wire [31:0] slot = latency(class_code) - 1 - j;

        lemma_stage_flight :
        assert property (@(posedge clk) rst || !(exec_alive[E] && before_result)
            || (flight_valid[BASE+slot] && id == id_of(
            flight_thread[(BASE+slot)*THREAD_BITS+:THREAD_BITS],
            flight_rob[(BASE+slot)*ROB_BITS+:ROB_BITS]
        ) && (class_code == 2'd2 || !flight_spec_any[i*SLOTS+slot])));
      end
    end
  endgenerate
`endif

endmodule
