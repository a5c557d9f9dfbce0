// od_pmp_cfg: test profiles of the PMP unit testbench. A profile sets the number of episodes
// (reset, program a configuration, check), the mix of address-matching modes, the lock rate,
// the rate of extra CSR writes during checking and the rate of resets under traffic.
class od_pmp_cfg;
  string       name;
  int unsigned episodes;  // configurations programmed, each after a reset
  int unsigned check_cycles;  // checking cycles per configuration
  int unsigned w_off;  // mode weights of a generated entry
  int unsigned w_tor;
  int unsigned w_na4;
  int unsigned w_napot;
  int unsigned p_lock;  // percent of entries written with L
  int unsigned p_cfg_first;  // percent of configurations written pmpcfg before pmpaddr
  int unsigned p_wr_check;  // percent of checking cycles with an extra CSR write
  int unsigned p_reset_traffic;  // percent of episodes that start with a reset under traffic
  bit          need_all_napot;  // every NAPOT size must decide an access

  static function string list(int unsigned i);
    case (i)
      0:       return "mixed";
      1:       return "napot_sizes";
      2:       return "tor_chains";
      3:       return "locks";
      4:       return "csr_warl";
      5:       return "reset_traffic";
      default: return "";
    endcase
  endfunction

  function bit set(string n);
    name            = n;
    episodes        = 300;
    check_cycles    = 120;
    w_off           = 15;
    w_tor           = 30;
    w_na4           = 15;
    w_napot         = 40;
    p_lock          = 15;
    p_cfg_first     = 10;
    p_wr_check      = 3;
    p_reset_traffic = 0;
    need_all_napot  = 1'b1;
    case (n)
      "mixed": ;
      "napot_sizes": begin
        w_napot = 80;
        w_tor   = 10;
        w_na4   = 5;
        w_off   = 5;
      end
      "tor_chains": begin
        w_tor          = 75;
        w_napot        = 10;
        w_na4          = 5;
        w_off          = 10;
        need_all_napot = 1'b0;
      end
      "locks": begin
        p_lock      = 60;
        p_cfg_first = 30;
        p_wr_check  = 25;
      end
      "csr_warl": begin
        p_wr_check   = 60;
        check_cycles = 80;
      end
      "reset_traffic": begin
        p_reset_traffic = 70;
        p_lock          = 40;
        p_wr_check      = 10;
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction
endclass
