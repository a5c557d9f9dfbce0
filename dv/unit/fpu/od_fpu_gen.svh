// od_fpu_gen: stimulus of the FPU unit testbench, one cycle at a time. It keeps the E1 slot
// (the core's E1 register: a request stays unchanged until it advances or is killed) and
// derives the pipeline controls as od_core would give them, within the rules of the
// floating-point unit page: stall_w implies stall_e2 implies stall_e1 (E1 also held by
// e1_hold_o as the model predicts it), except that E1 may advance into an empty E2 that is held;
// commit only with w_adv, and a W instruction that leaves without committing comes with
// kill_e2; kill_e2 always with kill_e1; CSR writes of the unit's numbers only while E1, E2, W
// and FW are empty and no divide or square root runs. A killed divide or square root is
// presented again in the next cycle with a set probability (replay after an interrupt).
// Directed modes: the grid of every operation x rounding mode x special operand tuple, issued
// back to back, and the divide/square-root cancel sweep (cancel in each cycle 1 .. 30 and
// during a wait after done, then an immediate restart).
class od_fpu_gen;
  local od_fpu_cfg   cfg;
  local od_fpu_rng   rng;
  local od_fpu_opnd  opnd;
  od_fpu_instr       cur;          // E1 slot; null when it holds no FP instruction
  local int          next_tag;
  local int unsigned rst_left;
  local od_fpu_instr grid[$];
  local int unsigned cancel_seq;   // cancel sweep: index of the next cancel point
  local int unsigned cancel_at;    // cancel point of the operation in E1 (0: none)
  local int unsigned wait_until;   // cancel sweep: hold a finished operation until this cycle
  local int unsigned w_total;

  function new(od_fpu_cfg cfg, od_fpu_rng rng);
    this.cfg       = cfg;
    this.rng       = rng;
    opnd           = new(rng);
    opnd.p_special = cfg.p_special;
    opnd.p_related = cfg.p_related;
    opnd.p_under   = cfg.p_under;
    opnd.p_over    = cfg.p_over;
    cur            = null;
    next_tag       = 0;
    rst_left       = 0;
    cancel_seq     = 0;
    cancel_at      = 0;
    wait_until     = 0;
    w_total        = 0;
    foreach (cfg.w_op[i]) w_total += cfg.w_op[i];
    if (cfg.mode == od_fpu_cfg::MODE_GRID) build_grid();
  endfunction

  // The directed list is used up and the E1 slot is empty
  function bit exhausted();
    return cfg.mode == od_fpu_cfg::MODE_GRID && grid.size() == 0 && cur == null;
  endfunction

  function int unsigned grid_left();
    return grid.size();
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Instructions
  // ---------------------------------------------------------------------------------------------
  local function od_fpu_op_e pick_op();
    int unsigned r;
    r = rng.below(w_total);
    foreach (cfg.w_op[i]) begin
      if (r < cfg.w_op[i]) return od_fpu_op_e'(i);
      r -= cfg.w_op[i];
    end
    return FOP_ADD;
  endfunction

  local function od_fpu_instr fixed(od_fpu_op_e op, bit [2:0] rm, bit [31:0] a, bit [31:0] b,
                                    bit [31:0] c);
    od_fpu_instr i;
    i          = new();
    i.valid    = 1'b1;
    i.op       = op;
    i.rm_field = rm;
    i.rd       = rng.next()[4:0];
    i.rs1      = rng.next()[4:0];
    i.rs2      = rng.next()[4:0];
    i.rs3      = rng.next()[4:0];
    i.a        = a;
    i.b        = od_fpu_instr::reads_b(op) ? b : rng.next();
    i.c        = od_fpu_instr::reads_c(op) ? c : rng.next();
    i.resolve(3'd0, 3'd0);
    return i;
  endfunction

  local function od_fpu_instr random_instr(bit [2:0] frm);
    od_fpu_instr i;
    od_fpu_op_e  op;
    bit [31:0]   a;
    bit [31:0]   b;
    bit [31:0]   c;
    bit [2:0]    junk_rm;
    op = pick_op();
    opnd.pick(op, a, b, c);
    i = fixed(op, 3'(rng.below(5)), a, b, c);
    if (od_fpu_instr::uses_rm(op) && frm <= 3'd4 && rng.chance(cfg.p_dyn)) i.rm_field = 3'd7;
    junk_rm = rng.chance(cfg.p_rm_junk) ? 3'(rng.below(5)) : 3'd0;
    i.resolve(frm, junk_rm);
    return i;
  endfunction

  // An empty E1 slot (valid = 0, any fields) or, in reset, a request of any legal kind
  local function od_fpu_instr junk(bit valid);
    od_fpu_instr i;
    i       = new();
    i.valid = valid;
    i.op    = valid ? od_fpu_op_e'(rng.below(24)) : od_fpu_op_e'(rng.next()[4:0]);
    i.rm    = valid ? 3'(rng.below(5)) : rng.next()[2:0];
    i.rd    = rng.next()[4:0];
    i.a     = rng.next();
    i.b     = rng.next();
    i.c     = rng.next();
    return i;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Directed grid
  // ---------------------------------------------------------------------------------------------
  local function void build_grid();
    bit [31:0] sp[$];
    bit [31:0] sp_fma[$];
    bit [31:0] sp_ds[$];
    bit [31:0] ints[$];
    bit [31:0] cvt[$];
    int unsigned nrm;
    sp = '{32'h0000_0000, 32'h8000_0000, 32'h7F80_0000, 32'hFF80_0000, 32'h7FC0_0000,
           32'hFFC1_2345, 32'h7F80_0001, 32'hFFBF_FFFF, 32'h0000_0001, 32'h807F_FFFF,
           32'h0080_0000, 32'h8080_0000, 32'h7F7F_FFFF, 32'hFF7F_FFFF, 32'h3F80_0000,
           32'hBF80_0000, 32'h3F80_0001, 32'h3F7F_FFFF, 32'h3FC0_0000, 32'hC000_0000,
           32'h4040_0000, 32'h3F00_0000, 32'h3380_0000, 32'h0040_0001};
    sp_fma = '{32'h0000_0000, 32'h8000_0000, 32'h7F80_0000, 32'hFF80_0000, 32'h7FC0_0000,
               32'h7F80_0001, 32'h0000_0001, 32'h0080_0000, 32'h7F7F_FFFF, 32'h3F80_0000,
               32'hBF80_0000, 32'h3F80_0001, 32'h3380_0000};
    sp_ds = '{32'h0000_0000, 32'h8000_0000, 32'h7F80_0000, 32'hFF80_0000, 32'h7FC0_0000,
              32'h7F80_0001, 32'h0000_0001, 32'h807F_FFFF, 32'h0080_0000, 32'h7F7F_FFFF,
              32'h3F80_0000, 32'hBF80_0000, 32'h4040_0000, 32'h3F00_0000};
    ints = '{32'h0000_0000, 32'h0000_0001, 32'hFFFF_FFFF, 32'h8000_0000, 32'h7FFF_FFFF,
             32'h0100_0000, 32'h0100_0001, 32'h0100_0003, 32'hFEFF_FFFF, 32'h00FF_FFFF,
             32'h8000_0080, 32'h8000_0081, 32'h7FFF_FFC0, 32'h7FFF_FF40, 32'hFFFF_FF80,
             32'h0000_0003, 32'hFFFF_FFFD, 32'h1234_5678, 32'hDEAD_BEEF, 32'h0200_0006};
    cvt = '{32'h4020_0000, 32'hC020_0000, 32'h3FC0_0000, 32'hBFC0_0000, 32'h3F00_0000,
            32'hBF00_0000, 32'hBE99_999A, 32'hBF33_3333, 32'h4F00_0000, 32'hCF00_0000,
            32'hCF00_0001, 32'h4EFF_FFFF, 32'h4F80_0000, 32'h4F7F_FFFF, 32'h3F40_0000,
            32'h4B7F_FFFF};
    for (int o = 0; o < od_fpu_cfg::NumOps; o++) begin
      od_fpu_op_e op;
      op  = od_fpu_op_e'(o);
      nrm = od_fpu_instr::uses_rm(op) ? 5 : 1;
      for (int unsigned rm = 0; rm < nrm; rm++) begin
        case (op)
          FOP_MADD, FOP_MSUB, FOP_NMSUB, FOP_NMADD: begin
            foreach (sp_fma[x]) foreach (sp_fma[y]) foreach (sp_fma[z]) begin
              grid.push_back(fixed(op, 3'(rm), sp_fma[x], sp_fma[y], sp_fma[z]));
            end
          end
          FOP_DIV: begin
            foreach (sp_ds[x]) foreach (sp_ds[y]) begin
              grid.push_back(fixed(op, 3'(rm), sp_ds[x], sp_ds[y], 0));
            end
          end
          FOP_SQRT, FOP_CLASS, FOP_MV_X_W: begin
            foreach (sp[x]) grid.push_back(fixed(op, 3'(rm), sp[x], 0, 0));
          end
          FOP_CVT_W_S, FOP_CVT_WU_S: begin
            foreach (sp[x]) grid.push_back(fixed(op, 3'(rm), sp[x], 0, 0));
            foreach (cvt[x]) grid.push_back(fixed(op, 3'(rm), cvt[x], 0, 0));
          end
          FOP_CVT_S_W, FOP_CVT_S_WU, FOP_MV_W_X: begin
            foreach (ints[x]) grid.push_back(fixed(op, 3'(rm), ints[x], 0, 0));
          end
          default: begin
            foreach (sp[x]) foreach (sp[y]) grid.push_back(fixed(op, 3'(rm), sp[x], sp[y], 0));
          end
        endcase
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // One cycle: the controls c and the E1 content e1 (never null)
  // ---------------------------------------------------------------------------------------------
  local function bit [11:0] csr_read_addr();
    bit [11:0] list[$];
    list = '{12'h001, 12'h002, 12'h003, 12'h000, 12'h004, 12'h007, 12'h101, 12'h801, 12'hC01,
             12'h303, 12'h802, 12'hF03};
    if (rng.below(8) == 0) return rng.next()[11:0];
    return list[rng.below(list.size())];
  endfunction

  function void cycle(od_fpu_model m, longint now, output od_fpu_ctl_t c,
                      output od_fpu_instr e1);
    bit hold;
    bit stall_w;
    bit stall_e2;
    bit stall_e1;
    bit is_ds;
    c         = '0;
    c.rst_n   = 1'b1;
    c.csr_re  = rng.next()[0];
    c.csr_raddr = csr_read_addr();
    c.test_en = (cfg.test_en == 2) ? rng.next()[0] : (cfg.test_en == 1);
    // reset pulses of one to three cycles; the controls are random meanwhile
    if (rst_left == 0 && cfg.p_reset != 0 && rng.chance(cfg.p_reset)) rst_left = 1 + rng.below(3);
    if (rst_left != 0) begin
      rst_left--;
      c       = od_fpu_ctl_t'($bits(od_fpu_ctl_t)'({rng.next64(), rng.next()}));
      c.rst_n = 1'b0;
      cur     = null;
      e1      = junk(rng.chance(300));
      return;
    end
    // E1 content
    if (cur == null) begin
      if (cfg.mode == od_fpu_cfg::MODE_GRID) begin
        if (grid.size() != 0) cur = grid.pop_front();
      end else if (rng.chance(cfg.p_valid)) begin
        cur = random_instr(m.frm);
      end
      if (cur != null) begin
        cur.tag  = next_tag++;
        cur.t_e1 = now;
        cancel_at = 0;
        if (cfg.mode == od_fpu_cfg::MODE_DSCANCEL && od_fpu_instr::is_ds(cur.op)) begin
          // cancel points 1 .. 32 (31 and 32: while waiting after done), and 0: no cancel
          cancel_at  = cancel_seq % 33;
          cancel_seq++;
          wait_until = (cancel_at > od_fpu_pkg::FPU_DS_CYCLES) ? cancel_at + 1 :
                       od_fpu_pkg::FPU_DS_CYCLES + rng.below(3);
        end
      end
    end
    e1    = (cur != null) ? cur : junk(1'b0);
    is_ds = e1.valid && od_fpu_instr::is_ds(e1.op);
    hold  = is_ds && !m.ds_done();
    // stalls, outermost first
    stall_w  = rng.chance(cfg.p_stall_w);
    stall_e2 = stall_w || rng.chance(cfg.p_stall_e2);
    stall_e1 = stall_e2 || rng.chance(cfg.p_stall_e1) || hold;
    if (!m.e2_valid && rng.chance(cfg.p_loose)) begin
      stall_e2 = 1'b1;
      stall_e1 = hold || rng.chance(cfg.p_stall_e1);
    end
    if (is_ds && m.ds_done()) begin
      if (cfg.mode == od_fpu_cfg::MODE_DSCANCEL) begin
        stall_e1 = stall_e2 || (m.ds_cycle() < wait_until);
      end else if (rng.chance(cfg.p_done_wait)) begin
        stall_e1 = 1'b1;
      end
    end
    c.w_adv  = !stall_w;
    c.e2_adv = !stall_e2;
    c.e1_adv = !stall_e1;
    c.commit = m.w_valid ? c.w_adv : (c.w_adv && rng.next()[0]);
    // kills
    if (rng.chance(cfg.p_kill_e1)) c.kill_e1 = 1'b1;
    if (rng.chance(cfg.p_flush)) begin
      c.kill_e1 = 1'b1;
      c.kill_e2 = 1'b1;
    end
    if (m.w_valid && rng.chance(cfg.p_trap)) begin
      c.w_adv   = 1'b1;
      c.commit  = 1'b0;
      c.kill_e2 = 1'b1;
      c.kill_e1 = 1'b1;
    end
    if (is_ds && rng.chance(cfg.p_ds_cancel)) c.kill_e1 = 1'b1;
    if (is_ds && cancel_at != 0 && m.ds_cycle() == cancel_at) c.kill_e1 = 1'b1;
    // CSR writes
    if (cur == null && m.idle() && rng.chance(cfg.p_csr_w)) begin
      c.csr_we    = 1'b1;
      c.csr_waddr = 12'(1 + rng.below(3));
      c.csr_wdata = rng.next();
    end else if (rng.chance(cfg.p_csr_other)) begin
      c.csr_we    = 1'b1;
      c.csr_waddr = csr_read_addr();
      if (od_fpu_model::csr_hit(c.csr_waddr)) c.csr_waddr = 12'h801;
      c.csr_wdata = rng.next();
    end
  endfunction

  // E1 bookkeeping after the rising edge that used c
  function void after_edge(od_fpu_ctl_t c, longint now);
    if (!c.rst_n) begin
      cur = null;
      return;
    end
    if (cur == null) return;
    if (c.kill_e1) begin
      if (od_fpu_instr::is_ds(cur.op) && rng.chance(cfg.p_restart)) begin
        cur        = cur.copy();
        cur.tag    = next_tag++;
        cur.t_e1   = now;
        cur.replay = 1'b1;
        cancel_at  = 0;
        wait_until = od_fpu_pkg::FPU_DS_CYCLES + rng.below(3);
      end else begin
        cur = null;
      end
    end else if (c.e1_adv) begin
      cur = null;
    end
  endfunction
endclass
