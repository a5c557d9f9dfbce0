// od_retire_fmt: text forms of retire records for reports, traces and the commit log.
class od_retire_fmt;

  static function string mem_str(od_pkg::od_retire_mem_t m);
    case (m.kind)
      od_pkg::MEMK_LOAD:
        return $sformatf("ld%0d[%08h]=%08h", 1 << m.size, m.addr, m.rdata);
      od_pkg::MEMK_STORE:
        return $sformatf("st%0d[%08h]=%08h", 1 << m.size, m.addr, m.wdata);
      default: return "";
    endcase
  endfunction

  // Name of an extension-state register (xs_idx, a CSR number of the Registers page)
  static function string xs_name(logic [11:0] idx);
    case (idx)
      od_isa_pkg::CSR_LP0START: return "lp0start";
      od_isa_pkg::CSR_LP0END:   return "lp0end";
      od_isa_pkg::CSR_LP0COUNT: return "lp0count";
      od_isa_pkg::CSR_LP1START: return "lp1start";
      od_isa_pkg::CSR_LP1END:   return "lp1end";
      od_isa_pkg::CSR_LP1COUNT: return "lp1count";
      od_isa_pkg::CSR_ODLBCTL:  return "odlbctl";
      default:                  ;
    endcase
    // the eight m, b and l registers of the address registers, in number order
    case (idx[11:3])
      od_isa_pkg::CSR_AR_M0[11:3]: return $sformatf("m%0d", idx[2:0]);
      od_isa_pkg::CSR_AR_B0[11:3]: return $sformatf("b%0d", idx[2:0]);
      od_isa_pkg::CSR_AR_L0[11:3]: return $sformatf("l%0d", idx[2:0]);
      default:                     return $sformatf("xs[%03h]", idx);
    endcase
  endfunction

  // One line: pc, raw, flags and every write
  static function string line(od_pkg::od_retire_t r);
    string s;
    s = $sformatf("pc=%08h raw=%s", r.pc,
                  r.rvc ? $sformatf("    %04h", r.raw[15:0]) : $sformatf("%08h", r.raw));
    if (r.pred_off) s = {s, " pred_off"};
    if (r.trap) s = {s, $sformatf(" TRAP cause=%0d tval=%08h", r.trap_cause, r.trap_tval)};
    if (r.intr_before) begin
      s = {s, $sformatf(" %s id=%0d prio=%0d", r.intr_ovf ? "INTR_OVF" : "INTR", r.intr_id,
                        r.intr_prio)};
    end else if (r.intr_ovf) begin
      s = {s, " intr_ovf"};
    end
    if (r.tail_chain) s = {s, $sformatf(" CHAIN id=%0d prio=%0d", r.intr_id, r.intr_prio)};
    if (r.gpr_we) s = {s, $sformatf(" x%0d=%08h", r.gpr_waddr, r.gpr_wdata)};
    if (r.gpr2_we) s = {s, $sformatf(" x%0d=%08h", r.gpr2_waddr, r.gpr2_wdata)};
    if (r.fpr_we) s = {s, $sformatf(" f%0d=%08h", r.fpr_waddr, r.fpr_wdata)};
    if (r.fflags_we) s = {s, $sformatf(" fflags=%02h", r.fflags_wdata)};
    if (r.acc_we != '0) begin
      s = {s, $sformatf(" acc_we=%04b acc=%010h", r.acc_we, r.acc_wdata[0])};
      if ($countones(r.acc_we) > 1) s = {s, $sformatf(",%010h", r.acc_wdata[1])};
    end
    for (int i = 0; i < 2; i++) begin
      if (r.ar_we[i]) s = {s, $sformatf(" a%0d=%08h", r.ar_idx[i], r.ar_wdata[i])};
    end
    for (int i = 0; i < od_pkg::NUM_XS_WR; i++) begin
      if (r.xs_we[i]) s = {s, $sformatf(" %s=%08h", xs_name(r.xs_idx[i]), r.xs_wdata[i])};
    end
    if (r.sflag_we) s = {s, $sformatf(" flags=%08b", r.sflag_wdata)};
    if (r.csr_we) s = {s, $sformatf(" csr[%03h]=%08h", r.csr_addr, r.csr_wdata)};
    for (int i = 0; i < 2; i++) begin
      if (r.mem[i].kind != od_pkg::MEMK_NONE) s = {s, " ", mem_str(r.mem[i])};
    end
    s = {s, $sformatf(" next=%08h", r.next_pc)};
    return s;
  endfunction

endclass
