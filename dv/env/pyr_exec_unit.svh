// Execution unit model

class pyr_exec_unit;
  pyr_tb_cfg cfg;

  // Results waiting for their cycle, keyed by cycle and port
  bit [63:0] due[longint];
  int collisions;

  function new(pyr_tb_cfg cfg);
    this.cfg = cfg;
  endfunction

  function longint slot(int cycle, int port);
    return longint'(cycle) * 16 + longint'(port);
  endfunction

  function void reset();
    due.delete();
  endfunction

  // Place a value on a result port in a given cycle
  function void schedule(int cycle, int port, bit [63:0] data);
    longint k = slot(cycle, port);
    if (due.exists(k)) begin
      collisions++;
      $display("[env] error: two results due on port %0d in cycle %0d", port, cycle);
    end
    due[k] = data;
  endfunction

  // Compute an ALU or multiply result from what the issue port showed
  function void issue(int cycle, int port, int cls, int opcode, int thread, int rob,
                      int unsigned serial, bit [63:0] op0, bit [63:0] op1);
    bit [63:0] value = pyr_exec_value(cls, opcode, thread, rob, serial, op0, op1, cfg.data_bits);
    schedule(cycle + cfg.latency(cls), port, value);
  endfunction

  function bit result(int cycle, int port, output bit [63:0] data);
    longint k = slot(cycle, port);
    if (!due.exists(k)) return 0;
    data = due[k];
    due.delete(k);
    return 1;
  endfunction
endclass
