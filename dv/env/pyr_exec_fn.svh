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
// swapped operands give a different result.
function automatic bit [63:0] pyr_exec_value(int cls, int opcode, int thread, int rob,
                                             bit [63:0] op0, bit [63:0] op1, int data_bits);
  bit [63:0] mask;
  bit [63:0] x;
  mask = pyr_data_mask(data_bits);

  x = pyr_mix64({32'(opcode), 32'(rob)} ^ 64'h5851_F42D_4C95_7F2D);
  x = pyr_mix64(x ^ {32'(thread), 32'(cls)});
  x = pyr_mix64(x ^ (op0 & mask));
  x = pyr_mix64(x + (op1 & mask));
  return x & mask;
endfunction

// Form a load address
function automatic bit [63:0] pyr_load_address(bit [63:0] op0, bit [63:0] op1, int data_bits);
  bit [63:0] mask;
  mask = pyr_data_mask(data_bits);
  return ((op0 & mask) + (op1 & mask)) & mask;
endfunction

// Read memory at a load address
//
// Pass zero for the operand of a source that is not valid, as above.
function automatic bit [63:0] pyr_load_value(bit [63:0] op0, bit [63:0] op1, int data_bits);
  bit [63:0] address;
  address = pyr_load_address(op0, op1, data_bits);
  return pyr_mix64(address ^ 64'hD6E8_FEB8_6659_FD93) & pyr_data_mask(data_bits);
endfunction
