// Execution and load values

// Scramble a 64-bit word
function automatic bit [63:0] pyr_mix64(bit [63:0] value);
  bit [63:0] x;
  x = value;
  x = (x ^ (x >> 30)) * 64'hBF58_476D_1CE4_E5B9;
  x = (x ^ (x >> 27)) * 64'h94D0_49BB_1331_11EB;
  return x ^ (x >> 31);
endfunction

// Build the data mask
function automatic bit [63:0] pyr_data_mask(int data_bits);
  if (data_bits >= 64) return '1;
  return (64'd1 << data_bits) - 64'd1;
endfunction

// Compute an ALU or multiply result
//
// Pass zero for the operand of a source that is not valid, because the issue
// port leaves it undefined. Each operand enters the mix on its own side, so
// swapped operands give a different result. The serial number is the
// micro-op's dispatch count, which keeps every result apart from every other,
// including those of micro-ops without sources that reuse a ROB id.
function automatic bit [63:0] pyr_exec_value(int cls, int opcode, int thread, int rob,
                                             int unsigned serial, bit [63:0] op0, bit [63:0] op1,
                                             int data_bits);
  bit [63:0] mask;
  bit [63:0] x;
  mask = pyr_data_mask(data_bits);

  x = pyr_mix64({32'(opcode), 32'(rob)} ^ 64'h5851_F42D_4C95_7F2D);
  x = pyr_mix64(x ^ {32'(thread), 32'(cls)});
  x = pyr_mix64(x ^ {32'(serial), 32'h2545_F491});
  x = pyr_mix64(x ^ (op0 & mask));
  x = pyr_mix64(x + (op1 & mask));
  return x & mask;
endfunction

// Form a load address
//
// The sum of the operands is offset by a displacement drawn from the load's
// dispatch serial number, so loads without sources, or with equal operands,
// still read different addresses.
function automatic bit [63:0] pyr_load_address(bit [63:0] op0, bit [63:0] op1, int unsigned serial,
                                               int data_bits);
  bit [63:0] mask;
  bit [63:0] displacement;
  mask = pyr_data_mask(data_bits);
  displacement = pyr_mix64({32'h9E37_79B9, 32'(serial)});
  return ((op0 & mask) + (op1 & mask) + displacement) & mask;
endfunction

// Read memory at a load address
//
// Pass zero for the operand of a source that is not valid, as above. The value
// depends on the address alone, so a hit and a fill of one load agree.
function automatic bit [63:0] pyr_load_value(bit [63:0] op0, bit [63:0] op1, int unsigned serial,
                                             int data_bits);
  bit [63:0] address;
  address = pyr_load_address(op0, op1, serial, data_bits);
  return pyr_mix64(address ^ 64'hD6E8_FEB8_6659_FD93) & pyr_data_mask(data_bits);
endfunction
