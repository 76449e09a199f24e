// Flush model: mispredicts and other redirects

class pyr_ren_flush;
  localparam int AT_CKPT = 0;
  localparam int AT_BRANCH = 1;
  localparam int BEFORE_CKPT = 2;
  localparam int AT_ANY = 3;
  localparam int AT_COMMITTED = 4;

  pyr_ren_cfg cfg;
  pyr_ren_ref_model model;

  bit enabled;
  int per_mille = 5;

  // Chance, once a flush is drawn, that it hits a thread still recovering
  int nested_percent = 30;
  int weight[5] = '{4, 3, 2, 4, 1};

  pyr_ren_flush_req requests[$];
  int kinds[5];
  int errors;

  function new(pyr_ren_cfg cfg, pyr_ren_ref_model model);
    this.cfg   = cfg;
    this.model = model;
  endfunction

  function void reset(int now);
    for (int i = requests.size() - 1; i >= 0; i--) begin
      if (requests[i].at_cycle > now) continue;
      requests[i].done = 1;
      requests.delete(i);
    end
  endfunction

  local function bit shown_before(pyr_ren_uop u, int now);
    return u.shown && u.show_cycle < now;
  endfunction

  // Flush of this cycle, after this cycle's commit
  function bit choose(int now, output int thread, output int rob);
    int recovering[$];
    int total = 0;
    int draw;
    int kind;
    int candidates[$];
    thread = 0;
    rob = 0;

    foreach (requests[i]) begin
      if (requests[i].at_cycle >= 0 && requests[i].at_cycle < now) begin
        $display("[flush] cycle %0d: error: flush for cycle %0d was missed", now,
                 requests[i].at_cycle);
        errors++;
        requests[i].done = 1;
        requests.delete(i);
        return 0;
      end
      if (requests[i].at_cycle < 0 || requests[i].at_cycle == now) begin
        thread = requests[i].thread;
        rob = requests[i].rob;
        requests[i].done = 1;
        requests.delete(i);
        return 1;
      end
    end

    if (!enabled || $urandom_range(999) >= per_mille) return 0;
    for (int t = 0; t < cfg.threads; t++) if (model.recovering(t, now)) recovering.push_back(t);
    if (recovering.size() > 0 && $urandom_range(99) < nested_percent)
      thread = recovering[$urandom_range(recovering.size()-1)];
    else thread = $urandom_range(cfg.threads - 1);

    foreach (weight[k]) total += weight[k];
    draw = $urandom_range(total - 1);
    for (kind = 0; kind < 4; kind++) begin
      if (draw < weight[kind]) break;
      draw -= weight[kind];
    end

    // Candidate ROB ids of the chosen kind
    foreach (model.log[thread][i]) begin
      pyr_ren_uop u = model.log[thread][i];
      case (kind)
        AT_CKPT:
        if (u.ckpt && u.group.got_ckpt == 1 && shown_before(u, now)) candidates.push_back(u.rob);
        AT_BRANCH:
        if (u.ckpt && u.group.got_ckpt == 0 && shown_before(u, now)) candidates.push_back(u.rob);
        BEFORE_CKPT: begin
          bit before_ok = (i == 0) || shown_before(model.log[thread][i-1], now);
          if (u.slot == 0 && u.group.got_ckpt == 1 && before_ok)
            candidates.push_back(cfg.rob_add(u.rob, -1));
        end
        AT_ANY: if (shown_before(u, now)) candidates.push_back(u.rob);
        default: ;
      endcase
    end
    if (candidates.size() == 0 && kind != AT_COMMITTED) begin
      foreach (model.log[thread][i]) begin
        if (shown_before(model.log[thread][i], now)) candidates.push_back(model.log[thread][i].rob);
      end
      kind = AT_ANY;
    end
    if (candidates.size() == 0) kind = AT_COMMITTED;
    kinds[kind]++;
    if (kind == AT_COMMITTED) rob = model.last_cmt[thread];
    else rob = candidates[$urandom_range(candidates.size()-1)];
    return 1;
  endfunction
endclass
