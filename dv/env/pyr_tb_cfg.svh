// Testbench build configuration

class pyr_tb_cfg;
  int threads = 4;
  int pregs = 512;
  int banks = 16;
  int read_ports = 4;
  int write_ports = 2;
  int issue_width = 8;
  int data_bits = 64;
  int iq_entries = 64;
  int iq_thread_cap = 32;
  int lat_alu = 1;
  int lat_mul = 3;
  int lat_load = 4;
  int bypass_skip = 1;
  int read_share = 1;
  int rob_bits = 8;
  int op_bits = 8;
  int guard_kills = 4;
  int guard_wait = 64;
  int load_ports = 2;

  // Class mask per issue port: bit 0 ALU, bit 1 multiply, bit 2 load
  int port_mask[8];

  // Set the port masks from the packed PORT_CLASSES value
  function void set_port_classes(bit [23:0] classes);
    load_ports = 0;
    for (int p = 0; p < 8; p++) begin
      port_mask[p] = (p < issue_width) ? int'(classes[3*p+:3]) : 0;
      if (port_mask[p][2]) load_ports++;
    end
  endfunction

  function int latency(int cls);
    case (cls)
      1: return lat_mul;
      2: return lat_load;
      default: return lat_alu;
    endcase
  endfunction

  function int bank(int tag);
    return tag & (banks - 1);
  endfunction

  // Index of an issue port among the load ports, -1 for other ports
  function int load_index(int port);
    int index = 0;
    if (!port_mask[port][2]) return -1;
    for (int p = 0; p < port; p++) begin
      if (port_mask[p][2]) index++;
    end
    return index;
  endfunction

  function int thread_bits();
    return (threads > 1) ? $clog2(threads) : 1;
  endfunction

  function int tag_bits();
    return $clog2(pregs);
  endfunction

  function int rob_entries();
    return 1 << (rob_bits - 1);
  endfunction

  function int lat_max();
    int value = lat_alu;
    if (lat_mul > value) value = lat_mul;
    if (lat_load > value) value = lat_load;
    return value;
  endfunction

  function bit [63:0] data_mask();
    return (data_bits >= 64) ? '1 : ((64'd1 << data_bits) - 1);
  endfunction

  // True when ROB id a is younger than b, comparing with the wrap bit
  function bit rob_younger(int a, int b);
    int index_mask = rob_entries() - 1;
    bit wrap_a = a[rob_bits-1];
    bit wrap_b = b[rob_bits-1];
    if (wrap_a == wrap_b) return (a & index_mask) > (b & index_mask);
    return (a & index_mask) < (b & index_mask);
  endfunction

  function int rob_next(int rob);
    return (rob + 1) & ((1 << rob_bits) - 1);
  endfunction

  function int rob_previous(int rob);
    return (rob - 1) & ((1 << rob_bits) - 1);
  endfunction

  function string describe();
    string masks = "";
    for (int p = issue_width - 1; p >= 0; p--) masks = {masks, $sformatf("%0d", port_mask[p])};
    return $sformatf(
        "T=%0d PREGS=%0d BANKS=%0d %0dR%0dW W=%0d D=%0d IQ=%0d/%0d LAT=%0d/%0d/%0d SKIP=%0d SHARE=%0d PORTS=%s",
        threads,
        pregs,
        banks,
        read_ports,
        write_ports,
        issue_width,
        data_bits,
        iq_entries,
        iq_thread_cap,
        lat_alu,
        lat_mul,
        lat_load,
        bypass_skip,
        read_share,
        masks
    );
  endfunction
endclass
