// Integration build configuration

class pyr_int_cfg extends pyr_tb_cfg;
  int aregs = 32;
  int ckpts = 8;
  int wr_lanes = 17;

  // Micro-ops a thread may have in flight in the engine
  function int in_flight_limit();
    return rob_entries() - 1;
  endfunction

  // Tag that register a of thread t holds after reset
  function int reset_tag(int thread, int areg);
    return thread * aregs + areg;
  endfunction

  function int rob_last();
    return (1 << rob_bits) - 1;
  endfunction

  function int op_mask();
    return (op_bits >= 32) ? -1 : ((1 << op_bits) - 1);
  endfunction

  function string describe_rename();
    return $sformatf(
        "rename T=%0d AREGS=%0d PREGS=%0d WIDTH=%0d ROB_BITS=%0d CKPTS=%0d WR_LANES=%0d",
        threads,
        aregs,
        pregs,
        issue_width,
        rob_bits,
        ckpts,
        wr_lanes
    );
  endfunction
endclass
