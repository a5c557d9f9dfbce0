// od_fpu_cfg: the named seeds of the FPU unit testbench. A seed is a name (it also seeds the
// random source) and a set of stimulus knobs; probabilities are in 1/1000. The events a seed
// must produce follow from its knobs (required()), so a stimulus change that stops producing
// an event fails the seed instead of silently checking less.
class od_fpu_cfg;
  typedef enum int {
    MODE_RANDOM,    // random instruction stream
    MODE_GRID,      // every operation x rounding mode x special operand tuple, back to back
    MODE_DSCANCEL,  // divides and square roots cancelled at each cycle 1 .. 30, then replayed
    MODE_THRU       // one pipelined operation per cycle, no stall: throughput and latency
  } mode_e;

  localparam int NumOps = 24;

  string       name;
  mode_e       mode;
  int unsigned cycles;        // run length (random and throughput modes)
  int unsigned min_ops;       // committed FP instructions required
  int unsigned w_op[NumOps];  // operation weights
  int unsigned p_valid;       // a new E1 slot holds an FP instruction
  bit          all_rm;        // every rounding operation must commit in every mode
  // Operands
  int unsigned p_special;
  int unsigned p_related;
  int unsigned p_under;
  int unsigned p_over;
  int unsigned p_dyn;         // a rounding operation uses DYN (frm) when frm is legal
  int unsigned p_rm_junk;     // an operation without rounding carries a random mode
  // Pipeline control
  int unsigned p_stall_e1;    // E1 held, E2 and W advance
  int unsigned p_stall_e2;    // E1 and E2 held, W advances
  int unsigned p_stall_w;     // everything held
  int unsigned p_loose;       // on an empty E2: E1 advances while E2 is held (rule-legal)
  int unsigned p_kill_e1;     // kill of E1 only (interrupt, older mispredict)
  int unsigned p_flush;       // kill of E1 and E2, W leaves committing or is held
  int unsigned p_trap;        // trap at W: kill E1 and E2, W leaves without commit
  int unsigned p_ds_cancel;   // per cycle of a divide or square root in E1: kill_e1
  int unsigned p_restart;     // a cancelled divide or square root is replayed at once
  int unsigned p_done_wait;   // a finished divide or square root waits (E1 held elsewhere)
  int unsigned p_csr_w;       // CSR write of 0x001 .. 0x003 on an empty unit
  int unsigned p_csr_other;   // CSR write of another number, any time
  int unsigned p_reset;       // start of a reset pulse
  int unsigned test_en;       // 0 off, 1 on, 2 random per cycle

  function new(string name);
    this.name   = name;
    mode        = MODE_RANDOM;
    cycles      = 40000;
    min_ops     = 10000;
    foreach (w_op[i]) w_op[i] = 10;
    w_op[FOP_DIV]  = 2;
    w_op[FOP_SQRT] = 2;
    p_valid     = 850;
    all_rm      = 1'b0;
    p_special   = 250;
    p_related   = 400;
    p_under     = 100;
    p_over      = 60;
    p_dyn       = 150;
    p_rm_junk   = 300;
    p_stall_e1  = 40;
    p_stall_e2  = 30;
    p_stall_w   = 30;
    p_loose     = 20;
    p_kill_e1   = 15;
    p_flush     = 8;
    p_trap      = 8;
    p_ds_cancel = 10;
    p_restart   = 600;
    p_done_wait = 300;
    p_csr_w     = 200;
    p_csr_other = 20;
    p_reset     = 0;
    test_en     = 0;
  endfunction

  local function void only(od_fpu_op_e ops[$], int unsigned w);
    foreach (w_op[i]) w_op[i] = 0;
    foreach (ops[i]) w_op[ops[i]] = w;
  endfunction

  local function void quiet();
    p_stall_e1  = 0;
    p_stall_e2  = 0;
    p_stall_w   = 0;
    p_loose     = 0;
    p_kill_e1   = 0;
    p_flush     = 0;
    p_trap      = 0;
    p_ds_cancel = 0;
    p_done_wait = 0;
    p_csr_w     = 0;
    p_csr_other = 0;
  endfunction

  static function void names(ref string n[$]);
    n = {"grid_specials", "mix_a", "mix_b", "fma_heavy", "addmul_heavy", "cvt_cmp",
         "under_over", "thru_fpr", "thru_gpr", "stall_dense", "kill_dense", "ds_dense",
         "ds_cancel", "reset_traffic", "csr_dyn"};
  endfunction

  static function od_fpu_cfg by_name(string n);
    od_fpu_cfg c;
    c = new(n);
    case (n)
      "grid_specials": begin
        c.mode    = MODE_GRID;
        c.min_ops = 58000;
        c.quiet();
        c.p_valid = 1000;
      end
      "mix_a": begin
        c.all_rm  = 1'b1;
        c.cycles  = 150000;
        c.min_ops = 60000;
      end
      "mix_b": begin
        c.all_rm    = 1'b1;
        c.cycles    = 150000;
        c.min_ops   = 60000;
        c.p_special = 450;
        c.p_related = 250;
        c.p_dyn     = 300;
        c.test_en   = 2;
      end
      "fma_heavy": begin
        c.only('{FOP_MADD, FOP_MSUB, FOP_NMSUB, FOP_NMADD}, 20);
        c.w_op[FOP_ADD] = 4;
        c.w_op[FOP_MUL] = 4;
        c.p_related     = 650;
        c.p_valid       = 950;
        c.cycles        = 150000;
        c.min_ops       = 100000;
      end
      "addmul_heavy": begin
        c.only('{FOP_ADD, FOP_SUB, FOP_MUL}, 20);
        c.p_related = 650;
        c.p_valid   = 950;
        c.cycles    = 150000;
        c.min_ops   = 100000;
      end
      "cvt_cmp": begin
        c.only('{FOP_CVT_W_S, FOP_CVT_WU_S, FOP_CVT_S_W, FOP_CVT_S_WU}, 20);
        c.w_op[FOP_EQ]    = 6;
        c.w_op[FOP_LT]    = 6;
        c.w_op[FOP_LE]    = 6;
        c.w_op[FOP_MIN]   = 6;
        c.w_op[FOP_MAX]   = 6;
        c.w_op[FOP_CLASS] = 6;
        c.w_op[FOP_SGNJ]  = 3;
        c.w_op[FOP_SGNJN] = 3;
        c.w_op[FOP_SGNJX] = 3;
        c.w_op[FOP_MV_X_W] = 3;
        c.w_op[FOP_MV_W_X] = 3;
        c.p_valid = 950;
        c.cycles  = 120000;
        c.min_ops = 80000;
      end
      "under_over": begin
        c.only('{FOP_ADD, FOP_SUB, FOP_MUL, FOP_MADD, FOP_MSUB, FOP_NMSUB, FOP_NMADD}, 10);
        c.w_op[FOP_DIV] = 3;
        c.p_related     = 800;
        c.p_under       = 600;
        c.p_over        = 400;
        c.p_special     = 100;
        c.cycles        = 150000;
        c.min_ops       = 45000;
      end
      "thru_fpr": begin
        c.mode   = MODE_THRU;
        c.cycles = 50000;
        c.only('{FOP_ADD, FOP_SUB, FOP_MUL, FOP_MADD, FOP_MSUB, FOP_NMSUB, FOP_NMADD,
                 FOP_SGNJ, FOP_SGNJN, FOP_SGNJX, FOP_MIN, FOP_MAX, FOP_CVT_S_W,
                 FOP_CVT_S_WU, FOP_MV_W_X}, 10);
        c.quiet();
        c.p_valid = 1000;
        c.min_ops = 49900;
      end
      "thru_gpr": begin
        c.mode   = MODE_THRU;
        c.cycles = 50000;
        c.only('{FOP_EQ, FOP_LT, FOP_LE, FOP_CLASS, FOP_MV_X_W, FOP_CVT_W_S, FOP_CVT_WU_S},
               10);
        c.quiet();
        c.p_valid = 1000;
        c.min_ops = 49900;
      end
      "stall_dense": begin
        c.cycles     = 80000;
        c.p_stall_e1 = 150;
        c.p_stall_e2 = 120;
        c.p_stall_w  = 120;
        c.p_loose    = 150;
        c.p_done_wait = 600;
        c.min_ops    = 16000;
      end
      "kill_dense": begin
        c.cycles    = 80000;
        c.p_kill_e1 = 80;
        c.p_flush   = 40;
        c.p_trap    = 40;
        c.p_ds_cancel = 30;
        c.min_ops   = 13000;
      end
      "ds_dense": begin
        c.cycles = 150000;
        c.only('{FOP_DIV, FOP_SQRT}, 20);
        c.w_op[FOP_ADD]   = 2;
        c.w_op[FOP_MADD]  = 2;
        c.w_op[FOP_CVT_W_S] = 2;
        c.p_related   = 500;
        c.p_ds_cancel = 8;
        c.p_valid     = 950;
        c.min_ops     = 3000;
      end
      "ds_cancel": begin
        c.mode    = MODE_DSCANCEL;
        c.cycles  = 60000;
        c.only('{FOP_DIV, FOP_SQRT}, 10);
        c.quiet();
        c.p_valid   = 1000;
        c.p_restart = 1000;
        c.min_ops   = 1000;
      end
      "reset_traffic": begin
        c.cycles  = 80000;
        c.p_reset = 6;
        c.min_ops = 20000;
      end
      "csr_dyn": begin
        c.cycles    = 80000;
        c.p_valid   = 500;
        c.p_dyn     = 700;
        c.p_csr_w   = 600;
        c.p_csr_other = 100;
        c.test_en   = 1;
        c.min_ops   = 8000;
      end
      default: c = null;
    endcase
    return c;
  endfunction

  // Events this seed must produce
  function void required(ref string ev[$]);
    ev = {"commit"};
    if (mode == MODE_GRID) begin
      ev = {ev, "uf", "of", "nv", "dz", "nx", "rmm_tie", "sub_result", "b2b"};
      return;
    end
    if (mode == MODE_THRU) begin
      ev = {ev, "b2b", "lat_checked"};
      return;
    end
    if (mode == MODE_DSCANCEL) begin
      ev = {ev, "ds_done", "ds_restart", "ds_b2b_start"};
      for (int k = 1; k <= int'(od_fpu_pkg::FPU_DS_CYCLES); k++) begin
        ev.push_back($sformatf("ds_cancel_%0d", k));
      end
      return;
    end
    ev = {ev, "nx", "b2b"};
    foreach (w_op[i]) begin
      if (w_op[i] != 0) ev.push_back({"op_", od_fpu_instr::op_name(od_fpu_op_e'(i))});
    end
    if (w_op[FOP_DIV] != 0 || w_op[FOP_SQRT] != 0) ev.push_back("ds_done");
    if (w_op[FOP_MADD] != 0 || w_op[FOP_MUL] != 0) ev = {ev, "uf", "of"};
    foreach (w_op[i]) begin
      if (w_op[i] != 0 && od_fpu_instr::uses_rm(od_fpu_op_e'(i))) begin
        ev.push_back("rmm_tie");
        break;
      end
    end
    if (p_stall_e1 != 0) ev.push_back("hold_e1");
    if (p_stall_e2 != 0) ev.push_back("hold_e2");
    if (p_stall_w != 0) ev.push_back("hold_w");
    if (p_stall_e1 != 0 && p_stall_e2 != 0) ev.push_back("bubble");
    if (p_loose != 0) ev.push_back("loose");
    if (p_kill_e1 != 0) ev.push_back("kill_e1");
    if (p_flush != 0) ev = {ev, "kill_e2", "flush_commit"};
    if (p_trap != 0) ev.push_back("trap_w");
    if (p_ds_cancel != 0 && (w_op[FOP_DIV] != 0 || w_op[FOP_SQRT] != 0)) begin
      ev = {ev, "ds_cancel", "ds_restart"};
    end
    if (p_done_wait != 0 && (w_op[FOP_DIV] != 0 || w_op[FOP_SQRT] != 0)) begin
      ev.push_back("ds_done_wait");
    end
    // CSR writes need a drained unit: seeds that issue almost every cycle rarely have one
    if (p_csr_w != 0 && p_valid <= 900) ev = {ev, "csr_w_fflags", "csr_w_frm", "csr_w_fcsr"};
    if (p_dyn != 0) ev.push_back("dyn");
    foreach (w_op[i]) begin
      if (p_rm_junk != 0 && w_op[i] != 0 && !od_fpu_instr::uses_rm(od_fpu_op_e'(i))) begin
        ev.push_back("rm_junk");
        break;
      end
    end
    if (p_reset != 0) ev.push_back("reset_busy");
    if (test_en != 0) ev.push_back("test_en");
  endfunction
endclass
