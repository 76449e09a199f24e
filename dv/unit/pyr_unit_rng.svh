// Unit testbench random source

// Draw numbers from a named seed
//
// The seed name is hashed with 64-bit FNV-1a and the stream is xorshift64*,
// so a run repeats exactly on any simulator and any machine.
class unit_rng;
  bit [63:0] state;

  function new(string name);
    state = 64'hCBF2_9CE4_8422_2325;
    for (int i = 0; i < name.len(); i++) begin
      state = (state ^ 64'(name[i])) * 64'h0000_0100_0000_01B3;
    end
    if (state == 0) state = 64'h9E37_79B9_7F4A_7C15;
  endfunction

  function bit [63:0] next();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  // Return a value in [0, limit)
  function int below(int limit);
    if (limit <= 1) return 0;
    return int'(next() % 64'(limit));
  endfunction

  // Return 1 with the given chance in percent
  function bit chance(int percent);
    return below(100) < percent;
  endfunction
endclass
