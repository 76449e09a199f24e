// Register file writes seen by the write monitor

class pyr_write_seen;
  int clock_edge;
  int lane;
  int tag;
  bit [63:0] data;

  // Micro-op the completion lane names in the next cycle
  bit named;
  int thread;
  int rob;

  function string describe();
    string text = $sformatf("lane %0d tag %0d data 0x%0h", lane, tag, data);
    if (!named) return {text, ", no completion on the lane in the next cycle"};
    return {text, $sformatf(", completion names thread %0d rob 0x%0h", thread, rob)};
  endfunction
endclass

// Filled by the bound monitor at every rising edge and emptied by the
// environment once per cycle
class pyr_write_log;
  static int clock_edges;
  static pyr_write_seen writes[$];

  static function void clock();
    clock_edges++;
  endfunction

  static function void add(int lane, int tag, bit [63:0] data);
    pyr_write_seen seen = new();
    seen.clock_edge = clock_edges;
    seen.lane = lane;
    seen.tag = tag;
    seen.data = data;
    writes.push_back(seen);
  endfunction
endclass
