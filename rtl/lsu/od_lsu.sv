// od_lsu: load-store unit of slot 0: address generation (od_agu), faults (od_lsu_fault), the X/Y
// DTCM reads issued in E1 from the AGU addresses on one or both banks of each DTCM (od_lsu_dtcm;
// a 32-bit load at a halfword-aligned address reads its two words in one cycle), store-to-load
// forwarding over both words of each loaded half, halfword assembly and load alignment in E2,
// the store buffer (od_store_buffer) that stores enter at commit, the data-side ITCM and AXI
// loads (od_lsu_ext, BIU) and the core-local register port (od_lsu_periph, od_irq_ctrl).
// Latency: a DTCM load returns its data in E2 (load-to-use two cycles), one E2 cycle more when a
// modulo wrap puts its upper halfword in another word of the same bank; the dual X/Y load
// sustains one per cycle. A data-side ITCM load holds E2 until the cycle after its grant; an
// AXI load holds E2 until its response (L + 4 cycles for a slave latency L); AXI stores drain as
// posted writes. A core-local load holds E2 one cycle; a core-local store bypasses the buffer
// through a one-entry register presented after commit. Unmapped core-local offsets and PMP
// denials (both halfwords of each 32-bit DTCM load) are precise access faults in E2; a denied
// AXI or core-local load is never sent and a denied store is neither buffered nor sent.
// Handshakes: e1_hold_o and e2_hold_o depend on registered state only. Pointer updates and
// stores take effect with commit_i; killed and predicated-off instructions have no effect, and
// a killed access never reaches the BIU or the register port. The rvalid bits of the TCM
// responses are known from the LSU's own state (the sub-units' assertions read them): the
// waiver covers the port list.
/* verilator lint_off UNUSEDSIGNAL */
module od_lsu
  import od_pkg::*;
  import od_isa_pkg::*;
  import od_tcm_pkg::*;
#(
    parameter od_pkg::od_cfg_t Cfg             = od_pkg::OD_CFG_NPU_CONTROL,
    parameter type             lsu_req_t       = od_pkg::od_lsu_req_t,
    parameter type             agu_d_t         = od_dec_pkg::od_agu_d_t,
    parameter type             agu_fwd_t       = od_dec_pkg::od_agu_fwd_t,
    parameter type             lsu_rsp_t       = od_pkg::od_lsu_rsp_t,
    parameter type             csr_rd_req_t    = od_pkg::od_csr_rd_req_t,
    parameter type             csr_rd_rsp_t    = od_pkg::od_csr_rd_rsp_t,
    parameter type             csr_wr_t        = od_pkg::od_csr_wr_t,
    parameter type             dtcm_req_t      = od_tcm_pkg::od_dtcm_req_t,
    parameter type             dtcm_core_req_t = od_tcm_pkg::od_dtcm_core_req_t,
    parameter type             dtcm_core_rsp_t = od_tcm_pkg::od_dtcm_core_rsp_t,
    parameter type             itcm_req_t      = od_tcm_pkg::od_itcm_req_t,
    parameter type             itcm_rsp_t      = od_tcm_pkg::od_itcm_rsp_t,
    parameter type             biu_ld_req_t    = od_biu_pkg::od_biu_ld_req_t,
    parameter type             biu_ld_rsp_t    = od_biu_pkg::od_biu_ld_rsp_t,
    parameter type             biu_st_req_t    = od_biu_pkg::od_biu_st_req_t,
    parameter type             reg_req_t       = od_irq_pkg::od_reg_req_t,
    parameter type             reg_rsp_t       = od_irq_pkg::od_reg_rsp_t,
    parameter type             pmp_req_t       = od_pmp_pkg::od_pmp_data_req_t
) (
    // Clock and reset
    input  logic           clk_i,              // clock
    input  logic           rst_ni,             // asynchronous reset, active low
    // Pipeline control from od_core
    input  logic           e1_adv_i,           // E1 moves to E2
    input  logic           e2_adv_i,           // E2 moves to W
    input  logic           w_adv_i,            // W leaves (commit or trap)
    input  logic           kill_e1_i,          // discard E1
    input  logic           kill_e2_i,          // discard E2
    input  logic           commit_i,           // the slot-0 instruction in W commits
    input  logic           e1_pred_off_i,      // E1 instruction predicated off (late, registered)
    output logic           e1_hold_o,          // the LSU cannot take the E1 instruction
    output logic           e2_hold_o,          // the E2 access waits
    // D stage of the slot-0 record and the GPR forwarding sources (od_agu's D/E1 register)
    input  agu_d_t         agu_d_i,            // addressing fields, offset, operand A
    input  agu_fwd_t       agu_fwd_i,          // results entering E2 and W
    // Request (E1) and response (E2)
    input  lsu_req_t       req_i,              // slot-0 LSU instruction, forwarded operands
    output lsu_rsp_t       rsp_o,              // load data, fault, addresses, pointer updates
    // CSR bus
    input  csr_rd_req_t    csr_rd_req_i,       // read in E1
    output csr_rd_rsp_t    csr_rd_rsp_o,       // hit and data
    input  csr_wr_t        csr_wr_i,           // write at W
    // X DTCM
    output dtcm_core_req_t xdtcm_core_req_o,   // E1 load reads (one per bank), second reads
    input  logic           xdtcm_core_gnt_i,   // arbiter core grant (registered state)
    input  dtcm_core_rsp_t xdtcm_core_rsp_i,   // read data per bank in E2
    output dtcm_req_t      xdtcm_drain_req_o,  // store-buffer head
    input  logic           xdtcm_drain_gnt_i,  // drain accepted
    // Y DTCM
    output dtcm_core_req_t ydtcm_core_req_o,   // E1 load reads (one per bank), second reads
    input  logic           ydtcm_core_gnt_i,   // arbiter core grant (registered state)
    input  dtcm_core_rsp_t ydtcm_core_rsp_i,   // read data per bank in E2
    output dtcm_req_t      ydtcm_drain_req_o,  // store-buffer head
    input  logic           ydtcm_drain_gnt_i,  // drain accepted
    // ITCM data side
    output itcm_req_t      itcm_core_req_o,    // data-side load from E2 registers
    input  logic           itcm_core_gnt_i,    // accepted
    input  itcm_rsp_t      itcm_core_rsp_i,    // line the cycle after the grant
    output itcm_req_t      itcm_drain_req_o,   // store-buffer head
    input  logic           itcm_drain_gnt_i,   // drain accepted
    // Arbitration state
    output logic           sb_full_o,          // store buffer full (drain first at the banks)
    input  logic           tcm_force_i,        // forced slave slot this cycle (registered)
    // BIU data side (AXI space)
    output biu_ld_req_t    biu_ld_req_o,       // AXI load from E2 registers
    input  logic           biu_ld_gnt_i,       // the BIU takes the load
    input  biu_ld_rsp_t    biu_ld_rsp_i,       // load beat or bus error
    input  logic           biu_ld_overlap_i,   // a write in flight overlaps biu_ld_req_o
    output biu_st_req_t    biu_st_req_o,       // store-buffer head for AXI space
    input  logic           biu_st_gnt_i,       // the BIU takes the store (posted)
    input  logic           biu_wr_idle_i,      // no AXI write in flight (registered)
    // Core-local register port (od_irq_ctrl)
    output reg_req_t       periph_req_o,       // registered load or store request
    input  reg_rsp_t       periph_rsp_i,       // response the cycle after the request
    // PMP data check of the E2 accesses (od_pmp data ports, combinational)
    output pmp_req_t       pmp_x_req_o,        // X or single access (lower halfword)
    output pmp_req_t       pmp_y_req_o,        // Y access of the dual load (lower halfword)
    output pmp_req_t       pmp_xu_req_o,       // upper halfword of a 32-bit DTCM load
    output pmp_req_t       pmp_yu_req_o,       // upper halfword of the Y half
    input  logic           pmp_x_allow_i,      // the X or single access may be performed
    input  logic           pmp_y_allow_i,      // the Y access may be performed
    input  logic           pmp_xu_allow_i,     // the X upper halfword may be read
    input  logic           pmp_yu_allow_i      // the Y upper halfword may be read
);
  /* verilator lint_on UNUSEDSIGNAL */


  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_lsu: illegal configuration");
  end

  localparam int unsigned SbN = Cfg.sb_entries;
  localparam int unsigned SbCntW = $clog2(SbN + 1);
  localparam int unsigned HiW = XLEN - TCM_AW;  // address bits above a TCM offset
  localparam logic [1:0] SizeHalf = 2'd1;
  localparam logic [1:0] SizeWord = 2'd2;

  // Store-buffer lookup ports (od_lsu_data): the lower and upper word of the X or single access
  // and of the Y half of the dual load; the AXI overlap reads the lower X word's port
  localparam int unsigned NumLkup = 4;
  localparam int unsigned LK_XL = 0;

  function automatic logic is_dtcm(od_region_e r);
    return (r == REGION_XDTCM) || (r == REGION_YDTCM);
  endfunction

  // Byte enables and lane-replicated data of a store
  function automatic logic [3:0] store_be(logic [1:0] size, logic [1:0] off);
    case (size)
      2'd0:    return 4'b0001 << off;
      2'd1:    return 4'b0011 << off;
      default: return 4'b1111;
    endcase
  endfunction

  function automatic word_t store_data(logic [1:0] size, word_t d);
    case (size)
      2'd0:    return {4{d[7:0]}};
      2'd1:    return {2{d[15:0]}};
      default: return d;
    endcase
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Stage state
  // -----------------------------------------------------------------------------------------------
  typedef struct packed {
    logic       load;        // LOAD or DUAL
    logic       dual;
    logic       store;
    logic       arrd;
    logic [1:0] size;
    logic       uns;
    logic       ld32;        // 32-bit load (the X or single access; the Y half always is one)
    word_t      addr_x;      // access address (X half or single)
    word_t      addr_x2;     // its upper-halfword address (a 32-bit DTCM load), else addr_x | 2
    word_t      addr_y;      // Y half of the dual load
    word_t      addr_y2;     // its upper-halfword address
    od_region_e region_x;
    logic       sec_xd;      // the X DTCM upper word needs a second read
    logic       sec_yd;      // the Y DTCM upper word needs a second read
    logic       fault;
    logic       fault_y;     // the E1 fault is on the Y address of the dual load
    logic [5:0] cause;
    word_t      tval;
    logic       pred_off;
    logic [3:0] be;          // store byte enables
    word_t      wdata;       // store data in its lanes
    word_t      arrd_value;
  } e2_t;

  typedef struct packed {
    logic           st;       // a buffered store that commits with commit_i (not predicated off,
                              // no fault, not core-local)
    logic           pst;      // a core-local store that commits with commit_i
    od_sb_entry_t   entry;
    logic           ext;      // the store is to AXI space
    logic [HiW-1:0] addr_hi;  // its address bits above the offset
  } w_t;

  logic e2_valid_q;
  e2_t  e2_q;
  logic e2_first_q;  // first cycle of the E2 instruction
  logic e2_done_q;  // load result captured (od_lsu_data holds it)
  logic w_valid_q;
  w_t   w_q;

  // -----------------------------------------------------------------------------------------------
  // E1 decode (E1 pipeline register of od_core: early)
  // -----------------------------------------------------------------------------------------------
  logic e1_load;
  logic e1_store;
  logic e1_dual;
  logic e1_fence;
  logic e1_arrd;
  logic e1_ldlike;  // reads a DTCM in E1
  logic e1_ld32;  // 32-bit load (LW, FLW, AR word load, dual load)

  assign e1_load   = req_i.valid & (req_i.op == LSU_LOAD);
  assign e1_store  = req_i.valid & (req_i.op == LSU_STORE);
  assign e1_dual   = req_i.valid & (req_i.op == LSU_DUAL);
  assign e1_fence  = req_i.valid & (req_i.op == LSU_FENCE);
  assign e1_arrd   = req_i.valid & (req_i.op == LSU_ARRD);
  assign e1_ldlike = e1_load | e1_dual;
  assign e1_ld32   = e1_dual | (e1_load & (req_i.size == SizeWord));

  // -----------------------------------------------------------------------------------------------
  // Store buffer
  // -----------------------------------------------------------------------------------------------
  logic                             sb_push;
  logic      [ SbCntW-1:0]          sb_count;
  logic                             sb_full;
  logic                             sb_empty;
  od_tcm_e   [NumLkup-1:0]          lkup_tcm;
  tcm_addr_t [NumLkup-1:0]          lkup_addr;
  logic      [NumLkup-1:0][    3:0] lkup_be;
  word_t     [NumLkup-1:0]          lkup_data;
  logic      [NumLkup-1:0]          lkup_ext;
  logic      [NumLkup-1:0][HiW-1:0] lkup_addr_hi;

  assign sb_push = commit_i & w_valid_q & w_q.st;

  od_store_buffer #(
      .Cfg         (Cfg),
      .itcm_req_t  (itcm_req_t),
      .dtcm_req_t  (dtcm_req_t),
      .biu_st_req_t(biu_st_req_t),
      .NumLkup     (NumLkup)
  ) u_sb (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .push_i           (sb_push),
      .push_entry_i     (w_q.entry),
      .push_ext_i       (w_q.ext),
      .push_addr_hi_i   (w_q.addr_hi),
      .count_o          (sb_count),
      .full_o           (sb_full),
      .empty_o          (sb_empty),
      .lkup_tcm_i       (lkup_tcm),
      .lkup_addr_i      (lkup_addr),
      .lkup_ext_i       (lkup_ext),
      .lkup_addr_hi_i   (lkup_addr_hi),
      .lkup_be_o        (lkup_be),
      .lkup_data_o      (lkup_data),
      .itcm_drain_req_o (itcm_drain_req_o),
      .itcm_drain_gnt_i (itcm_drain_gnt_i),
      .xdtcm_drain_req_o(xdtcm_drain_req_o),
      .xdtcm_drain_gnt_i(xdtcm_drain_gnt_i),
      .ydtcm_drain_req_o(ydtcm_drain_req_o),
      .ydtcm_drain_gnt_i(ydtcm_drain_gnt_i),
      .axi_drain_req_o  (biu_st_req_o),
      .axi_drain_gnt_i  (biu_st_gnt_i)
  );

  assign sb_full_o = sb_full;

  // -----------------------------------------------------------------------------------------------
  // Stalls: registered state only
  // -----------------------------------------------------------------------------------------------
  logic            e2_st;  // committing buffered store in E2
  logic            w_st;  // committing buffered store in W
  logic            e2_pst;  // committing core-local store in E2
  logic            w_pst;  // committing core-local store in W
  logic            preg_valid;  // a committed core-local store waits in the store register
  logic [SbCntW:0] sb_claimed;  // entries held or claimed by older stores
  logic            sb_short;  // no entry left for a store in E1 at its commit

  // The count of stores that will need an entry includes a store the PMP denies in E2: the
  // hold stays a function of registers, and the denied store traps at W (at most one cycle of
  // hold that the trap's flush makes moot).
  assign e2_st = e2_valid_q & e2_q.store & ~e2_q.pred_off & ~e2_q.fault &
                 (e2_q.region_x != REGION_PERIPH);
  assign w_st = w_valid_q & w_q.st;
  assign w_pst = w_valid_q & w_q.pst;
  assign sb_claimed = {1'b0, sb_count} + (SbCntW + 1)'(e2_st) + (SbCntW + 1)'(w_st);
  assign sb_short = (sb_claimed >= (SbCntW + 1)'(SbN));

  // Loads yield the cycle to a forced slave slot and to the drain of a full buffer; a store waits
  // for its entry; FENCE waits for the buffer to drain (older stores are all in it), for every
  // AXI write to be answered and for older core-local stores to be presented.
  assign e1_hold_o = (e1_ldlike & (tcm_force_i | sb_full)) | (e1_store & sb_short) |
                     (e1_fence & (~sb_empty | e2_st | w_st | ~biu_wr_idle_i |
                                  e2_pst | w_pst | preg_valid));

  // -----------------------------------------------------------------------------------------------
  // Address generation
  // -----------------------------------------------------------------------------------------------
  word_t            addr_x;
  word_t            addr_x2;
  word_t            addr_y;
  word_t            addr_y2;
  od_region_e       region_x;
  od_region_e       region_x2;
  od_region_e       region_y;
  od_region_e       region_y2;
  word_t            arrd_value;
  logic             e1_fault;
  logic             e1_fault_y;  // the fault is on the Y address
  logic       [5:0] e1_cause;
  word_t            e1_tval;
  logic       [1:0] e2_ar_we;
  ar_idx_t    [1:0] e2_ar_idx;
  word_t      [1:0] e2_ar_wdata;
  logic             e2_arwr_we;
  logic       [1:0] e2_arwr_sel;

  od_agu #(
      .Cfg         (Cfg),
      .lsu_req_t   (lsu_req_t),
      .agu_d_t     (agu_d_t),
      .agu_fwd_t   (agu_fwd_t),
      .csr_rd_req_t(csr_rd_req_t),
      .csr_rd_rsp_t(csr_rd_rsp_t),
      .csr_wr_t    (csr_wr_t)
  ) u_agu (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .e1_adv_i     (e1_adv_i),
      .e2_adv_i     (e2_adv_i),
      .w_adv_i      (w_adv_i),
      .kill_e1_i    (kill_e1_i),
      .kill_e2_i    (kill_e2_i),
      .commit_i     (commit_i),
      .d_i          (agu_d_i),
      .fwd_i        (agu_fwd_i),
      .req_i        (req_i),
      .e1_pred_off_i(e1_pred_off_i),
      .e1_fault_i   (e1_fault),
      .addr_x_o     (addr_x),
      .region_x_o   (region_x),
      .addr_x2_o    (addr_x2),
      .region_x2_o  (region_x2),
      .addr_y_o     (addr_y),
      .region_y_o   (region_y),
      .addr_y2_o    (addr_y2),
      .region_y2_o  (region_y2),
      .rd_value_o   (arrd_value),
      .e2_ar_we_o   (e2_ar_we),
      .e2_ar_idx_o  (e2_ar_idx),
      .e2_ar_wdata_o(e2_ar_wdata),
      .e2_arwr_we_o (e2_arwr_we),
      .e2_arwr_sel_o(e2_arwr_sel),
      .csr_rd_req_i (csr_rd_req_i),
      .csr_rd_rsp_o (csr_rd_rsp_o),
      .csr_wr_i     (csr_wr_i)
  );

  // -----------------------------------------------------------------------------------------------
  // Faults: E1 checks into the E2 register, E2 priority into the response
  // -----------------------------------------------------------------------------------------------
  logic        pmp_deny_x;  // the PMP denies the X or single address
  logic        pmp_deny_xu;  // ... its upper halfword
  logic        pmp_deny_y;  // the PMP denies the Y address
  logic        pmp_deny_yu;  // ... its upper halfword
  logic        ax_err;  // the E2 load takes a load access fault from the bus
  logic        e2_unmapped;  // unmapped core-local offset
  logic        ecc_x;  // an uncorrectable TCM word of the X or single load (doc/tcm.rst, ECC)
  logic        ecc_y;  // ... of the Y half of the dual load
  logic        rsp_fault;
  logic  [5:0] rsp_cause;
  word_t       rsp_tval;

  od_lsu_fault #(
      .Cfg(Cfg)
  ) u_fault (
      .e1_load_i    (e1_load),
      .e1_store_i   (e1_store),
      .e1_dual_i    (e1_dual),
      .e1_size_i    (req_i.size),
      .addr_x_i     (addr_x),
      .region_x_i   (region_x),
      .x2_odd_i     (addr_x2[0]),
      .region_x2_i  (region_x2),
      .addr_y_i     (addr_y),
      .region_y_i   (region_y),
      .y2_odd_i     (addr_y2[0]),
      .region_y2_i  (region_y2),
      .e1_fault_o   (e1_fault),
      .e1_fault_y_o (e1_fault_y),
      .e1_cause_o   (e1_cause),
      .e1_tval_o    (e1_tval),
      .e2_valid_i   (e2_valid_q),
      .e2_pred_off_i(e2_q.pred_off),
      .e2_store_i   (e2_q.store),
      .e2_fault_i   (e2_q.fault),
      .e2_fault_y_i (e2_q.fault_y),
      .e2_cause_i   (e2_q.cause),
      .e2_tval_i    (e2_q.tval),
      .e2_addr_x_i  (e2_q.addr_x),
      .e2_addr_y_i  (e2_q.addr_y),
      .deny_xl_i    (pmp_deny_x),
      .deny_xu_i    (pmp_deny_xu),
      .deny_yl_i    (pmp_deny_y),
      .deny_yu_i    (pmp_deny_yu),
      .ax_err_i     (ax_err),
      .unmapped_i   (e2_unmapped),
      .ecc_x_i      (ecc_x),
      .ecc_y_i      (ecc_y),
      .fault_o      (rsp_fault),
      .cause_o      (rsp_cause),
      .tval_o       (rsp_tval)
  );

  // -----------------------------------------------------------------------------------------------
  // E1 DTCM reads, straight from the AGU addresses (speculative: nothing changes state). A 32-bit
  // load reads its lower word at the bank of addr and its upper word at the bank of the upper-
  // halfword address in the same cycle; a wrap into the same bank takes a second read in E2.
  // -----------------------------------------------------------------------------------------------
  logic  issue_ok;  // no stall of the LSU's own keeps E1 from advancing
  logic  x_rd;
  logic  y_rd;
  logic  y_hit;  // the Y DTCM holds the access (the dual load's Y half or a single access)
  word_t y_lo;  // Y DTCM access address
  word_t y_hi;  // ... and its upper-halfword address
  logic  x_sec;  // the X DTCM upper word needs a second read
  logic  y_sec;  // the Y DTCM upper word needs a second read

  // The core grants are registered-state signals of the arbiters; with the holds above they are
  // always set when a read is issued (asserted in od_lsu_dtcm).
  assign issue_ok = ~e1_hold_o & ~e2_hold_o;
  assign y_hit    = e1_dual ? (region_y == REGION_YDTCM) : (e1_load & (region_x == REGION_YDTCM));
  assign x_rd     = issue_ok & xdtcm_core_gnt_i & e1_ldlike & (region_x == REGION_XDTCM);
  assign y_rd     = issue_ok & ydtcm_core_gnt_i & y_hit;
  assign y_lo     = e1_dual ? addr_y : addr_x;
  assign y_hi     = e1_dual ? addr_y2 : addr_x2;

  // -----------------------------------------------------------------------------------------------
  // E2 register
  // -----------------------------------------------------------------------------------------------
  logic e2_load;  // E2 takes the E1 instruction
  logic e2_clr;  // E2 becomes empty
  e2_t  e2_d;

  assign e2_load = e1_adv_i & ~kill_e1_i;
  assign e2_clr  = ~e2_load & (e2_adv_i | kill_e2_i);

  // The upper-halfword address kept with E2 is the AGU's for a 32-bit DTCM load, else the other
  // halfword of the access word (the same word: forwarding and data use it without a test)
  always_comb begin
    e2_d.load = e1_ldlike;
    e2_d.dual = e1_dual;
    e2_d.store = e1_store;
    e2_d.arrd = e1_arrd;
    e2_d.size = e1_dual ? SizeWord : req_i.size;
    e2_d.uns = req_i.uns;
    e2_d.ld32 = e1_ld32;
    e2_d.addr_x = addr_x;
    e2_d.addr_x2 = (e1_ld32 && is_dtcm(region_x)) ? addr_x2 : {addr_x[XLEN-1:2], 1'b1, addr_x[0]};
    e2_d.addr_y = addr_y;
    e2_d.addr_y2 = addr_y2;
    e2_d.region_x = region_x;
    e2_d.sec_xd = x_sec & e1_ldlike & (region_x == REGION_XDTCM);
    e2_d.sec_yd = y_sec & y_hit;
    e2_d.fault = e1_fault;
    e2_d.fault_y = e1_fault_y;
    e2_d.cause = e1_cause;
    e2_d.tval = e1_tval;
    e2_d.pred_off = e1_pred_off_i;
    e2_d.be = store_be(req_i.size, addr_x[1:0]);
    e2_d.wdata = store_data(req_i.size, req_i.wdata);
    e2_d.arrd_value = arrd_value;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e2_valid_q <= 1'b0;
      e2_first_q <= 1'b0;
    end else begin
      if (e2_load) begin
        e2_valid_q <= req_i.valid;
      end else if (e2_clr) begin
        e2_valid_q <= 1'b0;
      end
      e2_first_q <= e2_load & req_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (e2_load) begin
      e2_q <= e2_d;
    end
  end

  logic e2_chg;  // E2 takes another instruction or empties
  logic e2_mem;  // E2 holds a load or store that is performed unless it faults in E2

  assign e2_chg = e2_load | e2_clr;
  assign e2_mem = e2_valid_q & (e2_q.load | e2_q.store) & ~e2_q.pred_off & ~e2_q.fault;

  // -----------------------------------------------------------------------------------------------
  // DTCM request and response path
  // -----------------------------------------------------------------------------------------------
  logic      e2_sec_xd;  // the E2 load takes the X DTCM second read
  logic      e2_sec_yd;  // ... the Y DTCM second read
  logic      e2_sec;  // the E2 load takes a second read
  logic      sec_wait;
  logic      sec_data;
  word_t     xd_lo;  // X DTCM lower and upper words of this cycle
  word_t     xd_hi;
  word_t     yd_lo;  // Y DTCM lower and upper words
  word_t     yd_hi;
  tcm_addr_t e2_y_lo;  // Y DTCM offsets of the E2 load
  tcm_addr_t e2_y_hi;

  assign e2_sec_xd = e2_mem & e2_q.load & e2_q.sec_xd;
  assign e2_sec_yd = e2_mem & e2_q.load & e2_q.sec_yd;
  assign e2_sec    = e2_sec_xd | e2_sec_yd;
  assign e2_y_lo   = tcm_off(Cfg, e2_q.dual ? e2_q.addr_y : e2_q.addr_x, TCM_YDTCM);
  assign e2_y_hi   = tcm_off(Cfg, e2_q.dual ? e2_q.addr_y2 : e2_q.addr_x2, TCM_YDTCM);

  od_lsu_dtcm #(
      .Cfg            (Cfg),
      .dtcm_core_req_t(dtcm_core_req_t),
      .dtcm_core_rsp_t(dtcm_core_rsp_t)
  ) u_dtcm (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .x_rd_i          (x_rd),
      .y_rd_i          (y_rd),
      .x_ld32_i        (e1_ld32),
      .y_ld32_i        (e1_ld32),
      .x_lo_i          (tcm_off(Cfg, addr_x, TCM_XDTCM)),
      .x_hi_i          (tcm_off(Cfg, addr_x2, TCM_XDTCM)),
      .y_lo_i          (tcm_off(Cfg, y_lo, TCM_YDTCM)),
      .y_hi_i          (tcm_off(Cfg, y_hi, TCM_YDTCM)),
      .x_sec_o         (x_sec),
      .y_sec_o         (y_sec),
      .e2_sec_x_i      (e2_sec_xd),
      .e2_sec_y_i      (e2_sec_yd),
      .e2_chg_i        (e2_chg),
      .e2_x_lo_i       (tcm_off(Cfg, e2_q.addr_x, TCM_XDTCM)),
      .e2_x_hi_i       (tcm_off(Cfg, e2_q.addr_x2, TCM_XDTCM)),
      .e2_y_lo_i       (e2_y_lo),
      .e2_y_hi_i       (e2_y_hi),
      .sec_wait_o      (sec_wait),
      .sec_data_o      (sec_data),
      .x_lo_o          (xd_lo),
      .x_hi_o          (xd_hi),
      .y_lo_o          (yd_lo),
      .y_hi_o          (yd_hi),
      .xdtcm_core_req_o(xdtcm_core_req_o),
      .xdtcm_core_gnt_i(xdtcm_core_gnt_i),
      .xdtcm_core_rsp_i(xdtcm_core_rsp_i),
      .ydtcm_core_req_o(ydtcm_core_req_o),
      .ydtcm_core_gnt_i(ydtcm_core_gnt_i),
      .ydtcm_core_rsp_i(ydtcm_core_rsp_i)
  );

  // -----------------------------------------------------------------------------------------------
  // PMP check of the E2 accesses (doc/pmp.rst). The requests are E2 registers, so the region
  // compare runs beside the E2 data path and adds nothing to the AGU or E1. Every record that
  // reads or writes memory is checked: the X or single address unless an E1 fault of that
  // address comes first, the Y address of the dual load unless an E1 fault comes first. A 32-bit
  // DTCM load is checked as its two halfwords (each in the 4-byte grain that holds it).
  // Predicated-off accesses are not performed and not checked. The ITCM data-side read is still
  // requested (no side effect; the request stays a function of registers, as the fetch grant
  // requires); a denied AXI load is never requested (od_lsu_ext).
  // -----------------------------------------------------------------------------------------------
  logic e2_acc;  // E2 holds a memory access (performed unless it faults)
  logic e2_x_ok;  // no E1 fault of the X or single address
  logic pmp_deny_q;  // pmp_deny_x registered inside E2 (ends the hold of a denied AXI load)

  assign e2_acc  = e2_valid_q & (e2_q.load | e2_q.store) & ~e2_q.pred_off;
  assign e2_x_ok = ~(e2_q.fault & ~e2_q.fault_y);

  always_comb begin
    pmp_x_req_o        = '0;
    pmp_x_req_o.valid  = e2_acc & e2_x_ok;
    pmp_x_req_o.addr   = e2_q.addr_x;
    pmp_x_req_o.size   = (e2_q.ld32 && e2_q.addr_x[1]) ? SizeHalf : e2_q.size;
    pmp_x_req_o.store  = e2_q.store;
    pmp_xu_req_o       = '0;
    pmp_xu_req_o.valid = e2_acc & e2_x_ok & e2_q.load & e2_q.ld32 & is_dtcm(e2_q.region_x);
    pmp_xu_req_o.addr  = e2_q.addr_x2;
    pmp_xu_req_o.size  = SizeHalf;
    pmp_xu_req_o.store = 1'b0;
    pmp_y_req_o        = '0;
    pmp_y_req_o.valid  = e2_acc & e2_q.dual & ~e2_q.fault;
    pmp_y_req_o.addr   = e2_q.addr_y;
    pmp_y_req_o.size   = e2_q.addr_y[1] ? SizeHalf : SizeWord;
    pmp_y_req_o.store  = 1'b0;
    pmp_yu_req_o       = '0;
    pmp_yu_req_o.valid = e2_acc & e2_q.dual & ~e2_q.fault;
    pmp_yu_req_o.addr  = e2_q.addr_y2;
    pmp_yu_req_o.size  = SizeHalf;
    pmp_yu_req_o.store = 1'b0;
  end

  assign pmp_deny_x  = ~pmp_x_allow_i;
  assign pmp_deny_xu = ~pmp_xu_allow_i;
  assign pmp_deny_y  = ~pmp_y_allow_i;
  assign pmp_deny_yu = ~pmp_yu_allow_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pmp_deny_q <= 1'b0;
    end else if (e2_chg) begin
      pmp_deny_q <= 1'b0;
    end else begin
      pmp_deny_q <= pmp_deny_x;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Data-side ITCM and AXI loads (od_lsu_ext)
  // -----------------------------------------------------------------------------------------------
  logic        e2_itcm;  // E2 holds an ITCM load that accesses memory
  logic        e2_axi;  // E2 holds an AXI load that accesses memory
  logic        itcm_wait;
  logic        itcm_gnt;
  logic        ax_wait;
  logic        ax_rsp;  // the response is on biu_ld_rsp_i
  logic        ax_err_now;  // ... and it is an error
  word_t       itcm_word;
  word_t       axi_word;
  logic  [3:0] ax_be;  // bytes of the loaded word
  logic        ax_w_hit;  // the committing store in W writes one of them
  logic        ax_overlap;  // an older AXI store writes one of them

  assign e2_itcm = e2_mem & e2_q.load & ~e2_q.dual & (e2_q.region_x == REGION_ITCM);
  assign e2_axi = e2_mem & e2_q.load & ~e2_q.dual & (e2_q.region_x == REGION_AXI);
  assign ax_be = store_be(e2_q.size, e2_q.addr_x[1:0]);
  assign ax_w_hit   = w_st & w_q.ext & (w_q.addr_hi == e2_q.addr_x[XLEN-1:TCM_AW]) &
                      (w_q.entry.addr[TCM_AW-1:2] == e2_q.addr_x[TCM_AW-1:2]) &
                      ((w_q.entry.be & ax_be) != '0);
  assign ax_overlap = ax_w_hit | ((lkup_be[LK_XL] & ax_be) != '0) | biu_ld_overlap_i;

  od_lsu_ext #(
      .Cfg         (Cfg),
      .itcm_req_t  (itcm_req_t),
      .itcm_rsp_t  (itcm_rsp_t),
      .biu_ld_req_t(biu_ld_req_t),
      .biu_ld_rsp_t(biu_ld_rsp_t)
  ) u_ext (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .e2_itcm_i      (e2_itcm),
      .e2_axi_i       (e2_axi),
      .e2_addr_i      (e2_q.addr_x),
      .e2_size_i      (e2_q.size),
      .e2_done_i      (e2_done_q),
      .e2_chg_i       (e2_chg),
      .kill_e2_i      (kill_e2_i),
      .ax_overlap_i   (ax_overlap),
      .deny_i         (pmp_deny_x),
      .deny_q_i       (pmp_deny_q),
      .itcm_wait_o    (itcm_wait),
      .itcm_gnt_o     (itcm_gnt),
      .ax_wait_o      (ax_wait),
      .ax_rsp_o       (ax_rsp),
      .ax_err_o       (ax_err_now),
      .itcm_word_o    (itcm_word),
      .axi_word_o     (axi_word),
      .itcm_core_req_o(itcm_core_req_o),
      .itcm_core_gnt_i(itcm_core_gnt_i),
      .itcm_core_rsp_i(itcm_core_rsp_i),
      .biu_ld_req_o   (biu_ld_req_o),
      .biu_ld_gnt_i   (biu_ld_gnt_i),
      .biu_ld_rsp_i   (biu_ld_rsp_i)
  );

  // -----------------------------------------------------------------------------------------------
  // Core-local accesses through the register port (od_irq_ctrl, u_periph): one request per
  // cycle, always accepted, response in the next cycle. Every request comes from LSU registers.
  // -----------------------------------------------------------------------------------------------
  // Offset decode of the E2 address register: the same function as the controller's decode, so
  // an unmapped offset is a precise access fault. It reads E2 flops only and feeds the fault and
  // the store's commit state, not the E2 hold nor the port request (an unmapped load reads,
  // without side effects, and gets err, which is not used: the fault is already decided; it
  // takes the same hold cycle as a mapped load).
  logic e2_periph;  // E2 holds a core-local load or store
  logic e2_pl;  // E2 holds a core-local load (mapped or not)
  logic pl_rsp;  // the load's response is on periph_rsp_i
  logic pl_wait;  // E2 waits for the response

  assign e2_periph   = e2_mem & ~e2_q.dual & (e2_q.region_x == REGION_PERIPH);
  assign e2_unmapped = e2_periph & ~od_irq_pkg::irq_reg_mapped(Cfg, e2_q.addr_x);
  assign e2_pl       = e2_periph & e2_q.load;
  assign e2_pst      = e2_periph & e2_q.store & ~e2_unmapped;

  // Core-local stores bypass the store buffer: u_periph's store register presents a committed
  // store in the next cycle, ahead of an E2 load, which issues only when no older core-local
  // store is in W or in the register, and never in a cycle with kill_e2_i.
  od_lsu_periph #(
      .reg_req_t(reg_req_t)
  ) u_periph (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .e2_pl_i  (e2_pl),
      .deny_i   (pmp_deny_x),
      .e2_done_i(e2_done_q),
      .e2_chg_i (e2_chg),
      .kill_e2_i(kill_e2_i),
      .e2_addr_i(e2_q.addr_x),
      .pl_wait_o(pl_wait),
      .pl_rsp_o (pl_rsp),
      .w_pst_i  (w_pst),
      .commit_i (commit_i),
      .w_addr_i ({w_q.addr_hi, w_q.entry.addr}),
      .w_be_i   (w_q.entry.be),
      .w_wdata_i(w_q.entry.data),
      .busy_o   (preg_valid),
      .req_o    (periph_req_o)
  );

  // E2 waits for a DTCM second read, a data-side ITCM read, an AXI response or a core-local
  // response
  assign e2_hold_o = sec_wait | itcm_wait | ax_wait | pl_wait;

  // -----------------------------------------------------------------------------------------------
  // E2 load data: RAM words, forwarding from the W store (youngest) and the buffer, byte merge of
  // each word, halfword assembly of 32-bit loads, alignment and extension of the others
  // -----------------------------------------------------------------------------------------------
  logic  data_now;  // the load's read data is on the ports
  logic  sec_for_x;  // the X or single result takes its upper halfword from the second read
  word_t rdata_x;
  word_t rdata_y;

  assign data_now = e2_valid_q & e2_q.load & ~e2_done_q &
                    (e2_itcm ? itcm_gnt : (e2_axi ? ax_rsp : (e2_pl ? pl_rsp :
                                                              (e2_sec ? sec_data : e2_first_q))));
  // A single access to the Y DTCM uses the Y DTCM second read for its X result
  assign sec_for_x = (e2_q.region_x == REGION_XDTCM) ? e2_sec_xd : (~e2_q.dual & e2_sec_yd);

  od_lsu_data #(
      .Cfg(Cfg)
  ) u_data (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .region_i      (e2_q.region_x),
      .dual_i        (e2_q.dual),
      .ld32_i        (e2_q.ld32),
      .size_i        (e2_q.size),
      .uns_i         (e2_q.uns),
      .addr_x_i      (e2_q.addr_x),
      .addr_x2_i     (e2_q.addr_x2),
      .addr_y_i      (e2_q.addr_y),
      .addr_y2_i     (e2_q.addr_y2),
      .first_i       (e2_first_q),
      .sec_i         (e2_sec),
      .sec_x_i       (sec_for_x),
      .sec_y_i       (e2_sec_yd),
      .capture_i     (data_now & ~e2_adv_i),
      .done_i        (e2_done_q),
      .xd_lo_i       (xd_lo),
      .xd_hi_i       (xd_hi),
      .yd_lo_i       (yd_lo),
      .yd_hi_i       (yd_hi),
      .itcm_word_i   (itcm_word),
      .axi_word_i    (axi_word),
      .periph_word_i (periph_rsp_i.rdata),
      .w_st_i        (w_st),
      .w_ext_i       (w_q.ext),
      .w_entry_i     (w_q.entry),
      .lkup_tcm_o    (lkup_tcm),
      .lkup_addr_o   (lkup_addr),
      .lkup_ext_o    (lkup_ext),
      .lkup_addr_hi_o(lkup_addr_hi),
      .lkup_be_i     (lkup_be),
      .lkup_data_i   (lkup_data),
      .rdata_x_o     (rdata_x),
      .rdata_y_o     (rdata_y)
  );

  // Uncorrectable ECC words of the E2 load. The core ports carry err only for the banks the
  // core read in the previous cycle, which in the E2 load's first cycle and in its second-read
  // data cycle are its own reads; a single Y DTCM load takes the Y port for its X result. The
  // error of a first read is kept until E2 changes (a load in a modulo wrap reads again).
  logic x_port_err;  // an uncorrectable word on the X DTCM core port
  logic y_port_err;
  logic e2_dtcm_rd;  // the E2 load's DTCM read data is on the ports
  logic ecc_x_now;
  logic ecc_y_now;
  logic ecc_x_q;
  logic ecc_y_q;

  assign x_port_err = xdtcm_core_rsp_i[0].err[0] | xdtcm_core_rsp_i[1].err[0];
  assign y_port_err = ydtcm_core_rsp_i[0].err[0] | ydtcm_core_rsp_i[1].err[0];
  assign e2_dtcm_rd = e2_mem & e2_q.load & (e2_first_q | sec_data);
  assign ecc_x_now = (e2_dtcm_rd & ((e2_q.region_x == REGION_XDTCM) ? x_port_err :
                                    (~e2_q.dual & (e2_q.region_x == REGION_YDTCM) & y_port_err))) |
      (e2_itcm & itcm_gnt & ~e2_done_q & itcm_core_rsp_i.err[e2_q.addr_x[2]]);
  assign ecc_y_now = e2_dtcm_rd & e2_q.dual & y_port_err;
  assign ecc_x = ecc_x_now | ecc_x_q;
  assign ecc_y = ecc_y_now | ecc_y_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_x_q <= 1'b0;
      ecc_y_q <= 1'b0;
    end else if (e2_chg) begin
      ecc_x_q <= 1'b0;
      ecc_y_q <= 1'b0;
    end else begin
      ecc_x_q <= ecc_x;
      ecc_y_q <= ecc_y;
    end
  end

  // An AXI bus error is captured with the load's result.
  logic hold_err_q;

  assign ax_err = e2_axi & (e2_done_q ? hold_err_q : ax_err_now);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e2_done_q <= 1'b0;
    end else if (e2_chg) begin
      e2_done_q <= 1'b0;
    end else if (data_now && !e2_adv_i) begin
      e2_done_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (data_now && !e2_adv_i) begin
      hold_err_q <= ax_err_now;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // E2 response
  // -----------------------------------------------------------------------------------------------
  always_comb begin
    rsp_o.valid    = e2_valid_q;
    rsp_o.rdata    = e2_q.arrd ? e2_q.arrd_value : rdata_x;
    rsp_o.rdata_y  = rdata_y;
    rsp_o.fault    = rsp_fault;
    rsp_o.cause    = rsp_cause;
    rsp_o.tval     = rsp_tval;
    rsp_o.addr     = e2_q.addr_x;
    rsp_o.addr_y   = e2_q.addr_y;
    rsp_o.ar_we    = e2_ar_we;
    rsp_o.ar_idx   = e2_ar_idx;
    rsp_o.ar_wdata = e2_ar_wdata;
    rsp_o.arwr_we  = e2_arwr_we;
    rsp_o.arwr_sel = e2_arwr_sel;
  end

  // -----------------------------------------------------------------------------------------------
  // W register: the store that enters the buffer at commit
  // -----------------------------------------------------------------------------------------------
  logic w_load;  // W takes the E2 instruction
  logic w_clr;  // W becomes empty
  w_t   w_d;

  assign w_load = e2_adv_i & ~kill_e2_i;
  assign w_clr  = ~w_load & w_adv_i;

  always_comb begin
    w_d.st         = e2_st & ~pmp_deny_x;  // a denied store never enters the buffer
    w_d.pst        = e2_pst & ~pmp_deny_x;  // nor the core-local store register
    w_d.entry.tcm  = region_tcm(e2_q.region_x);
    w_d.entry.addr = sb_off(Cfg, {e2_q.addr_x[XLEN-1:2], 2'b00}, e2_q.region_x);
    w_d.entry.be   = e2_q.be;
    w_d.entry.data = e2_q.wdata;
    w_d.ext        = (e2_q.region_x == REGION_AXI);
    w_d.addr_hi    = e2_q.addr_x[XLEN-1:TCM_AW];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
    end else if (w_load) begin
      w_valid_q <= e2_valid_q;
    end else if (w_clr) begin
      w_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_load) begin
      w_q <= w_d;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // E1 advances only when the LSU does not hold it.
  a_adv_no_hold :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    e1_adv_i && req_i.valid |-> !e1_hold_o && !e2_hold_o
  )
  else $error("od_lsu: E1 advanced while held");

  // A DTCM read is never refused (the LSU holds its loads in forced and full cycles).
  a_x_gnt :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    issue_ok && e1_ldlike |-> xdtcm_core_gnt_i && ydtcm_core_gnt_i
  )
  else $error("od_lsu: DTCM read refused");

  // A DTCM load without a second read finds all its words in its first E2 cycle.
  a_x_data :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    e2_valid_q && e2_first_q && e2_q.load && (e2_q.region_x == REGION_XDTCM) && !e2_q.fault |->
        xdtcm_core_rsp_i[e2_q.addr_x[2]].rvalid && xdtcm_core_rsp_i[e2_q.addr_x2[2]].rvalid
  )
  else $error("od_lsu: X DTCM read data missing in E2");

  a_y_data :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    e2_valid_q && e2_first_q && e2_q.load && (e2_q.dual || (e2_q.region_x == REGION_YDTCM)) &&
        !e2_q.fault |-> ydtcm_core_rsp_i[e2_y_lo[2]].rvalid && ydtcm_core_rsp_i[e2_y_hi[2]].rvalid
  )
  else $error("od_lsu: Y DTCM read data missing in E2");

  // The register port (the request rules are u_periph's): a store holds a mapped offset only; a
  // response with err belongs to an unmapped load, which takes its access fault.
  a_periph_mapped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    periph_req_o.valid && periph_req_o.we |-> od_irq_pkg::irq_reg_mapped(
      Cfg, periph_req_o.addr
  ))
  else $error("od_lsu: core-local store to an unmapped offset");

  a_periph_err_fault :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    periph_rsp_i.valid && periph_rsp_i.err |-> e2_unmapped && rsp_o.fault)
  else $error("od_lsu: core-local error response without the access fault");

  // A core-local response comes only for the load waiting in E2.
  a_periph_rsp_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) periph_rsp_i.valid && !pl_rsp |-> $past(
      periph_req_o.valid && periph_req_o.we
  ))
  else $error("od_lsu: core-local read response without its load in E2");

  // A denied access faults, and a denied store is marked neither for the buffer nor for the
  // store register (it traps at W); a denied core-local load is never requested.
  a_pmp_fault_e2 :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    e2_valid_q && !(pmp_x_allow_i && pmp_xu_allow_i && pmp_y_allow_i && pmp_yu_allow_i) |->
        rsp_o.fault && !w_d.st && !w_d.pst
  )
  else $error("od_lsu: PMP denial without a fault, or a denied store headed for the buffer");

  a_pmp_no_periph :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    periph_req_o.valid && !periph_req_o.we |-> pmp_x_allow_i)
  else $error("od_lsu: core-local load requested although the PMP denies it");

  // Commit comes with W advancing.
  a_commit_adv :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_i |-> w_adv_i)
  else $error("od_lsu: commit without w_adv");
`endif

endmodule
