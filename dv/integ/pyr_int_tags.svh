// Tag ownership and write history seen at the ports

class pyr_int_tags;
  pyr_int_cfg cfg;

  // A held tag belongs to the reset map, a shown destination or a committed
  // mapping. A released tag may be given again from its free cycle on.
  bit held[];
  pyr_int_uop owner[];
  int free_from[];
  int last_write[];

  function new(pyr_int_cfg cfg);
    this.cfg = cfg;
    held = new[cfg.pregs];
    owner = new[cfg.pregs];
    free_from = new[cfg.pregs];
    last_write = new[cfg.pregs];
    reset();
  endfunction

  function void reset();
    foreach (held[tag]) begin
      held[tag] = tag < cfg.threads * cfg.aregs;
      owner[tag] = null;
      free_from[tag] = 0;
      last_write[tag] = -1;
    end
  endfunction

  function string holder(int tag);
    if (!held[tag]) return "nobody";
    if (owner[tag] == null) return "the reset map";
    return owner[tag].name();
  endfunction

  // Give a tag to a shown destination, or say why it may not be given
  function string give(int tag, pyr_int_uop u);
    string problem = "";
    if (tag < 0 || tag >= cfg.pregs) return $sformatf("tag %0d is outside the file", tag);
    if (held[tag]) begin
      problem = $sformatf("tag %0d is still held by %s", tag, holder(tag));
    end else if (free_from[tag] > u.rename_cycle) begin
      problem = $sformatf(
          "tag %0d was released for cycle %0d, after the rename cycle %0d",
          tag,
          free_from[tag],
          u.rename_cycle
      );
    end
    held[tag]  = 1;
    owner[tag] = u;
    return problem;
  endfunction

  // Release a tag, unless a later error gave it to someone else meanwhile
  function void release_tag(int tag, pyr_int_uop holder_now, int from);
    if (tag < 0 || tag >= cfg.pregs || owner[tag] != holder_now) return;
    held[tag] = 0;
    owner[tag] = null;
    free_from[tag] = from;
  endfunction

  function void write(int tag, int cycle);
    if (tag >= 0 && tag < cfg.pregs) last_write[tag] = cycle;
  endfunction
endclass
