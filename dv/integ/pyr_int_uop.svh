// Integration micro-op and rename group records

// The base fields hold what the front end offered (thread, class, opcode,
// register numbers, valid bits), the predicted ROB id and, once the group is
// shown, the tags and ready bits of the dispatch port. The id is the serial
// number that enters every result.
class pyr_int_uop extends pyr_uop;
  bit branch;
  bit mispredict;
  bit resolved;
  int group = -1;
  int slot = -1;
  int rename_cycle = -1;
  int show_cycle = -1;
  bit shown;
  bit committed;

  // Values the architectural program order gives
  bit [63:0] expect_operand[2];
  bit [63:0] expect_result;

  // Nearest earlier writers of each source and of the destination, dropped
  // once they are no longer needed so that old records can be freed
  pyr_int_uop producer[2];
  pyr_int_uop previous;
  bit [63:0] previous_value;
  bit previous_written;

  function string name();
    return $sformatf("uop %0d (thread %0d rob 0x%0h)", id, thread, rob);
  endfunction

  function string offered();
    string text = $sformatf("%s cls %0d", name(), cls);
    if (branch) text = {text, " branch"};
    for (int s = 0; s < 2; s++) begin
      if (src_valid[s]) text = {text, $sformatf(" src%0d r%0d", s, src_arch[s])};
    end
    if (dest_valid) text = {text, $sformatf(" dest r%0d", dest_arch)};
    return text;
  endfunction
endclass

// Micro-ops the engine took together
class pyr_int_group;
  int serial;
  int thread;
  int rename_cycle;
  pyr_int_uop uops[$];
endclass
