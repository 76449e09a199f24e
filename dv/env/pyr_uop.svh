// Micro-op record

class pyr_uop;
  int unsigned id;
  int thread;
  int rob;
  int opcode;
  int cls;
  bit src_valid[2];
  int src_tag[2];
  bit src_ready[2];
  bit dest_valid;
  int dest_tag;

  // Rename bookkeeping
  int src_arch[2] = '{-1, -1};
  int dest_arch = -1;
  int old_tag = -1;
  bit prologue;

  // Progress through the block
  int dispatch_cycle = -1;
  int issue_cycle = -1;
  int issue_port = -1;
  int complete_cycle = -1;
  int complete_lane = -1;
  bit issued;
  bit completed;
  bit removed;

  // Load outcome, -1 until decided
  int load_hit = -1;
  int fill_delay = -1;

  function string describe();
    return $sformatf(
        "uop %0d t%0d rob 0x%0h cls %0d src %s%0d/%s%0d dest %s%0d",
        id,
        thread,
        rob,
        cls,
        src_valid[0] ? "" : "-",
        src_tag[0],
        src_valid[1] ? "" : "-",
        src_tag[1],
        dest_valid ? "" : "-",
        dest_tag
    );
  endfunction
endclass
