// Rename testbench build configuration

class pyr_ren_cfg;
  int threads = 4;
  int aregs = 32;
  int pregs = 512;
  int width = 8;
  int rob_bits = 8;
  int ckpts = 8;
  int wr_lanes = 17;
  int op_bits = 8;

  function int thread_bits();
    return (threads > 1) ? $clog2(threads) : 1;
  endfunction

  function int areg_bits();
    return $clog2(aregs);
  endfunction

  function int tag_bits();
    return $clog2(pregs);
  endfunction

  // Micro-ops a thread may have in flight
  function int in_flight_limit();
    return (1 << (rob_bits - 1)) - 1;
  endfunction

  function int free_depth();
    return pregs - threads * aregs;
  endfunction

  function int rob_mask();
    return (1 << rob_bits) - 1;
  endfunction

  function int rob_add(int rob, int count);
    return (rob + count) & rob_mask();
  endfunction

  // Steps from ROB id a forward to b, modulo 2^R
  function int rob_distance(int a, int b);
    return (b - a) & rob_mask();
  endfunction

  // Last committed id of a thread after reset
  function int rob_reset_committed();
    return rob_mask();
  endfunction

  function int reset_tag(int thread, int areg);
    return thread * aregs + areg;
  endfunction

  function string describe();
    return $sformatf(
        "T=%0d AREGS=%0d PREGS=%0d W=%0d ROB_BITS=%0d CKPTS=%0d WR_LANES=%0d OP_BITS=%0d",
        threads,
        aregs,
        pregs,
        width,
        rob_bits,
        ckpts,
        wr_lanes,
        op_bits
    );
  endfunction
endclass
