// Write-slot reservation table

module pyr_arb_write #(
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
    input wire [ISSUE_WIDTH-1:0] live,
    input wire [ISSUE_WIDTH-1:0] flushed,
    input wire [ISSUE_WIDTH*2-1:0] op_class,
    input wire [ISSUE_WIDTH-1:0] two_beat,
    input wire [ISSUE_WIDTH-1:0] dest_valid,
    input wire [ISSUE_WIDTH*$clog2(BANKS)-1:0] dest_bank,
    input wire [ISSUE_WIDTH*ISSUE_WIDTH-1:0] older,
    input wire [ISSUE_WIDTH-1:0] undo,
    input wire fill_claim,
    input wire [$clog2(BANKS)-1:0] fill_bank,
    output wire [ISSUE_WIDTH-1:0] write_conflict,
    output wire [ISSUE_WIDTH-1:0] hold
);

  `include "pyr_defs.vh"

  // Columns WRITE_OFFSET_MIN to FILL_OFFSET-1 are stored. The fill column is
  // always empty at the start of a cycle, so it needs no register.
  localparam COLUMNS = FILL_OFFSET - WRITE_OFFSET_MIN;
  localparam CELLS = BANKS * COLUMNS;
  localparam SUM_BITS = $clog2(2 * ISSUE_WIDTH + 2 * WRITE_PORTS + 1);
  localparam SLOT_PAIR_VALUE = 2 * WRITE_PORTS;
  localparam [SUM_BITS-1:0] SLOTS = WRITE_PORTS[SUM_BITS-1:0];
  localparam [SUM_BITS-1:0] SLOT_PAIR = SLOT_PAIR_VALUE[SUM_BITS-1:0];
  localparam [SUM_BITS-1:0] SUM_ONE = 1;

  // Column a micro-op writes in without the hold
  function [COLUMNS-1:0] direct_column;
    input [CLASS_BITS-1:0] class_code;
    input two_beat_read;
    integer index;
    begin
      index = pyr_latency(class_code) - LAT_MIN;
      if (two_beat_read) begin
        index = index + 1;
      end
      direct_column = {COLUMNS{1'b0}};
      direct_column[index] = 1'b1;
    end
  endfunction

  reg [CELLS*WRITE_COUNT_BITS-1:0] table_reg;
  reg [CELLS*WRITE_COUNT_BITS-1:0] table_next;
  reg [ISSUE_WIDTH*CELLS-1:0] claim_reg;
  wire [ISSUE_WIDTH*CELLS-1:0] claim_next;
  wire [ISSUE_WIDTH*CELLS-1:0] claim_kept;
  wire [ISSUE_WIDTH*CELLS-1:0] claim_shifted;

  wire [ISSUE_WIDTH-1:0] candidate = live & dest_valid;
  wire [ISSUE_WIDTH*BANKS-1:0] bank_hit;
  wire [ISSUE_WIDTH*COLUMNS-1:0] column_hit;

  genvar p;
  genvar q;
  genvar b;
  generate
    for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin : g_decode
      for (b = 0; b < BANKS; b = b + 1) begin : g_bank
        assign bank_hit[p*BANKS+b] = (dest_bank[p*BANK_BITS+:BANK_BITS] == b);
      end

      assign column_hit[p*COLUMNS+:COLUMNS] = direct_column(
          op_class[p*CLASS_BITS+:CLASS_BITS], two_beat[p]
      );
    end
  endgenerate

  // Look up the claimed counts of both columns
  reg [ISSUE_WIDTH*WRITE_COUNT_BITS-1:0] used_direct;
  reg [ISSUE_WIDTH*WRITE_COUNT_BITS-1:0] used_held;

  always @* begin : look_up
    integer u;
    integer bank;
    integer column;
    used_direct = {ISSUE_WIDTH * WRITE_COUNT_BITS{1'b0}};
    used_held   = {ISSUE_WIDTH * WRITE_COUNT_BITS{1'b0}};
    for (u = 0; u < ISSUE_WIDTH; u = u + 1) begin
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        for (column = 0; column < COLUMNS; column = column + 1) begin
          if (bank_hit[u*BANKS+bank] & column_hit[u*COLUMNS+column]) begin
            used_direct[u*WRITE_COUNT_BITS+:WRITE_COUNT_BITS] =
                used_direct[u*WRITE_COUNT_BITS+:WRITE_COUNT_BITS] |
                table_reg[(bank*COLUMNS+column)*WRITE_COUNT_BITS+:WRITE_COUNT_BITS];
          end
          if (column > 0 && bank_hit[u*BANKS+bank] && column_hit[u*COLUMNS+column-1]) begin
            used_held[u*WRITE_COUNT_BITS+:WRITE_COUNT_BITS] =
                used_held[u*WRITE_COUNT_BITS+:WRITE_COUNT_BITS] |
                table_reg[(bank*COLUMNS+column)*WRITE_COUNT_BITS+:WRITE_COUNT_BITS];
          end
        end
      end
    end
  end

  // Decide direct and held claims
  wire [ISSUE_WIDTH-1:0] direct_win;
  wire [ISSUE_WIDTH-1:0] held_win;

  generate
    for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin : g_claim
      wire [COLUMNS-1:0] column = column_hit[p*COLUMNS+:COLUMNS];
      wire [BANKS-1:0] bank = bank_hit[p*BANKS+:BANKS];
      wire [ISSUE_WIDTH-1:0] same_slot;
      wire [ISSUE_WIDTH-1:0] next_slot;
      reg [SUM_BITS-1:0] ahead;
      reg [SUM_BITS-1:0] after;
      wire [SUM_BITS-1:0] direct_sum;
      wire [SUM_BITS-1:0] held_sum;

      for (q = 0; q < ISSUE_WIDTH; q = q + 1) begin : g_other
        if (q == p) begin : g_self
          assign same_slot[q] = 1'b0;
          assign next_slot[q] = 1'b0;
        end else begin : g_pair
          wire [COLUMNS-1:0] other_column = column_hit[q*COLUMNS+:COLUMNS];
          wire same_bank = |(bank_hit[q*BANKS+:BANKS] & bank);
          assign same_slot[q] = candidate[q] & older[q*ISSUE_WIDTH+p] & same_bank &
              |(other_column & column);
          assign next_slot[q] = candidate[q] & same_bank & |(other_column & (column << 1));
        end
      end

      always @* begin : count_claims
        integer u;
        ahead = {SUM_BITS{1'b0}};
        after = {SUM_BITS{1'b0}};
        for (u = 0; u < ISSUE_WIDTH; u = u + 1) begin
          if (same_slot[u]) begin
            ahead = ahead + SUM_ONE;
          end
          if (next_slot[u]) begin
            after = after + SUM_ONE;
          end
        end
      end

      // A held claim ranks behind every direct claim of the later column and
      // behind the older losers of its own column. Those losers number
      // direct_sum - WRITE_PORTS, which is why held_sum is tested against
      // 2 * WRITE_PORTS.
      wire [WRITE_COUNT_BITS-1:0] used_here = used_direct[p*WRITE_COUNT_BITS+:WRITE_COUNT_BITS];
      wire [WRITE_COUNT_BITS-1:0] used_later = used_held[p*WRITE_COUNT_BITS+:WRITE_COUNT_BITS];

      assign direct_sum = ahead + {{(SUM_BITS - WRITE_COUNT_BITS) {1'b0}}, used_here};
      assign held_sum = direct_sum + after + {{(SUM_BITS - WRITE_COUNT_BITS) {1'b0}}, used_later};

      assign direct_win[p] = candidate[p] & (direct_sum < SLOTS);
      assign held_win[p] = candidate[p] & ~direct_win[p] & (held_sum < SLOT_PAIR);

      for (b = 0; b < BANKS; b = b + 1) begin : g_cell
        assign claim_next[(p*BANKS+b)*COLUMNS+:COLUMNS] =
            ({COLUMNS{bank[b] & direct_win[p]}} & column) |
            ({COLUMNS{bank[b] & held_win[p]}} & (column << 1));

        // Leave out the claim of a micro-op the flush removes
        assign claim_kept[(p*BANKS+b)*COLUMNS+:COLUMNS] =
            claim_next[(p*BANKS+b)*COLUMNS+:COLUMNS] & {COLUMNS{~flushed[p]}};

        // Keep the claim in the frame of the next cycle
        assign claim_shifted[(p*BANKS+b)*COLUMNS+:COLUMNS] =
            claim_kept[(p*BANKS+b)*COLUMNS+:COLUMNS] >> 1;
      end
    end
  endgenerate

  assign write_conflict = candidate & ~direct_win & ~held_win;
  assign hold = held_win;

  // Shift the table one column and add this cycle's claims
  //
  // The group's claims go in before its read conflicts are known, to keep the
  // read ranking off the table path. Claims of micro-ops killed for a read
  // conflict are taken out again a cycle later. The group in between is
  // normally killed as the following group. If it is not (the loser was
  // flushed), it sees a free slot as taken, which can cost a hold or a kill
  // but never grants a write port twice.
  wire [BANKS-1:0] fill_hit;

  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_fill_hit
      assign fill_hit[b] = fill_claim & (fill_bank == b);
    end
  endgenerate

  always @* begin : shift_table
    integer bank;
    integer column;
    integer u;
    reg [SUM_BITS-1:0] count;
    reg [SUM_BITS-1:0] added;
    reg [SUM_BITS-1:0] removed;
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      for (column = 0; column < COLUMNS; column = column + 1) begin
        count   = {SUM_BITS{1'b0}};
        added   = {SUM_BITS{1'b0}};
        removed = {SUM_BITS{1'b0}};
        if (column + 1 < COLUMNS) begin
          count[WRITE_COUNT_BITS-1:0] =
              table_reg[(bank*COLUMNS+column+1)*WRITE_COUNT_BITS+:WRITE_COUNT_BITS];
          for (u = 0; u < ISSUE_WIDTH; u = u + 1) begin
            if (undo[u] & claim_reg[(u*BANKS+bank)*COLUMNS+column+1]) begin
              removed = removed + SUM_ONE;
            end
            if (claim_kept[(u*BANKS+bank)*COLUMNS+column+1]) begin
              added = added + SUM_ONE;
            end
          end
        end else if (fill_hit[bank]) begin
          count = SUM_ONE;
        end
        count = count + added - removed;
        table_next[(bank*COLUMNS+column)*WRITE_COUNT_BITS+:WRITE_COUNT_BITS] =
            count[WRITE_COUNT_BITS-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      table_reg <= {CELLS * WRITE_COUNT_BITS{1'b0}};
      claim_reg <= {ISSUE_WIDTH * CELLS{1'b0}};
    end else begin
      table_reg <= table_next;
      claim_reg <= claim_shifted;
    end
  end

endmodule
