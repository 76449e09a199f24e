// Shared widths and encodings
//
// Included inside every module body after its parameter list. Every module
// carries the full parameter set of pyr_top so that these derivations agree.

// Class encodings
localparam CLASS_BITS = 2;
localparam [CLASS_BITS-1:0] CLASS_ALU = 2'd0;
localparam [CLASS_BITS-1:0] CLASS_MUL = 2'd1;
localparam [CLASS_BITS-1:0] CLASS_LOAD = 2'd2;

// Port class mask bits, one octal digit per port in PORT_CLASSES
localparam MASK_BITS = 3;
localparam MASK_ALU = 0;
localparam MASK_MUL = 1;
localparam MASK_LOAD = 2;

// Bits to number a count of items, at least one
function integer pyr_index_bits;
  input integer count;
  begin
    if (count > 1) begin
      pyr_index_bits = $clog2(count);
    end else begin
      pyr_index_bits = 1;
    end
  end
endfunction

// Largest of three values
function integer pyr_largest;
  input integer first;
  input integer second;
  input integer third;
  begin
    pyr_largest = first;
    if (second > pyr_largest) begin
      pyr_largest = second;
    end
    if (third > pyr_largest) begin
      pyr_largest = third;
    end
  end
endfunction

// Smallest of three values
function integer pyr_smallest;
  input integer first;
  input integer second;
  input integer third;
  begin
    pyr_smallest = first;
    if (second < pyr_smallest) begin
      pyr_smallest = second;
    end
    if (third < pyr_smallest) begin
      pyr_smallest = third;
    end
  end
endfunction

// Count issue ports that carry loads
function integer pyr_load_ports;
  input [3*ISSUE_WIDTH-1:0] classes;
  integer p;
  begin
    pyr_load_ports = 0;
    for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin
      if (classes[3*p+2]) begin
        pyr_load_ports = pyr_load_ports + 1;
      end
    end
  end
endfunction

// Index of an issue port among the load ports
function integer pyr_load_index;
  input [3*ISSUE_WIDTH-1:0] classes;
  input integer port;
  integer p;
  begin
    pyr_load_index = 0;
    for (p = 0; p < ISSUE_WIDTH; p = p + 1) begin
      if (p < port && classes[3*p+2]) begin
        pyr_load_index = pyr_load_index + 1;
      end
    end
  end
endfunction

// A port carrying several classes must keep its result cycles apart
function pyr_mixed_port;
  input integer port;
  begin
    pyr_mixed_port =
        (PORT_CLASSES[port*MASK_BITS+MASK_ALU] & PORT_CLASSES[port*MASK_BITS+MASK_MUL])
        | (PORT_CLASSES[port*MASK_BITS+MASK_ALU] & PORT_CLASSES[port*MASK_BITS+MASK_LOAD])
        | (PORT_CLASSES[port*MASK_BITS+MASK_MUL] & PORT_CLASSES[port*MASK_BITS+MASK_LOAD]);
  end
endfunction

// Count the ports that carry more than one class
function integer pyr_mixed_ports;
  input integer ports;
  integer m;
  begin
    pyr_mixed_ports = 0;
    for (m = 0; m < ports; m = m + 1) begin
      pyr_mixed_ports = pyr_mixed_ports + pyr_mixed_port(m);
    end
  end
endfunction

// Latency of a class
function integer pyr_latency;
  input [CLASS_BITS-1:0] class_code;
  begin
    case (class_code)
      CLASS_MUL: pyr_latency = LAT_MUL;
      CLASS_LOAD: pyr_latency = LAT_LOAD;
      default: pyr_latency = LAT_ALU;
    endcase
  end
endfunction

// Field widths
localparam THREAD_BITS = pyr_index_bits(THREADS);
localparam TAG_BITS = $clog2(PREGS);
localparam BANK_BITS = $clog2(BANKS);
localparam ROWS = PREGS / BANKS;
localparam ROW_BITS = $clog2(ROWS);
localparam ENTRY_BITS = $clog2(IQ_ENTRIES);
localparam PORT_BITS = $clog2(ISSUE_WIDTH);
localparam OPERANDS = 2 * ISSUE_WIDTH;
localparam COUNT_BITS = $clog2(ISSUE_WIDTH + 1);
localparam OCCUPANCY_BITS = $clog2(IQ_ENTRIES + 1);
localparam LAT_BITS = 3;

// Bank read ports as one flat index space, bank-major
localparam BANK_PORTS = BANKS * READ_PORTS;
localparam BANK_PORT_BITS = $clog2(BANK_PORTS);

// Broadcast lanes: one per issue port, then the fill lane
localparam LANES = ISSUE_WIDTH + 1;
localparam LANE_BITS = $clog2(LANES);
localparam FILL_LANE = ISSUE_WIDTH;

// Completion lanes: direct writes, held writes, then the fill
localparam COMPLETION_LANES = 2 * ISSUE_WIDTH + 1;

// Latencies
localparam LAT_MAX = pyr_largest(LAT_ALU, LAT_MUL, LAT_LOAD);
localparam LAT_MIN = pyr_smallest(LAT_ALU, LAT_MUL, LAT_LOAD);

// Two-beat reads exist only with one read port per bank
localparam TWO_BEAT = (READ_PORTS == 1) ? 1 : 0;

// Write-slot columns, counted from the arbitration cycle
localparam WRITE_OFFSET_MIN = 2 + LAT_MIN;
localparam WRITE_OFFSET_MAX = 2 + LAT_MAX + TWO_BEAT + 1;
localparam FILL_OFFSET = WRITE_OFFSET_MAX + 1;
localparam FILL_LEAD = 4;
localparam WRITE_COUNT_BITS = (WRITE_PORTS > 1) ? 2 : 1;

// Kill window bookkeeping
//   WAKE_AGES: a wakeup 1 or 2 cycles old can still be withdrawn.
//   RECENT_AGES: broadcasts kept for the dispatch match (loads need 3).
//   CANCEL_SLOTS: pending broadcasts a kill can cancel, due in 0 to LAT_MAX-1.
localparam WAKE_AGES = 2;
localparam RECENT_AGES = 3;
localparam CANCEL_SLOTS = LAT_MAX;

// Load speculation slots, four per load port
localparam SPEC_DEPTH = 4;
localparam LOAD_PORTS = pyr_load_ports(PORT_CLASSES);
localparam SPEC_BITS = LOAD_PORTS * SPEC_DEPTH;
localparam LOAD_PORT_BITS = pyr_index_bits(LOAD_PORTS);
