// od_irq_cfg: the knobs of one named test of the interrupt-controller testbench and the events
// it must produce. Probabilities are per mille per cycle unless stated.
class od_irq_cfg;
  string       name;
  int unsigned cycles = 20000;
  // external pins
  int unsigned p_rise = 15;  // an idle pin rises
  int unsigned pulse_frac = 500;  // share of pins that give short pulses (else long levels)
  int unsigned hold_min = 20;  // level-like pins: hold time
  int unsigned hold_max = 300;
  // register traffic and its mix (weights)
  int unsigned p_reg = 200;
  int unsigned w_ctrl = 20;
  int unsigned w_mint = 8;
  int unsigned w_pend = 6;
  int unsigned w_pclr = 6;
  int unsigned w_read = 30;
  int unsigned w_unmapped = 4;
  int unsigned w_msip = 4;
  int unsigned w_timer = 4;
  int unsigned w_berrst = 3;
  int unsigned w_starve = 2;  // TCMSTARVE writes
  // field mix of control-word writes
  int unsigned p_en = 850;
  int unsigned p_edge = 400;
  int unsigned p_men = 400;
  int unsigned p_mdown = 300;
  int unsigned p_mint_small = 750;  // intervals 1..6, else 0, mid-size or any
  int unsigned p_full_be = 800;  // writes with all byte enables
  // trap-unit stand-in
  int unsigned p_take = 500;
  int unsigned p_return = 25;
  int unsigned entry_min = 2;
  int unsigned entry_max = 8;
  int unsigned p_raw = 0;  // claims and completes outside the protocol
  // nesting ladder: every ladder_gap cycles (0: never) the stimulus builds a full stack and one
  // request above it (od_irq_stim, Nesting ladder)
  int unsigned ladder_gap = 0;
  // other inputs
  int unsigned p_thresh = 4;
  int unsigned p_level = 2;
  int unsigned p_mie = 3;
  int unsigned p_mie_global = 3;
  int unsigned p_berr = 2;
  int unsigned p_reset = 0;
  bit          latency_mode = 1'b0;  // directed latency trials only
  // events the test must produce
  bit          need_late = 1'b0;
  bit          need_tail = 1'b0;
  bit          need_up = 1'b0;
  bit          need_down = 1'b0;
  bit          need_err = 1'b0;
  bit          need_reset = 1'b0;
  bit          need_internal = 1'b0;
  bit          need_raw = 1'b0;
  bit          need_full = 1'b0;

  static function string list(int unsigned i);
    string names[11] = '{
        "mixed",
        "edge_heavy",
        "level_heavy",
        "morph_up",
        "morph_down",
        "nesting",
        "regs",
        "internal",
        "raw_claims",
        "reset_traffic",
        "latency"
    };
    return (i < 11) ? names[i] : "";
  endfunction

  // Returns 0 for an unknown name
  function bit set(string n);
    name = n;
    case (n)
      "mixed": begin
        need_up = 1'b1;
        need_tail = 1'b1;
      end
      "edge_heavy": begin
        p_edge     = 950;
        pulse_frac = 900;
        p_rise     = 30;
      end
      "level_heavy": begin
        p_edge     = 50;
        pulse_frac = 100;
        hold_min   = 5;
        hold_max   = 80;
      end
      "morph_up": begin
        p_men    = 950;
        p_mdown  = 0;
        p_take   = 150;
        p_return = 10;
        need_up  = 1'b1;
      end
      "morph_down": begin
        p_men     = 950;
        p_mdown   = 1000;
        p_take    = 150;
        need_down = 1'b1;
      end
      "nesting": begin
        p_take    = 900;
        p_return  = 15;
        entry_min = 4;
        entry_max = 12;
        p_rise    = 25;
        ladder_gap = 4000;
        need_late  = 1'b1;
        need_tail  = 1'b1;
        need_full  = 1'b1;
      end
      "regs": begin
        p_reg      = 700;
        w_unmapped = 10;
        p_full_be  = 400;
        need_err   = 1'b1;
      end
      "internal": begin
        p_rise        = 3;
        w_msip        = 20;
        w_timer       = 20;
        w_berrst      = 10;
        p_berr        = 10;
        need_internal = 1'b1;
      end
      "raw_claims": begin
        p_raw    = 40;
        need_raw = 1'b1;
      end
      "reset_traffic": begin
        p_reset    = 2;
        need_reset = 1'b1;
      end
      "latency": begin
        latency_mode = 1'b1;
        cycles       = 12000;
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction
endclass
