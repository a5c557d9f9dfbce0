// od_mac_cfg: the named seeds of the MAC unit testbench. A seed is a name (it also seeds the
// random source) and a set of stimulus knobs; probabilities are in 1/1000. The events a seed
// must produce follow from its knobs (required()), so a stimulus change that stops producing
// an event fails the seed instead of silently checking less.
class od_mac_cfg;
  typedef enum int {
    MODE_RANDOM,  // random instruction stream
    MODE_GRID,    // every MAC operation x mode x corner operand pair x accumulator class
    MODE_SWEEP    // every extract x shift 0..31 x rounding x saturation on boundary values
  } mode_e;

  string       name;
  mode_e       mode;
  int unsigned cycles;       // cycle limit (random mode: the run length)
  int unsigned min_commits;  // committed MAC-class instructions required
  int unsigned min_rate;     // committed instructions per 1000 cycles required (throughput)
  // Stream
  int unsigned p_valid;      // a new E1 slot holds a MAC-class instruction
  bit          burst;        // alternate busy phases with short idle (drained) phases
  int unsigned w_mac;        // operation class weights: MAC group, extracts, moves
  int unsigned w_ext;
  int unsigned w_mov;
  int unsigned p_same_acc;   // reuse the previous instruction's accumulator (forwarding)
  int unsigned p_frac;       // fractional mode of a MAC-group operation
  int unsigned p_corner;     // a 16-bit operand half is a corner value
  int unsigned p_big;        // an accumulator write puts the value near the 40-bit limits
  // Pipeline control
  int unsigned p_stall_e1;   // E1 held, E2 and W advance
  int unsigned p_stall_e2;   // E1 and E2 held, W advances
  int unsigned p_stall_w;    // everything held
  int unsigned p_loose;      // on an empty E2: E1 advances while E2 is held (rule-legal)
  int unsigned p_kill_e1;    // kill of E1 only (interrupt, older mispredict)
  int unsigned p_trap;       // trap at W: kill E1 and E2, W leaves without commit
  int unsigned p_flush_cm;   // flush with a committing W (kill E1 and E2, commit)
  int unsigned p_pred_off;   // an instruction is predicated off
  int unsigned p_csr_w;      // CSR write of the unit's numbers on an empty unit
  int unsigned p_csr_other;  // CSR write of a number the unit does not own, any time
  int unsigned p_ss;         // shadow-stack restore on an empty unit
  int unsigned p_reset;      // start of a reset pulse
  int unsigned test_en;      // 0 off, 1 on, 2 random per cycle

  function new(string name);
    this.name   = name;
    mode        = MODE_RANDOM;
    cycles      = 20000;
    min_commits = 3000;
    min_rate    = 0;
    p_valid     = 850;
    burst       = 1'b1;
    w_mac       = 55;
    w_ext       = 20;
    w_mov       = 25;
    p_same_acc  = 500;
    p_frac      = 400;
    p_corner    = 300;
    p_big       = 150;
    p_stall_e1  = 40;
    p_stall_e2  = 40;
    p_stall_w   = 40;
    p_loose     = 0;
    p_kill_e1   = 20;
    p_trap      = 8;
    p_flush_cm  = 4;
    p_pred_off  = 100;
    p_csr_w     = 300;
    p_csr_other = 20;
    p_ss        = 60;
    p_reset     = 0;
    test_en     = 0;
  endfunction

  static function void names(ref string n[$]);
    n = {"mix_a", "mix_b", "fwd_dense", "stall_dense", "kill_dense", "pred_dense", "sat_edge",
         "csr_ss", "reset_traffic", "test_en_on", "loose_ctl", "grid_corners", "extract_sweep"};
  endfunction

  static function od_mac_cfg by_name(string n);
    od_mac_cfg c;
    c = new(n);
    case (n)
      "mix_a": ;
      "mix_b": begin
        c.w_mac   = 40;
        c.w_ext   = 30;
        c.w_mov   = 30;
        c.p_reset = 1;
        c.test_en = 2;
      end
      "fwd_dense": begin
        // one MAC-class instruction every cycle, mostly on one accumulator: the unit must
        // sustain one per cycle (it has no hold output)
        c.p_valid    = 1000;
        c.min_rate   = 999;
        c.burst      = 1'b0;
        c.w_mac      = 80;
        c.w_ext      = 10;
        c.w_mov      = 10;
        c.p_same_acc = 900;
        c.p_stall_e1 = 0;
        c.p_stall_e2 = 0;
        c.p_stall_w  = 0;
        c.p_kill_e1  = 0;
        c.p_trap     = 0;
        c.p_flush_cm = 0;
        c.p_pred_off = 0;
        c.p_csr_w    = 0;
        c.p_ss       = 0;
      end
      "stall_dense": begin
        c.p_same_acc = 700;
        c.p_stall_e1 = 150;
        c.p_stall_e2 = 150;
        c.p_stall_w  = 150;
      end
      "kill_dense": begin
        c.p_kill_e1  = 100;
        c.p_trap     = 50;
        c.p_flush_cm = 30;
        c.p_same_acc = 700;
      end
      "pred_dense": begin
        c.p_pred_off = 400;
        c.p_same_acc = 700;
      end
      "sat_edge": begin
        c.p_big    = 500;
        c.p_corner = 700;
        c.p_frac   = 600;
      end
      "csr_ss": begin
        c.w_mac   = 40;
        c.w_ext   = 20;
        c.w_mov   = 40;
        c.p_valid = 700;
        c.p_csr_w = 700;
        c.p_ss    = 250;
      end
      "reset_traffic": begin
        c.p_reset = 6;
      end
      "test_en_on": begin
        c.test_en = 1;
      end
      "loose_ctl": begin
        c.p_loose = 300;
      end
      "grid_corners": begin
        c.mode       = MODE_GRID;
        c.cycles     = 60000;
        c.min_commits = 10000;
        c.p_valid    = 900;
        c.burst      = 1'b0;
        c.p_kill_e1  = 0;
        c.p_trap     = 0;
        c.p_flush_cm = 0;
        c.p_pred_off = 0;
        c.p_csr_w    = 0;
        c.p_ss       = 0;
        c.p_stall_e1 = 30;
        c.p_stall_e2 = 30;
        c.p_stall_w  = 30;
      end
      "extract_sweep": begin
        c.mode       = MODE_SWEEP;
        c.cycles     = 60000;
        c.min_commits = 8000;
        c.p_valid    = 900;
        c.burst      = 1'b0;
        c.p_kill_e1  = 0;
        c.p_trap     = 0;
        c.p_flush_cm = 0;
        c.p_pred_off = 0;
        c.p_csr_w    = 0;
        c.p_ss       = 0;
        c.p_stall_e1 = 30;
        c.p_stall_e2 = 30;
        c.p_stall_w  = 30;
      end
      default: c = null;
    endcase
    return c;
  endfunction

  // Events the seed must produce (counted by od_mac_test)
  function void required(ref string ev[$]);
    string ops[$];
    ev = {"commit", "csr_rd_hit", "pr_fwd"};
    if (mode == MODE_SWEEP) begin
      ev.push_back("op_EXTR");
      ev.push_back("op_EXTRH");
      ev.push_back("op_EXTRP");
      ev.push_back("xsat");
      ev.push_back("tie");
      ev.push_back("sweep_complete");
    end else begin
      ops = {"MACD", "MSUD", "MULD", "MACS", "MSUS", "MULS", "MACXS", "MACL", "DOTSS",
             "DOTUU", "DOTSU"};
      foreach (ops[i]) ev.push_back({"op_", ops[i]});
      for (int i = 0; i < 8; i++) ev.push_back({"frac_", ops[i]});
      ev.push_back("asat_pos");
      ev.push_back("asat_neg");
      ev.push_back("psat");
      ev.push_back("op_ACCWL");
      ev.push_back("op_ACCWH");
      if (mode == MODE_GRID) begin
        ev.push_back("grid_complete");
      end
    end
    if (mode == MODE_RANDOM) begin
      ops = {"EXTR", "EXTRH", "EXTRP", "ACCRL", "ACCRH", "ACCCLR", "ACCMV"};
      foreach (ops[i]) ev.push_back({"op_", ops[i]});
      ev.push_back("xsat");
      ev.push_back("tie");
      ev.push_back("fwd_w");
      ev.push_back("fwd_b2b");
      ev.push_back("rd_after_commit");
    end
    if (p_stall_e2 > 0 || p_stall_w > 0) ev.push_back("hold_e2");
    if (p_stall_w > 0) ev.push_back("hold_w");
    if (p_stall_e2 > 0) ev.push_back("fwd_hold");
    if (p_stall_e1 > 0) ev.push_back("bubble");
    if (p_loose > 0) ev.push_back("loose");
    if (p_kill_e1 > 0) ev.push_back("kill_e1");
    if (p_trap > 0) begin
      ev.push_back("kill_e2");
      ev.push_back("trap_w");
    end
    if (p_flush_cm > 0) ev.push_back("flush_commit");
    if (p_pred_off > 0) ev.push_back("pred_off_commit");
    if (p_csr_w > 0) begin
      ev.push_back("csr_w_accl");
      ev.push_back("csr_w_acch");
      ev.push_back("csr_w_flags");
    end
    if (p_csr_other > 0) ev.push_back("csr_w_other");
    if (p_ss > 0) ev.push_back("ss_restore");
    if (p_reset > 0) ev.push_back("reset_busy");
    if (test_en != 0) ev.push_back("test_en");
  endfunction
endclass
