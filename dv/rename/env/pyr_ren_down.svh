// Downstream model: m_disp_ready per thread

class pyr_ren_down;
  localparam int ALWAYS = 0;
  localparam int RANDOM = 1;
  localparam int LONG = 2;

  pyr_ren_cfg cfg;
  int mode = ALWAYS;
  int stall_percent = 25;
  int long_start_per_mille = 15;
  int long_min = 20;
  int long_max = 150;
  int stall_until[8];

  // Directed levels: -1 follows the mode, 0 or 1 forces the thread
  int forced[8] = '{-1, -1, -1, -1, -1, -1, -1, -1};
  int low_from[8];
  int low_to[8] = '{-1, -1, -1, -1, -1, -1, -1, -1};

  function new(pyr_ren_cfg cfg);
    this.cfg = cfg;
  endfunction

  function string mode_name();
    case (mode)
      RANDOM: return "random stalls";
      LONG: return "long stalls";
      default: return "always ready";
    endcase
  endfunction

  function void choose(int now, ref bit ready[8]);
    for (int t = 0; t < 8; t++) begin
      ready[t] = 1;
      case (mode)
        RANDOM:  ready[t] = $urandom_range(99) >= stall_percent;
        LONG: begin
          if (stall_until[t] < now && $urandom_range(999) < long_start_per_mille)
            stall_until[t] = now + $urandom_range(long_max, long_min);
          ready[t] = stall_until[t] < now;
        end
        default: ;
      endcase
      if (forced[t] >= 0) ready[t] = forced[t][0];
      if (now >= low_from[t] && now <= low_to[t]) ready[t] = 0;
    end
  endfunction
endclass
