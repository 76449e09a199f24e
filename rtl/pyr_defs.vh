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

// Sort width of a slot vector, a power of two
localparam SORT_WIDTH = 1 << pyr_index_bits(ISSUE_WIDTH);

// Count the set bits of a slot vector as a thermometer code
//
// A bitonic network of AND and OR gates sorts the bits in log-squared
// depth. Bit x of the result is set when at least x + 1 bits are set.
function [ISSUE_WIDTH-1:0] pyr_count_at_least;
  input [ISSUE_WIDTH-1:0] bits;
  reg [SORT_WIDTH-1:0] sorted;
  reg low;
  reg high;
  integer size;
  integer stride;
  integer i;
  integer value;
  begin
    sorted = {SORT_WIDTH{1'b0}};
    sorted[ISSUE_WIDTH-1:0] = bits;
    for (size = 2; size <= SORT_WIDTH; size = size * 2) begin
      for (stride = size / 2; stride > 0; stride = stride / 2) begin
        for (i = 0; i < SORT_WIDTH; i = i + 1) begin
          if ((i & stride) == 0) begin
            low  = sorted[i] & sorted[i+stride];
            high = sorted[i] | sorted[i+stride];
            if ((i & size) == 0) begin
              sorted[i] = low;
              sorted[i+stride] = high;
            end else begin
              sorted[i] = high;
              sorted[i+stride] = low;
            end
          end
        end
      end
    end
    for (value = 0; value < ISSUE_WIDTH; value = value + 1) begin
      pyr_count_at_least[value] = sorted[SORT_WIDTH-1-value];
    end
  end
endfunction
