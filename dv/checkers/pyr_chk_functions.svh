// Checker helper functions

// Compare ROB ids with their wrap bit
function automatic logic rob_younger(input logic [ROB_BITS-1:0] a, input logic [ROB_BITS-1:0] b);
  if (a[ROB_BITS-1] == b[ROB_BITS-1]) begin
    return a[ROB_BITS-2:0] > b[ROB_BITS-2:0];
  end
  return a[ROB_BITS-2:0] < b[ROB_BITS-2:0];
endfunction

// Test whether this cycle's flush removes a micro-op
function automatic logic removed(input logic [THREAD_BITS-1:0] thread,
                                 input logic [ROB_BITS-1:0] rob);
  return s_flush_valid && thread == s_flush_thread && rob_younger(rob, s_flush_rob);
endfunction
