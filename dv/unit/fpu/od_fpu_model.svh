// od_fpu_model: cycle model of the floating-point unit page. State: the E2, W and FW stage
// records with their valid bits, the forwarding copy of the FW write, the divide and square root
// unit (idle, or the registered number of the cycle the operation in E1 is in, 2 to 30, with
// the cycles waited after done), the committed fflags and frm. clock() applies one rising clock
// edge with the inputs of the cycle before it, by the page's update rules:
//   E2.valid <= e1_adv ? (req.valid & ~kill_e1 & ~kill_e2) : (e2_adv | kill_e2) ? 0 : E2.valid
//   W.valid  <= w_adv ? (e2_adv & E2.valid & ~kill_e2) : W.valid
//   FW.valid <= w_adv & W.valid & commit & (W has an FPR destination)
// with fflags accumulated from W for GPR-destination operations (leaving W committing) and from
// FW for FPR-destination ones, CSR writes of 0x001 to 0x003, and the divide and square root
// start, iteration count, done, leave and cancel rules. outputs() gives every output for the
// current state and the inputs of the cycle. The asynchronous reset clears the valid bits, the
// divider state, fflags and frm at once.
class od_fpu_model;
  localparam int unsigned DsCycles = od_fpu_pkg::FPU_DS_CYCLES;

  bit          e2_valid;
  od_fpu_instr e2;
  bit          w_valid;
  od_fpu_instr w;
  bit          fw_valid;
  od_fpu_instr fw;
  bit          fwd_valid;
  bit [4:0]    fwd_idx;
  bit [31:0]   fwd_data;
  int unsigned ds_cnt;      // 0 idle, else the registered cycle number (2 .. 30)
  int unsigned ds_wait;     // cycles in E1 after the done cycle
  longint      ds_t_start;  // cycle 1 of the running operation
  bit [4:0]    fflags;
  bit [2:0]    frm;
  bit          known;       // state known (after the first reset)

  function new();
    known = 1'b0;
    e2    = null;
    w     = null;
    fw    = null;
    reset();
    known = 1'b0;
  endfunction

  function void reset();
    e2_valid  = 1'b0;
    w_valid   = 1'b0;
    fw_valid  = 1'b0;
    fwd_valid = 1'b0;
    ds_cnt    = 0;
    ds_wait   = 0;
    fflags    = 5'd0;
    frm       = 3'd0;
    known     = 1'b1;
  endfunction

  function bit ds_done();
    return ds_cnt == DsCycles;
  endfunction

  // The cycle number (1-based) of the divide or square root in E1 in this cycle
  function int unsigned ds_cycle();
    return (ds_cnt == 0) ? 1 : ds_cnt + ds_wait;
  endfunction

  function bit idle();
    return !e2_valid && !w_valid && !fw_valid && ds_cnt == 0;
  endfunction

  static function bit csr_hit(bit [11:0] addr);
    return addr inside {12'h001, 12'h002, 12'h003};
  endfunction

  function bit [31:0] csr_rdata(bit [11:0] addr);
    case (addr)
      12'h001: return {27'd0, fflags};
      12'h002: return {29'd0, frm};
      12'h003: return {24'd0, frm, fflags};
      default: return 32'd0;
    endcase
  endfunction

  // Outputs of the current cycle
  function od_fpu_exp_t outputs(od_fpu_ctl_t c, od_fpu_instr e1);
    od_fpu_exp_t x;
    bit          gpr;
    x         = '0;
    x.e1_hold = e1.valid && od_fpu_instr::is_ds(e1.op) && !ds_done();
    x.ds_busy = ds_cnt != 0;
    x.ds_done = ds_done();
    x.e2_valid = e2_valid;
    gpr        = e2_valid && od_fpu_instr::dst_gpr(e2.op);
    x.e2_gpr   = gpr;
    if (gpr) begin
      x.e2_result = e2.res;
      x.e2_fflags = e2.flags;
    end
    x.fpr_we = fw_valid;
    if (fw_valid) begin
      x.fpr_waddr  = fw.rd;
      x.fpr_wdata  = fw.res;
      x.fpr_fflags = fw.flags;
    end
    x.fwd_we    = fwd_valid;
    x.fwd_idx   = fwd_idx;
    x.fwd_data  = fwd_data;
    x.busy      = e2_valid || w_valid || fw_valid || ds_cnt != 0;
    x.frm       = frm;
    x.fflags    = fflags;
    x.csr_hit   = csr_hit(c.csr_raddr);
    x.csr_rdata = csr_rdata(c.csr_raddr);
    return x;
  endfunction

  // One rising edge with the inputs c and E1 content e1 of the cycle before it
  function void clock(od_fpu_ctl_t c, od_fpu_instr e1, longint cycle);
    bit [4:0]    n_fflags;
    bit [2:0]    n_frm;
    bit          n_e2_valid;
    bit          n_w_valid;
    bit          n_fw_valid;
    od_fpu_instr n_e2;
    od_fpu_instr n_w;
    od_fpu_instr n_fw;
    if (!c.rst_n) begin
      reset();
      return;
    end
    // fflags and frm
    n_fflags = fflags;
    n_frm    = frm;
    if (w_valid && c.w_adv && c.commit && od_fpu_instr::dst_gpr(w.op)) n_fflags |= w.flags;
    if (fw_valid) n_fflags |= fw.flags;
    if (c.csr_we) begin
      case (c.csr_waddr)
        12'h001: n_fflags = c.csr_wdata[4:0];
        12'h002: n_frm = c.csr_wdata[2:0];
        12'h003: begin
          n_fflags = c.csr_wdata[4:0];
          n_frm    = c.csr_wdata[7:5];
        end
        default: ;
      endcase
    end
    // forwarding copy of the FW write
    fwd_valid = fw_valid;
    if (fw_valid) begin
      fwd_idx  = fw.rd;
      fwd_data = fw.res;
    end
    // FW
    n_fw_valid = c.w_adv && w_valid && c.commit && !od_fpu_instr::dst_gpr(w.op);
    n_fw       = (c.w_adv && w_valid) ? w : fw;
    // W
    n_w_valid = c.w_adv ? (c.e2_adv && e2_valid && !c.kill_e2) : w_valid;
    n_w       = (c.e2_adv && e2_valid) ? e2 : w;
    if (w_valid && !c.w_adv) w.held = 1'b1;
    // E2
    if (c.e1_adv) n_e2_valid = e1.valid && !c.kill_e1 && !c.kill_e2;
    else if (c.e2_adv || c.kill_e2) n_e2_valid = 1'b0;
    else n_e2_valid = e2_valid;
    n_e2 = e2;
    if (c.e1_adv && e1.valid && !c.kill_e1 && !c.kill_e2) begin
      e1.calc();
      e1.t_leave = cycle;
      n_e2       = e1;
    end
    if (e2_valid && !c.e2_adv && !c.kill_e2) e2.held = 1'b1;
    // divide and square root unit
    if (c.kill_e1) begin
      ds_cnt  = 0;
      ds_wait = 0;
    end else if (ds_cnt == 0) begin
      if (e1.valid && od_fpu_instr::is_ds(e1.op)) begin
        ds_cnt     = 2;
        ds_t_start = cycle;
      end
    end else if (ds_cnt < DsCycles) begin
      ds_cnt++;
    end else if (c.e1_adv) begin
      ds_cnt  = 0;
      ds_wait = 0;
    end else begin
      ds_wait++;
    end
    fflags   = n_fflags;
    frm      = n_frm;
    fw_valid = n_fw_valid;
    fw       = n_fw;
    w_valid  = n_w_valid;
    w        = n_w;
    e2_valid = n_e2_valid;
    e2       = n_e2;
  endfunction
endclass
