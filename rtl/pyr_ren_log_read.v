// Rename log banked read

module pyr_ren_log_read #(
    parameter THREADS = 4,
    parameter AREGS = 32,
    parameter PREGS = 512,
    parameter WIDTH = 8,
    parameter ROB_BITS = 8,
    parameter CKPTS = 8,
    parameter WR_LANES = 17,
    parameter OP_BITS = 8,
    parameter SOURCES = 1,
    parameter FIELD_BITS = 1
) (
    // Log of each source thread and the first entry it reads
    input wire [SOURCES*(1<<(ROB_BITS-1))*FIELD_BITS-1:0] entries,
    input wire [SOURCES*(ROB_BITS-1)-1:0] start,

    // W entries of each source from its start
    output wire [SOURCES*WIDTH*FIELD_BITS-1:0] lanes
);

  `include "pyr_ren_defs.vh"

  // Entry i sits in bank i mod LOG_BANKS, row i / LOG_BANKS
  localparam LOG_BANKS = 1 << SLOT_BITS;
  localparam ROW_BITS = LOG_BITS - SLOT_BITS;
  localparam ROWS = 1 << ROW_BITS;

  genvar s;
  genvar b;
  genvar j;
  genvar k;

  // Read one row of every bank for each source
  wire [SOURCES*LOG_BANKS*FIELD_BITS-1:0] bank_field;

  generate
    for (s = 0; s < SOURCES; s = s + 1) begin : g_source
      wire [LOG_BITS-1:0] first = start[s*LOG_BITS+:LOG_BITS];

      for (b = 0; b < LOG_BANKS; b = b + 1) begin : g_bank
        localparam [SLOT_BITS-1:0] BANK = b;

        wire [FIELD_BITS-1:0] row_field[0:ROWS-1];
        wire [SLOT_BITS-1:0] lane = BANK - first[SLOT_BITS-1:0];
        wire wrap = (lane > ~first[SLOT_BITS-1:0]);
        wire [ROW_BITS-1:0] bank_row = first[LOG_BITS-1:SLOT_BITS] + {{(ROW_BITS - 1) {1'b0}}, wrap};

        for (j = 0; j < ROWS; j = j + 1) begin : g_row
          assign row_field[j] = entries[(s*LOG_DEPTH+j*LOG_BANKS+b)*FIELD_BITS+:FIELD_BITS];
        end

        assign bank_field[(s*LOG_BANKS+b)*FIELD_BITS+:FIELD_BITS] = row_field[bank_row];
      end
    end
  endgenerate

  // Rotate each source's banks into lane order at its own start
  generate
    for (s = 0; s < SOURCES; s = s + 1) begin : g_rotate
      wire [SLOT_BITS-1:0] low = start[s*LOG_BITS+:SLOT_BITS];
      wire [FIELD_BITS-1:0] source_bank[0:LOG_BANKS-1];

      for (b = 0; b < LOG_BANKS; b = b + 1) begin : g_bank
        assign source_bank[b] = bank_field[(s*LOG_BANKS+b)*FIELD_BITS+:FIELD_BITS];
      end

      for (k = 0; k < WIDTH; k = k + 1) begin : g_lane
        localparam [SLOT_BITS-1:0] LANE = k;

        wire [SLOT_BITS-1:0] bank_of_lane = low + LANE;

        assign lanes[(s*WIDTH+k)*FIELD_BITS+:FIELD_BITS] = source_bank[bank_of_lane];
      end
    end
  endgenerate

endmodule
