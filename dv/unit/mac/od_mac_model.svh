// od_mac_model: reference model of od_mac, from the MAC unit page (stage occupancy, forwarding,
// commit, CSR access, shadow-stack hooks, predicate read port) and the instruction-set page
// (operation semantics, through od_mac_arith).
// State: the committed accumulators and V flags, the E2 stage (valid, predicated off, the
// instruction) and the W stage (valid and the results the instruction produced in E2).
// An E2 instruction sees the accumulators as every older instruction leaves them: the committed
// values with the writes of the W instruction applied (the only older uncommitted writer).
// step() applies one rising clock edge with the inputs of the cycle before it; the expected
// outputs of a cycle are functions of the state and of that cycle's inputs.
class od_mac_model;
  // Committed (architectural) state
  bit [3:0][39:0] acc;
  bit [3:0]       vflag;
  // E2 stage
  bit             e2_valid;
  bit             e2_pred_off;
  od_mac_instr    e2_ins;
  // W stage
  bit             w_valid;
  od_mac_exp_t    w_res;
  od_mac_instr    w_ins;

  function new();
    acc      = '0;
    vflag    = '0;
    e2_valid = 1'b0;
    w_valid  = 1'b0;
    e2_ins   = null;
    w_ins    = null;
  endfunction

  // Asynchronous reset: the stage valid bits and the V flags; the accumulators are not reset
  function void reset();
    e2_valid    = 1'b0;
    e2_pred_off = 1'b0;
    w_valid     = 1'b0;
    vflag       = '0;
  endfunction

  // Accumulator values as seen by the E2 instruction
  function bit [3:0][39:0] view();
    bit [3:0][39:0] v;
    v = acc;
    if (w_valid) begin
      for (int i = 0; i < 4; i++) begin
        if (w_res.we[i]) v[i] = w_res.val[i];
      end
    end
    return v;
  endfunction

  // Results of one instruction on the accumulator values a (instruction-set page)
  static function od_mac_exp_t eval(od_mac_instr ins, bit [3:0][39:0] a);
    od_mac_exp_t  e;
    od_mac_kind_e k;
    bit [1:0]     d;
    bit [1:0]     s;
    bit           frac;
    longint       p0;
    longint       p1;
    bit           ps0;
    bit           ps1;
    longint       base;
    longint       t;
    longint       r;
    bit           pos;
    bit           neg;
    bit [15:0]    h0;
    bit [15:0]    h1;
    bit           v0;
    bit           v1;
    bit           tie0;
    bit           tie1;
    e    = '0;
    k    = ins.kind();
    d    = ins.f_acc();
    s    = ins.f_s();
    frac = ins.f_frac();
    case (k)
      K_MACD, K_MSUD, K_MULD: begin
        for (int l = 0; l < 2; l++) begin
          bit [1:0] idx;
          idx = (l == 0) ? d : (d | 2'd1);
          od_mac_arith::prod(ins.rs1[16*l+:16], ins.rs2[16*l+:16], frac, p0, ps0);
          base = (k == K_MULD) ? 0 : od_mac_arith::sx40(a[idx]);
          t    = (k == K_MSUD) ? base - p0 : base + p0;
          od_mac_arith::sat40(t, r, pos, neg);
          e.we[idx]  = 1'b1;
          e.val[idx] = r[39:0];
          e.vf[idx]  = pos | neg | ps0;
          e.asat_pos |= pos;
          e.asat_neg |= neg;
          e.psat     |= ps0;
        end
      end
      K_MACS, K_MSUS, K_MULS, K_MACXS, K_MACL, K_DOTSS, K_DOTUU, K_DOTSU: begin
        ps0 = 1'b0;
        ps1 = 1'b0;
        p1  = 0;
        case (k)
          K_MACXS: begin
            od_mac_arith::prod(ins.rs1[15:0], ins.rs2[31:16], frac, p0, ps0);
            od_mac_arith::prod(ins.rs1[31:16], ins.rs2[15:0], frac, p1, ps1);
          end
          K_MACL: begin
            od_mac_arith::prod(ins.rs1[15:0], ins.rs2[15:0], frac, p0, ps0);
          end
          K_DOTSS: p0 = od_mac_arith::dot(ins.rs1, ins.rs2, 1'b1, 1'b1);
          K_DOTUU: p0 = od_mac_arith::dot(ins.rs1, ins.rs2, 1'b0, 1'b0);
          K_DOTSU: p0 = od_mac_arith::dot(ins.rs1, ins.rs2, 1'b1, 1'b0);
          default: begin  // MACS, MSUS, MULS
            od_mac_arith::prod(ins.rs1[15:0], ins.rs2[15:0], frac, p0, ps0);
            od_mac_arith::prod(ins.rs1[31:16], ins.rs2[31:16], frac, p1, ps1);
          end
        endcase
        base = (k == K_MULS) ? 0 : od_mac_arith::sx40(a[d]);
        t    = (k == K_MSUS) ? base - (p0 + p1) : base + (p0 + p1);
        od_mac_arith::sat40(t, r, pos, neg);
        e.we[d]    = 1'b1;
        e.val[d]   = r[39:0];
        e.vf[d]    = pos | neg | ps0 | ps1;
        e.asat_pos = pos;
        e.asat_neg = neg;
        e.psat     = ps0 | ps1;
      end
      K_EXTR: begin
        e.gpr = 1'b1;
        od_mac_arith::ext32(od_mac_arith::sx40(a[s]), ins.f_sh(), ins.f_rnd(), ins.f_sat(),
                            e.res, e.res_v, tie0);
        e.tie = tie0;
      end
      K_EXTRH: begin
        e.gpr = 1'b1;
        od_mac_arith::ext16(od_mac_arith::sx40(a[s]), ins.f_sh(), ins.f_rnd(), ins.f_sat(), h0,
                            e.res_v, tie0);
        e.res = {{16{h0[15]}}, h0};
        e.tie = tie0;
      end
      K_EXTRP: begin
        e.gpr = 1'b1;
        od_mac_arith::ext16(od_mac_arith::sx40(a[s]), ins.f_sh(), ins.f_rnd(), ins.f_sat(), h0,
                            v0, tie0);
        od_mac_arith::ext16(od_mac_arith::sx40(a[s|2'd1]), ins.f_sh(), ins.f_rnd(), ins.f_sat(),
                            h1, v1, tie1);
        e.res   = {h1, h0};
        e.res_v = v0 | v1;
        e.tie   = tie0 | tie1;
      end
      K_ACCRL: begin
        e.gpr = 1'b1;
        e.res = a[s][31:0];
      end
      K_ACCRH: begin
        e.gpr = 1'b1;
        e.res = {{24{a[s][39]}}, a[s][39:32]};
      end
      K_ACCWL: begin
        e.we[d]  = 1'b1;
        e.val[d] = {{8{ins.rs1[31]}}, ins.rs1};
      end
      K_ACCWH: begin
        e.we[d]  = 1'b1;
        e.val[d] = {ins.rs1[7:0], a[d][31:0]};
      end
      K_ACCCLR: begin
        e.we[d]  = 1'b1;
        e.val[d] = '0;
      end
      K_ACCMV: begin
        e.we[d]  = 1'b1;
        e.val[d] = a[s];
      end
      default: ;
    endcase
    e.xsat = e.gpr & e.res_v;
    return e;
  endfunction

  // Expected results of the E2 instruction in the current state
  function od_mac_exp_t e2_eval();
    od_mac_exp_t e;
    e = '0;
    if (e2_valid) begin
      e = eval(e2_ins, view());
      if (e2_pred_off) begin
        e.we = '0;
        e.po = 1'b1;
      end
    end
    return e;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Expected outputs of the current cycle
  // ---------------------------------------------------------------------------------------------
  function bit [3:0] exp_acc_wr_e1(od_mac_instr e1);
    return (e1 != null && e1.valid) ? e1.wr_mask() : 4'd0;
  endfunction

  function bit [3:0] exp_acc_wr_e2();
    return (e2_valid && !e2_pred_off) ? e2_ins.wr_mask() : 4'd0;
  endfunction

  function bit [3:0] exp_w_we();
    return w_valid ? w_res.we : 4'd0;
  endfunction

  // W values in the order of w_acc_wdata_o: [0] lower written index, [1] upper
  function void exp_w_data(output bit [1:0][39:0] data, output bit [1:0] used);
    int n;
    n    = 0;
    data = '0;
    used = '0;
    for (int i = 0; i < 4; i++) begin
      if (w_valid && w_res.we[i] && n < 2) begin
        data[n] = w_res.val[i];
        used[n] = 1'b1;
        n++;
      end
    end
  endfunction

  function bit exp_busy();
    return e2_valid || w_valid;
  endfunction

  // Predicate read port: the W lane writing idx, else the committed value
  function bit [2:0] exp_pr_flags(bit [1:0] idx);
    bit [39:0] v;
    bit        f;
    if (w_valid && w_res.we[idx]) begin
      v = w_res.val[idx];
      f = w_res.vf[idx];
    end else begin
      v = acc[idx];
      f = vflag[idx];
    end
    return {v == 40'd0, v[39], f};  // z, s, v
  endfunction

  static function bit csr_hit(bit [11:0] addr);
    return addr >= 12'h830 && addr <= 12'h837;
  endfunction

  function bit [31:0] exp_csr_rdata(bit [11:0] addr);
    int i;
    i = int'(addr[2:1]);
    if (addr[0]) return {{24{acc[i][39]}}, acc[i][39:32]};
    return acc[i][31:0];
  endfunction

  // ---------------------------------------------------------------------------------------------
  // One rising clock edge (rst_ni high) with the inputs of the cycle before it
  // ---------------------------------------------------------------------------------------------
  function void step(od_mac_ctl_t c, od_mac_instr e1);
    bit          n_e2_valid;
    bit          n_e2_pred_off;
    od_mac_instr n_e2_ins;
    bit          n_w_valid;
    od_mac_exp_t n_w_res;
    od_mac_instr n_w_ins;
    // E2 stage
    n_e2_valid    = e2_valid;
    n_e2_pred_off = e2_pred_off;
    n_e2_ins      = e2_ins;
    if (c.e1_adv) begin
      n_e2_valid    = e1.valid && !c.kill_e1 && !c.kill_e2;
      n_e2_pred_off = c.pred_off;
      n_e2_ins      = e1;
    end else if (c.e2_adv || c.kill_e2) begin
      n_e2_valid = 1'b0;
    end
    // W stage: results computed in E2 against the current view
    n_w_valid = w_valid;
    n_w_res   = w_res;
    n_w_ins   = w_ins;
    if (c.e2_adv) begin
      n_w_res = e2_eval();
      n_w_ins = e2_ins;
    end
    if (c.w_adv) begin
      n_w_valid = c.e2_adv && e2_valid && !c.kill_e2;
    end
    // Commit of the W instruction
    if (c.w_adv && c.commit && w_valid) begin
      for (int i = 0; i < 4; i++) begin
        if (w_res.we[i]) begin
          acc[i]   = w_res.val[i];
          vflag[i] = w_res.vf[i];
        end
      end
    end
    // CSR write at W (only while E2 and W are empty)
    if (c.csr_we) begin
      if (csr_hit(c.csr_waddr)) begin
        int i;
        i = int'(c.csr_waddr[2:1]);
        if (c.csr_waddr[0]) acc[i][39:32] = c.csr_wdata[7:0];
        else acc[i][31:0] = c.csr_wdata;
        vflag[i] = 1'b0;
      end else if (c.csr_waddr == 12'h800) begin
        vflag = c.csr_wdata[11:8];
      end
    end
    // Shadow-stack restore (empty pipeline)
    if (c.ss_restore) begin
      acc   = c.ss_acc;
      vflag = c.ss_v;
    end
    e2_valid    = n_e2_valid;
    e2_pred_off = n_e2_pred_off;
    e2_ins      = n_e2_ins;
    w_valid     = n_w_valid;
    w_res       = n_w_res;
    w_ins       = n_w_ins;
  endfunction
endclass
