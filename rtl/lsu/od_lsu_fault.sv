// od_lsu_fault: fault logic of the load-store unit.
// Function: the E1 checks of an access from the AGU addresses and regions: load/store address
// misaligned (a 32-bit load in a DTCM may be halfword aligned when its upper-halfword address is
// halfword aligned and in the same DTCM; elsewhere it must be word aligned; stores and sub-word
// loads naturally aligned), and for the dual load each half outside its DTCM (load access fault);
// X half first. The result is registered by od_lsu with E2. In E2, the priority of the registered
// E1 fault, the PMP denials (lower then upper halfword of each half), the AXI bus error and the
// unmapped core-local offset gives the precise fault, its cause and mtval (the access address of
// the half: a fault of the upper halfword reports the access address too); an uncorrectable ECC
// word of the X (or single) result ranks with the bus error, one of the Y half after it.
// Latency: combinational. The E1 part ends in the E2 register (it is not on the DTCM address
// path); the E2 part reads E2 registers and the PMP results.
// Handshakes: none.
module od_lsu_fault
  import od_pkg::*;
  import od_isa_pkg::*;
#(
    parameter od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_NPU_CONTROL
) (
    // E1 access (od_lsu decode, od_agu addresses)
    input  logic             e1_load_i,      // LOAD
    input  logic             e1_store_i,     // STORE
    input  logic             e1_dual_i,      // dual X/Y load
    input  logic       [1:0] e1_size_i,      // access size of a single access
    input  word_t            addr_x_i,       // access address (X half or single)
    input  od_region_e       region_x_i,     // its region
    input  logic             x2_odd_i,       // the upper-halfword address is odd
    input  od_region_e       region_x2_i,    // its region
    input  word_t            addr_y_i,       // Y half of the dual load
    input  od_region_e       region_y_i,
    input  logic             y2_odd_i,       // the Y upper-halfword address is odd
    input  od_region_e       region_y2_i,
    // E1 result, registered with E2
    output logic             e1_fault_o,     // the access faults
    output logic             e1_fault_y_o,   // ... on the Y half of the dual load
    output logic       [5:0] e1_cause_o,     // its cause
    output word_t            e1_tval_o,      // its mtval
    // E2 record
    input  logic             e2_valid_i,     // E2 holds an instruction
    input  logic             e2_pred_off_i,  // ... predicated off
    input  logic             e2_store_i,     // ... a store
    input  logic             e2_fault_i,     // registered E1 fault
    input  logic             e2_fault_y_i,   // ... on the Y half
    input  logic       [5:0] e2_cause_i,
    input  word_t            e2_tval_i,
    input  word_t            e2_addr_x_i,    // access address (X or single)
    input  word_t            e2_addr_y_i,    // Y half
    // E2 checks
    input  logic             deny_xl_i,      // PMP denies the X or single access (lower halfword)
    input  logic             deny_xu_i,      // PMP denies its upper halfword
    input  logic             deny_yl_i,      // PMP denies the Y half
    input  logic             deny_yu_i,      // PMP denies the Y upper halfword
    input  logic             ax_err_i,       // AXI bus error of an allowed load
    input  logic             unmapped_i,     // unmapped core-local offset
    input  logic             ecc_x_i,        // uncorrectable TCM word of the X or single load
    input  logic             ecc_y_i,        // uncorrectable Y DTCM word of the dual load
    // E2 result
    output logic             fault_o,        // precise fault of the E2 instruction
    output logic       [5:0] cause_o,        // mcause
    output word_t            tval_o          // mtval
);

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_lsu_fault: illegal configuration");
  end

  localparam logic [1:0] SizeWord = 2'd2;

  function automatic logic is_dtcm(od_region_e r);
    return (r == REGION_XDTCM) || (r == REGION_YDTCM);
  endfunction

  // Natural alignment of a store or sub-word load
  function automatic logic misaligned(logic [1:0] a, logic [1:0] size);
    case (size)
      2'd0:    return 1'b0;
      2'd1:    return a[0];
      default: return a != 2'b00;
    endcase
  endfunction

  // 32-bit load: in a DTCM two halfwords at a and a2 in that DTCM; elsewhere the word at a
  function automatic logic mis32(logic [1:0] a, od_region_e ra, logic a2_odd, od_region_e ra2);
    return a[0] | (is_dtcm(ra) ? (a2_odd | (ra2 != ra)) : a[1]);
  endfunction

  // -----------------------------------------------------------------------------------------------
  // E1: misaligned first, then access; the dual load checks its X half first. The access fault
  // of an unmapped core-local offset is decided in E2 from the address register, off the AGU
  // path.
  // -----------------------------------------------------------------------------------------------
  logic x_ld32;  // the X or single access is a 32-bit load
  logic x_mis;
  logic y_mis;

  assign x_ld32 = e1_dual_i | (e1_load_i & (e1_size_i == SizeWord));
  assign x_mis = x_ld32 ? mis32(
      addr_x_i[1:0], region_x_i, x2_odd_i, region_x2_i
  ) : misaligned(
      addr_x_i[1:0], e1_size_i
  );
  assign y_mis = mis32(addr_y_i[1:0], region_y_i, y2_odd_i, region_y2_i);

  always_comb begin
    e1_fault_o = 1'b0;
    e1_cause_o = EXC_LOAD_ACCESS;
    e1_tval_o  = addr_x_i;
    if (e1_load_i || e1_store_i) begin
      if (x_mis) begin
        e1_fault_o = 1'b1;
        e1_cause_o = e1_store_i ? EXC_STORE_MISALIGNED : EXC_LOAD_MISALIGNED;
      end
    end else if (e1_dual_i) begin
      if (x_mis) begin
        e1_fault_o = 1'b1;
        e1_cause_o = EXC_LOAD_MISALIGNED;
      end else if (region_x_i != REGION_XDTCM) begin
        e1_fault_o = 1'b1;
        e1_cause_o = EXC_LOAD_ACCESS;
      end else if (y_mis) begin
        e1_fault_o = 1'b1;
        e1_cause_o = EXC_LOAD_MISALIGNED;
        e1_tval_o  = addr_y_i;
      end else if (region_y_i != REGION_YDTCM) begin
        e1_fault_o = 1'b1;
        e1_cause_o = EXC_LOAD_ACCESS;
        e1_tval_o  = addr_y_i;
      end
    end
  end

  assign e1_fault_y_o = e1_fault_o & e1_dual_i & ~x_mis & (region_x_i == REGION_XDTCM);

  // -----------------------------------------------------------------------------------------------
  // E2 priority (doc/pmp.rst): an E1 fault of the X address (misaligned, region), a PMP denial
  // of it (lower, then upper halfword), an E1 fault of the Y address, a PMP denial of it, the AXI
  // bus error of an allowed load or the unmapped core-local offset. The PMP terms are 0 for an
  // access they do not check.
  // -----------------------------------------------------------------------------------------------
  logic       e2_fault_x;  // E1 fault of the X or single address
  logic [5:0] acc_cause;  // access fault cause of the instruction

  assign e2_fault_x = e2_fault_i & ~e2_fault_y_i;
  assign acc_cause = e2_store_i ? EXC_STORE_ACCESS : EXC_LOAD_ACCESS;
  assign fault_o    = e2_valid_i & ~e2_pred_off_i &
                      (e2_fault_i | deny_xl_i | deny_xu_i | deny_yl_i | deny_yu_i | ax_err_i |
                       unmapped_i | ecc_x_i | ecc_y_i);

  always_comb begin
    if (e2_fault_x) begin
      cause_o = e2_cause_i;
      tval_o  = e2_tval_i;
    end else if (deny_xl_i || deny_xu_i) begin
      cause_o = acc_cause;
      tval_o  = e2_addr_x_i;
    end else if (e2_fault_i) begin
      cause_o = e2_cause_i;
      tval_o  = e2_tval_i;
    end else if (deny_yl_i || deny_yu_i) begin
      cause_o = EXC_LOAD_ACCESS;
      tval_o  = e2_addr_y_i;
    end else if (ecc_y_i && !ecc_x_i && !ax_err_i && !unmapped_i) begin
      // uncorrectable word of the Y half only
      cause_o = EXC_LOAD_ACCESS;
      tval_o  = e2_addr_y_i;
    end else begin
      // AXI bus error of an allowed load, unmapped core-local offset, uncorrectable word of X
      cause_o = acc_cause;
      tval_o  = e2_addr_x_i;
    end
  end

endmodule
