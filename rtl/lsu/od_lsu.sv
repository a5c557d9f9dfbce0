// od_lsu: load-store unit of slot 0: address generation (od_agu), region decode and faults, the
// X/Y DTCM reads issued in E1 straight from the AGU address (the core port of a DTCM arbiter
// needs no grant), data-side ITCM loads in E2, store-to-load forwarding and load alignment in
// E2, the store buffer (od_store_buffer) that stores enter at commit, the AXI accesses through
// the BIU (od_biu) and the core-local register port (periph_*, od_irq_ctrl; od_lsu_periph).
// Latency: a TCM load returns its data in E2 (load-to-use two cycles); a data-side ITCM load
// holds E2 until the cycle after its grant; the dual X/Y load sustains one per cycle. An AXI load
// is requested from its second E2 cycle and holds E2 until its response (L + 4 cycles for a slave
// latency L); AXI stores drain from the buffer as posted writes. A core-local load requests from
// the E2 registers and holds E2 one cycle (data from the response); a core-local store bypasses
// the buffer: a one-entry register loaded at commit presents it in the next cycle, ahead of an
// E2 load, which waits. Unmapped core-local offsets take a precise access fault in E2.
// PMP: every access of the E2 record (both addresses of the dual load) is checked by od_pmp from
// the E2 registers; a denied access is a precise access fault, its read data is discarded, a
// denied AXI or core-local load is never sent and a denied store is neither buffered nor sent.
// Handshakes: e1_hold_o and e2_hold_o depend on registered state only. Pointer updates and
// stores take effect with commit_i; killed and predicated-off instructions have no effect, and
// a killed access never reaches the BIU or the register port. The rvalid bits of the TCM
// responses are known from the LSU's own state; they are read by the assertions only: the
// waiver covers the port list.
/* verilator lint_off UNUSEDSIGNAL */
module od_lsu
  import od_pkg::*;
  import od_isa_pkg::*;
  import od_tcm_pkg::*;
#(
    parameter od_pkg::od_cfg_t Cfg          = od_pkg::OD_CFG_NPU_CONTROL,
    parameter type             lsu_req_t    = od_pkg::od_lsu_req_t,
    parameter type             lsu_rsp_t    = od_pkg::od_lsu_rsp_t,
    parameter type             csr_rd_req_t = od_pkg::od_csr_rd_req_t,
    parameter type             csr_rd_rsp_t = od_pkg::od_csr_rd_rsp_t,
    parameter type             csr_wr_t     = od_pkg::od_csr_wr_t,
    parameter type             dtcm_req_t   = od_tcm_pkg::od_dtcm_req_t,
    parameter type             dtcm_rsp_t   = od_tcm_pkg::od_dtcm_rsp_t,
    parameter type             itcm_req_t   = od_tcm_pkg::od_itcm_req_t,
    parameter type             itcm_rsp_t   = od_tcm_pkg::od_itcm_rsp_t,
    parameter type             biu_ld_req_t = od_biu_pkg::od_biu_ld_req_t,
    parameter type             biu_ld_rsp_t = od_biu_pkg::od_biu_ld_rsp_t,
    parameter type             biu_st_req_t = od_biu_pkg::od_biu_st_req_t,
    parameter type             reg_req_t    = od_irq_pkg::od_reg_req_t,
    parameter type             reg_rsp_t    = od_irq_pkg::od_reg_rsp_t,
    parameter type             pmp_req_t    = od_pmp_pkg::od_pmp_data_req_t
) (
    // Clock and reset
    input  logic        clk_i,              // clock
    input  logic        rst_ni,             // asynchronous reset, active low
    // Pipeline control from od_core
    input  logic        e1_adv_i,           // E1 moves to E2
    input  logic        e2_adv_i,           // E2 moves to W
    input  logic        w_adv_i,            // W leaves (commit or trap)
    input  logic        kill_e1_i,          // discard E1
    input  logic        kill_e2_i,          // discard E2
    input  logic        commit_i,           // the slot-0 instruction in W commits
    input  logic        e1_pred_off_i,      // E1 instruction predicated off (late, registered)
    output logic        e1_hold_o,          // the LSU cannot take the E1 instruction
    output logic        e2_hold_o,          // the E2 access waits
    // Request (E1) and response (E2)
    input  lsu_req_t    req_i,              // slot-0 LSU instruction, forwarded operands
    output lsu_rsp_t    rsp_o,              // load data, fault, addresses, pointer updates
    // CSR bus
    input  csr_rd_req_t csr_rd_req_i,       // read in E1
    output csr_rd_rsp_t csr_rd_rsp_o,       // hit and data
    input  csr_wr_t     csr_wr_i,           // write at W
    // X DTCM
    output dtcm_req_t   xdtcm_core_req_o,   // E1 load read
    input  logic        xdtcm_core_gnt_i,   // arbiter core grant (registered state)
    input  dtcm_rsp_t   xdtcm_core_rsp_i,   // read data in E2
    output dtcm_req_t   xdtcm_drain_req_o,  // store-buffer head
    input  logic        xdtcm_drain_gnt_i,  // drain accepted
    // Y DTCM
    output dtcm_req_t   ydtcm_core_req_o,   // E1 load read
    input  logic        ydtcm_core_gnt_i,   // arbiter core grant (registered state)
    input  dtcm_rsp_t   ydtcm_core_rsp_i,   // read data in E2
    output dtcm_req_t   ydtcm_drain_req_o,  // store-buffer head
    input  logic        ydtcm_drain_gnt_i,  // drain accepted
    // ITCM data side
    output itcm_req_t   itcm_core_req_o,    // data-side load from E2 registers
    input  logic        itcm_core_gnt_i,    // accepted
    input  itcm_rsp_t   itcm_core_rsp_i,    // line the cycle after the grant
    output itcm_req_t   itcm_drain_req_o,   // store-buffer head
    input  logic        itcm_drain_gnt_i,   // drain accepted
    // Arbitration state
    output logic        sb_full_o,          // store buffer full (drain first at the banks)
    input  logic        tcm_force_i,        // forced slave slot this cycle (registered)
    // BIU data side (AXI space)
    output biu_ld_req_t biu_ld_req_o,       // AXI load from E2 registers
    input  logic        biu_ld_gnt_i,       // the BIU takes the load
    input  biu_ld_rsp_t biu_ld_rsp_i,       // load beat or bus error
    input  logic        biu_ld_overlap_i,   // a write in flight overlaps biu_ld_req_o
    output biu_st_req_t biu_st_req_o,       // store-buffer head for AXI space
    input  logic        biu_st_gnt_i,       // the BIU takes the store (posted)
    input  logic        biu_wr_idle_i,      // no AXI write in flight (registered)
    // Core-local register port (od_irq_ctrl)
    output reg_req_t    periph_req_o,       // registered load or store request
    input  reg_rsp_t    periph_rsp_i,       // response the cycle after the request
    // PMP data check of the E2 accesses (od_pmp data ports, combinational)
    output pmp_req_t    pmp_x_req_o,        // X or single access
    output pmp_req_t    pmp_y_req_o,        // Y access of the dual load
    input  logic        pmp_x_allow_i,      // the X or single access may be performed
    input  logic        pmp_y_allow_i       // the Y access may be performed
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
  localparam int unsigned LineW = ITCM_W;
  localparam int unsigned HiW = XLEN - TCM_AW;  // address bits above a TCM offset

  // Byte offset of an address inside its TCM
  function automatic tcm_addr_t tcm_off(word_t a, od_tcm_e t);
    return tcm_addr_t'(a & (tcm_bytes(Cfg, t) - 1));
  endfunction

  // Offset field of a store-buffer entry or lookup: the TCM offset, or for AXI space and the
  // core-local region the low address bits (the bits above go into the upper-address field)
  function automatic tcm_addr_t sb_off(word_t a, od_region_e r);
    return ((r == REGION_AXI) || (r == REGION_PERIPH)) ? a[TCM_AW-1:0] : tcm_off(a, region_tcm(r));
  endfunction

  function automatic od_tcm_e region_tcm(od_region_e r);
    case (r)
      REGION_ITCM:   return TCM_ITCM;
      REGION_XDTCM:  return TCM_XDTCM;
      REGION_YDTCM:  return TCM_YDTCM;
      REGION_PERIPH: return TCM_XDTCM;  // not a TCM: never buffered or forwarded
      REGION_AXI:    return TCM_XDTCM;
      default:       return TCM_XDTCM;
    endcase
  endfunction

  function automatic logic misaligned(logic [1:0] a, logic [1:0] size);
    case (size)
      2'd0:    return 1'b0;
      2'd1:    return a[0];
      default: return a != 2'b00;
    endcase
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

  // Merge forwarded bytes over the RAM word, align and extend
  function automatic word_t merge_bytes(word_t ram, logic [3:0] be, word_t fwd);
    word_t r;
    for (int unsigned k = 0; k < 4; k++) begin
      r[8*k+:8] = be[k] ? fwd[8*k+:8] : ram[8*k+:8];
    end
    return r;
  endfunction

  function automatic word_t load_extend(word_t w, logic [1:0] off, logic [1:0] size, logic uns);
    word_t sh;
    sh = w >> {off, 3'b000};
    case (size)
      2'd0:    return uns ? {24'b0, sh[7:0]} : {{24{sh[7]}}, sh[7:0]};
      2'd1:    return uns ? {16'b0, sh[15:0]} : {{16{sh[15]}}, sh[15:0]};
      default: return sh;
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
    word_t      addr_x;      // access address (X half or single)
    word_t      addr_y;      // Y half of the dual load
    od_region_e region_x;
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

  logic  e2_valid_q;
  e2_t   e2_q;
  logic  e2_first_q;  // first cycle of the E2 instruction
  logic  e2_done_q;  // load result captured in hold_*_q
  logic  itcm_gnt_q;  // data-side ITCM read granted in the previous cycle or earlier
  word_t hold_x_q;
  word_t hold_y_q;
  logic  w_valid_q;
  w_t    w_q;

  // -----------------------------------------------------------------------------------------------
  // E1 decode (E1 pipeline register of od_core: early)
  // -----------------------------------------------------------------------------------------------
  logic  e1_load;
  logic  e1_store;
  logic  e1_dual;
  logic  e1_fence;
  logic  e1_arrd;
  logic  e1_ldlike;  // reads a DTCM in E1

  assign e1_load   = req_i.valid & (req_i.op == LSU_LOAD);
  assign e1_store  = req_i.valid & (req_i.op == LSU_STORE);
  assign e1_dual   = req_i.valid & (req_i.op == LSU_DUAL);
  assign e1_fence  = req_i.valid & (req_i.op == LSU_FENCE);
  assign e1_arrd   = req_i.valid & (req_i.op == LSU_ARRD);
  assign e1_ldlike = e1_load | e1_dual;

  // -----------------------------------------------------------------------------------------------
  // Store buffer
  // -----------------------------------------------------------------------------------------------
  logic                            sb_push;
  logic      [SbCntW-1:0]          sb_count;
  logic                            sb_full;
  logic                            sb_empty;
  od_tcm_e   [       1:0]          lkup_tcm;
  tcm_addr_t [       1:0]          lkup_addr;
  logic      [       1:0][    3:0] lkup_be;
  word_t     [       1:0]          lkup_data;
  logic      [       1:0]          lkup_ext;
  logic      [       1:0][HiW-1:0] lkup_addr_hi;

  assign sb_push = commit_i & w_valid_q & w_q.st;

  od_store_buffer #(
      .Cfg         (Cfg),
      .itcm_req_t  (itcm_req_t),
      .dtcm_req_t  (dtcm_req_t),
      .biu_st_req_t(biu_st_req_t)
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
  word_t            addr_y;
  od_region_e       region_x;
  od_region_e       region_y;
  word_t            arrd_value;
  logic             e1_fault;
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
      .req_i        (req_i),
      .e1_pred_off_i(e1_pred_off_i),
      .e1_fault_i   (e1_fault),
      .addr_x_o     (addr_x),
      .region_x_o   (region_x),
      .addr_y_o     (addr_y),
      .region_y_o   (region_y),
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
  // E1 faults: misaligned first, then access; the dual load checks its X half first. The access
  // fault of an unmapped core-local offset is decided in E2 from the address register (below),
  // off the AGU path.
  // -----------------------------------------------------------------------------------------------
  logic x_mis;
  logic y_mis;

  assign x_mis = misaligned(addr_x[1:0], e1_dual ? 2'd2 : req_i.size);
  assign y_mis = misaligned(addr_y[1:0], 2'd2);

  logic e1_fault_y;  // the fault is on the Y address

  assign e1_fault_y = e1_fault & e1_dual & ~x_mis & (region_x == REGION_XDTCM);

  always_comb begin
    e1_fault = 1'b0;
    e1_cause = EXC_LOAD_ACCESS;
    e1_tval  = addr_x;
    if (e1_load || e1_store) begin
      if (x_mis) begin
        e1_fault = 1'b1;
        e1_cause = e1_store ? EXC_STORE_MISALIGNED : EXC_LOAD_MISALIGNED;
      end
    end else if (e1_dual) begin
      if (x_mis) begin
        e1_fault = 1'b1;
        e1_cause = EXC_LOAD_MISALIGNED;
      end else if (region_x != REGION_XDTCM) begin
        e1_fault = 1'b1;
        e1_cause = EXC_LOAD_ACCESS;
      end else if (y_mis) begin
        e1_fault = 1'b1;
        e1_cause = EXC_LOAD_MISALIGNED;
        e1_tval  = addr_y;
      end else if (region_y != REGION_YDTCM) begin
        e1_fault = 1'b1;
        e1_cause = EXC_LOAD_ACCESS;
        e1_tval  = addr_y;
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // E1 DTCM reads, straight from the AGU address (speculative: nothing changes state)
  // -----------------------------------------------------------------------------------------------
  logic  issue_ok;  // no stall of the LSU's own keeps E1 from advancing
  logic  x_rd;
  logic  y_rd;
  word_t y_rd_addr;

  logic  y_hit;  // the Y DTCM word of the access

  // The core grants are registered-state signals of the arbiters; with the holds above they are
  // always set when a read is issued (asserted below).
  assign issue_ok  = ~e1_hold_o & ~e2_hold_o;
  assign y_hit     = e1_dual ? (region_y == REGION_YDTCM) : (e1_load & (region_x == REGION_YDTCM));
  assign x_rd      = issue_ok & xdtcm_core_gnt_i & e1_ldlike & (region_x == REGION_XDTCM);
  assign y_rd      = issue_ok & ydtcm_core_gnt_i & y_hit;
  assign y_rd_addr = e1_dual ? addr_y : addr_x;

  always_comb begin
    xdtcm_core_req_o       = '0;
    xdtcm_core_req_o.valid = x_rd;
    xdtcm_core_req_o.addr  = tcm_off(addr_x, TCM_XDTCM);
    ydtcm_core_req_o       = '0;
    ydtcm_core_req_o.valid = y_rd;
    ydtcm_core_req_o.addr  = tcm_off(y_rd_addr, TCM_YDTCM);
  end

  // -----------------------------------------------------------------------------------------------
  // E2 register
  // -----------------------------------------------------------------------------------------------
  logic e2_load;  // E2 takes the E1 instruction
  logic e2_clr;  // E2 becomes empty
  e2_t  e2_d;

  assign e2_load = e1_adv_i & ~kill_e1_i;
  assign e2_clr  = ~e2_load & (e2_adv_i | kill_e2_i);

  always_comb begin
    e2_d.load       = e1_ldlike;
    e2_d.dual       = e1_dual;
    e2_d.store      = e1_store;
    e2_d.arrd       = e1_arrd;
    e2_d.size       = e1_dual ? 2'd2 : req_i.size;
    e2_d.uns        = req_i.uns;
    e2_d.addr_x     = addr_x;
    e2_d.addr_y     = addr_y;
    e2_d.region_x   = region_x;
    e2_d.fault      = e1_fault;
    e2_d.fault_y    = e1_fault_y;
    e2_d.cause      = e1_cause;
    e2_d.tval       = e1_tval;
    e2_d.pred_off   = e1_pred_off_i;
    e2_d.be         = store_be(req_i.size, addr_x[1:0]);
    e2_d.wdata      = store_data(req_i.size, req_i.wdata);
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

  // -----------------------------------------------------------------------------------------------
  // PMP check of the E2 accesses (doc/pmp.rst). The requests are E2 registers, so the region
  // compare runs beside the E2 data path and adds nothing to the AGU or E1. Every record that
  // reads or writes memory is checked: port 0 the X or single address unless an E1 fault of that
  // address comes first, port 1 the Y address of the dual load unless an E1 fault comes first.
  // Predicated-off accesses are not performed and not checked. The ITCM data-side read is still
  // requested (no side effect; the request stays a function of registers, as the fetch grant
  // requires); a denied AXI load is never requested (below).
  // -----------------------------------------------------------------------------------------------
  logic e2_acc;  // E2 holds a memory access (performed unless it faults)
  logic pmp_deny_x;  // the PMP denies the X or single address
  logic pmp_deny_y;  // the PMP denies the Y address
  logic pmp_deny_q;  // pmp_deny_x registered inside E2 (ends the hold of a denied AXI load)

  assign e2_acc = e2_valid_q & (e2_q.load | e2_q.store) & ~e2_q.pred_off;

  always_comb begin
    pmp_x_req_o       = '0;
    pmp_x_req_o.valid = e2_acc & ~(e2_q.fault & ~e2_q.fault_y);
    pmp_x_req_o.addr  = e2_q.addr_x;
    pmp_x_req_o.size  = e2_q.size;
    pmp_x_req_o.store = e2_q.store;
    pmp_y_req_o       = '0;
    pmp_y_req_o.valid = e2_acc & e2_q.dual & ~e2_q.fault;
    pmp_y_req_o.addr  = e2_q.addr_y;
    pmp_y_req_o.size  = 2'd2;
    pmp_y_req_o.store = 1'b0;
  end

  assign pmp_deny_x = ~pmp_x_allow_i;
  assign pmp_deny_y = ~pmp_y_allow_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pmp_deny_q <= 1'b0;
    end else if (e2_load || e2_clr) begin
      pmp_deny_q <= 1'b0;
    end else begin
      pmp_deny_q <= pmp_deny_x;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Data-side ITCM load: requested from E2 registers, holds E2 until the cycle after the grant
  // -----------------------------------------------------------------------------------------------
  logic e2_itcm;  // E2 holds an ITCM load that accesses memory
  logic itcm_wait;  // ... whose read is not yet granted

  assign e2_itcm   = e2_valid_q & e2_q.load & ~e2_q.dual & (e2_q.region_x == REGION_ITCM) &
                     ~e2_q.pred_off & ~e2_q.fault;
  assign itcm_wait = e2_itcm & ~itcm_gnt_q & ~e2_done_q;

  always_comb begin
    itcm_core_req_o       = '0;
    itcm_core_req_o.valid = itcm_wait;
    itcm_core_req_o.addr  = tcm_off({e2_q.addr_x[XLEN-1:3], 3'b000}, TCM_ITCM);
  end

  // -----------------------------------------------------------------------------------------------
  // AXI load: requested from E2 registers through the BIU, holds E2 until its response
  // -----------------------------------------------------------------------------------------------
  // The request is raised from the second E2 cycle on. In the first cycle an older instruction
  // may still be in W and trap, and its flush would discard the load; after that cycle W holds a
  // bubble (E2 is held), so the read is never speculative. The first cycle decides the overlap
  // with older AXI stores: the store in W (it enters the buffer at the end of that cycle), the
  // buffer entries and the writes the BIU has in flight. An older store can only move on from
  // there (buffer, BIU, answered) and no store can enter while E2 is held, so a registered "no
  // overlap" stays true, and an overlapping load waits until the store's B response.
  logic       e2_axi;  // E2 holds an AXI load that accesses memory
  logic       ax_req_q;  // the request is presented to the BIU
  logic       ax_sent_q;  // the BIU took it; its response is awaited
  logic       ax_rsp;  // the response is on biu_ld_rsp_i
  logic [3:0] ax_be;  // bytes of the loaded word
  logic       ax_w_hit;  // the committing store in W writes one of them
  logic       ax_overlap;  // an older AXI store writes one of them
  logic       ax_raise;  // raise the request at the end of this cycle
  logic       ax_wait;  // E2 waits for the response

  assign e2_axi     = e2_valid_q & e2_q.load & ~e2_q.dual & (e2_q.region_x == REGION_AXI) &
                      ~e2_q.pred_off & ~e2_q.fault;
  assign ax_rsp = ax_sent_q & biu_ld_rsp_i.valid;
  assign ax_be = store_be(e2_q.size, e2_q.addr_x[1:0]);
  assign ax_w_hit   = w_st & w_q.ext & (w_q.addr_hi == e2_q.addr_x[XLEN-1:TCM_AW]) &
                      (w_q.entry.addr[TCM_AW-1:2] == e2_q.addr_x[TCM_AW-1:2]) &
                      ((w_q.entry.be & ax_be) != '0);
  assign ax_overlap = ax_w_hit | ((lkup_be[0] & ax_be) != '0) | biu_ld_overlap_i;
  // A load the PMP denies is never raised; its hold ends with the registered denial, so the hold
  // stays a function of registers (one hold cycle, then the fault leaves E2).
  assign ax_raise   = e2_axi & ~ax_req_q & ~ax_sent_q & ~e2_done_q & ~ax_overlap & ~kill_e2_i &
                      ~pmp_deny_x;
  assign ax_wait = e2_axi & ~e2_done_q & ~ax_rsp & ~pmp_deny_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ax_req_q  <= 1'b0;
      ax_sent_q <= 1'b0;
    end else if (e2_load || e2_clr) begin
      ax_req_q  <= 1'b0;
      ax_sent_q <= 1'b0;
    end else begin
      if (ax_req_q && biu_ld_gnt_i) begin
        ax_req_q  <= 1'b0;
        ax_sent_q <= 1'b1;
      end else if (ax_raise) begin
        ax_req_q <= 1'b1;
      end
      if (ax_rsp) begin
        ax_sent_q <= 1'b0;
      end
    end
  end

  always_comb begin
    biu_ld_req_o       = '0;
    biu_ld_req_o.valid = ax_req_q;
    biu_ld_req_o.addr  = e2_q.addr_x;
    biu_ld_req_o.size  = e2_q.size;
  end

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
  logic e2_unmapped;  // ... whose offset is not a register: access fault
  logic e2_pl;  // E2 holds a core-local load (mapped or not)
  logic pl_rsp;  // the load's response is on periph_rsp_i
  logic pl_wait;  // E2 waits for the response

  assign e2_periph   = e2_valid_q & (e2_q.load | e2_q.store) & ~e2_q.dual &
                       (e2_q.region_x == REGION_PERIPH) & ~e2_q.pred_off & ~e2_q.fault;
  assign e2_unmapped = e2_periph & ~od_irq_pkg::irq_reg_mapped(Cfg, e2_q.addr_x);
  assign e2_pl = e2_periph & e2_q.load;
  assign e2_pst = e2_periph & e2_q.store & ~e2_unmapped;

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
      .e2_chg_i (e2_load | e2_clr),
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

  // E2 waits for a data-side ITCM read, an AXI response or a core-local response
  assign e2_hold_o = itcm_wait | ax_wait | pl_wait;

  // -----------------------------------------------------------------------------------------------
  // E2 load data: RAM word, forwarding from the W store (youngest) and the buffer, merge, align
  // -----------------------------------------------------------------------------------------------
  logic             data_now;  // the load's read data is on the response ports this cycle
  word_t            x_raw;
  word_t            y_raw;
  logic  [1:0]      w_match;  // W store writes the loaded word
  logic  [1:0][3:0] fwd_be;
  word_t [1:0]      fwd_data;
  word_t            res_x;
  word_t            res_y;

  assign data_now = e2_valid_q & e2_q.load & ~e2_done_q &
                    (e2_itcm ? itcm_gnt_q : (e2_axi ? ax_rsp : (e2_pl ? pl_rsp : e2_first_q)));

  always_comb begin
    case (e2_q.region_x)
      REGION_ITCM:
      x_raw = e2_q.addr_x[2] ? itcm_core_rsp_i.rdata[LineW-1:32] : itcm_core_rsp_i.rdata[31:0];
      REGION_YDTCM: x_raw = ydtcm_core_rsp_i.rdata;
      REGION_XDTCM: x_raw = xdtcm_core_rsp_i.rdata;
      REGION_PERIPH: x_raw = periph_rsp_i.rdata;
      REGION_AXI: x_raw = e2_q.addr_x[2] ? biu_ld_rsp_i.data[63:32] : biu_ld_rsp_i.data[31:0];
      default: x_raw = xdtcm_core_rsp_i.rdata;
    endcase
  end

  assign y_raw           = ydtcm_core_rsp_i.rdata;
  assign lkup_tcm[0]     = region_tcm(e2_q.region_x);
  assign lkup_addr[0]    = sb_off(e2_q.addr_x, e2_q.region_x);
  // A core-local load looks up as an AXI-space word with its full address, which no buffer entry
  // can hold (core-local stores never enter the buffer), so it forwards nothing without a gate on
  // the lookup output.
  assign lkup_ext[0]     = (e2_q.region_x == REGION_AXI) | (e2_q.region_x == REGION_PERIPH);
  assign lkup_addr_hi[0] = e2_q.addr_x[XLEN-1:TCM_AW];
  assign lkup_tcm[1]     = TCM_YDTCM;
  assign lkup_addr[1]    = tcm_off(e2_q.addr_y, TCM_YDTCM);
  assign lkup_ext[1]     = 1'b0;
  assign lkup_addr_hi[1] = '0;

  // The W store forwards to a core-local load neither: its lookup TCM and offset could equal an
  // X DTCM store's (the mask is on registered operands, off the lookup path).
  logic [1:0] fwd_ok;

  assign fwd_ok = {1'b1, e2_q.region_x != REGION_PERIPH};

  always_comb begin
    for (int unsigned p = 0; p < 2; p++) begin
      w_match[p]  = w_st & ~w_q.ext & (w_q.entry.tcm == lkup_tcm[p]) &
                    (w_q.entry.addr[TCM_AW-1:2] == lkup_addr[p][TCM_AW-1:2]) & fwd_ok[p];
      fwd_be[p] = lkup_be[p] | (w_match[p] ? w_q.entry.be : 4'b0000);
      fwd_data[p] = merge_bytes(lkup_data[p], w_match[p] ? w_q.entry.be : 4'b0000, w_q.entry.data);
    end
  end

  assign res_x = load_extend(
      merge_bytes(x_raw, fwd_be[0], fwd_data[0]), e2_q.addr_x[1:0], e2_q.size, e2_q.uns
  );
  assign res_y = merge_bytes(y_raw, fwd_be[1], fwd_data[1]);

  // The result is captured in its data cycle when E2 does not advance, so later drains, commits
  // or reads of other requesters cannot change it. An AXI bus error is captured with it.
  logic ax_err_now;  // the AXI response of this cycle is an error
  logic hold_err_q;
  logic ax_err;  // the E2 load takes a load access fault from the bus

  assign ax_err_now = ax_rsp & biu_ld_rsp_i.err;
  assign ax_err     = e2_axi & (e2_done_q ? hold_err_q : ax_err_now);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e2_done_q  <= 1'b0;
      itcm_gnt_q <= 1'b0;
    end else begin
      if (e2_load || e2_clr) begin
        e2_done_q  <= 1'b0;
        itcm_gnt_q <= 1'b0;
      end else begin
        if (data_now && !e2_adv_i) begin
          e2_done_q <= 1'b1;
        end
        if (itcm_wait && itcm_core_gnt_i) begin
          itcm_gnt_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (data_now && !e2_adv_i) begin
      hold_x_q   <= res_x;
      hold_y_q   <= res_y;
      hold_err_q <= ax_err_now;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // E2 response
  // -----------------------------------------------------------------------------------------------
  // Fault order (doc/pmp.rst): an E1 fault of the X address (misaligned, region), a PMP denial
  // of it, an E1 fault of the Y address, a PMP denial of it, the AXI bus error of an allowed
  // load. The PMP terms are 0 for an access they do not check.
  logic       e2_fault_x;  // E1 fault of the X or single address
  logic [5:0] acc_cause;  // access fault cause of the instruction

  assign e2_fault_x = e2_q.fault & ~e2_q.fault_y;
  assign acc_cause  = e2_q.store ? EXC_STORE_ACCESS : EXC_LOAD_ACCESS;

  always_comb begin
    rsp_o.valid = e2_valid_q;
    rsp_o.rdata = e2_q.arrd ? e2_q.arrd_value : (e2_done_q ? hold_x_q : res_x);
    rsp_o.rdata_y = e2_done_q ? hold_y_q : res_y;
    rsp_o.fault   = e2_valid_q & (e2_q.fault | pmp_deny_x | pmp_deny_y | ax_err | e2_unmapped) &
                    ~e2_q.pred_off;
    if (e2_fault_x) begin
      rsp_o.cause = e2_q.cause;
      rsp_o.tval  = e2_q.tval;
    end else if (pmp_deny_x) begin
      rsp_o.cause = acc_cause;
      rsp_o.tval  = e2_q.addr_x;
    end else if (e2_q.fault) begin
      rsp_o.cause = e2_q.cause;
      rsp_o.tval  = e2_q.tval;
    end else if (pmp_deny_y) begin
      rsp_o.cause = EXC_LOAD_ACCESS;
      rsp_o.tval  = e2_q.addr_y;
    end else begin
      // AXI bus error of an allowed load, unmapped core-local offset
      rsp_o.cause = acc_cause;
      rsp_o.tval  = e2_q.addr_x;
    end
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
    w_d.entry.addr = sb_off({e2_q.addr_x[XLEN-1:2], 2'b00}, e2_q.region_x);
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

  // A DTCM core read is never refused (the LSU holds its loads in forced and full cycles).
  a_x_gnt :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    issue_ok && e1_ldlike |-> xdtcm_core_gnt_i && ydtcm_core_gnt_i
  )
  else $error("od_lsu: DTCM read refused");

  // A DTCM load finds its read data in its first E2 cycle.
  a_x_data :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    e2_valid_q && e2_first_q && e2_q.load && (e2_q.region_x == REGION_XDTCM) |->
        xdtcm_core_rsp_i.rvalid
  )
  else $error("od_lsu: X DTCM read data missing in E2");

  a_y_data :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    e2_valid_q && e2_first_q && e2_q.load &&
        (e2_q.dual || (e2_q.region_x == REGION_YDTCM)) && !e2_q.fault |->
        ydtcm_core_rsp_i.rvalid
  )
  else $error("od_lsu: Y DTCM read data missing in E2");

  // The ITCM line arrives the cycle after the grant.
  a_itcm_data :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    itcm_wait && itcm_core_gnt_i && !kill_e2_i |=> itcm_core_rsp_i.rvalid
  )
  else $error("od_lsu: ITCM line missing after the grant");

  // A data-side ITCM request stays until granted unless its instruction is discarded.
  a_itcm_stable :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    itcm_wait && !itcm_core_gnt_i && !kill_e2_i |=> itcm_wait
  )
  else $error("od_lsu: data-side ITCM request withdrawn");

  // An AXI load is requested only when no flush can discard it (see the AXI load section), so
  // the request is never withdrawn and every response belongs to the load waiting in E2.
  a_axi_no_kill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ax_req_q || ax_sent_q) |-> !kill_e2_i)
  else $error("od_lsu: AXI load discarded after its request");

  a_axi_rsp_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) biu_ld_rsp_i.valid |-> ax_sent_q)
  else $error("od_lsu: BIU load response without a waiting load");

  // Only AXI loads use the BIU read port.
  a_axi_req_region :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ax_req_q |-> e2_axi)
  else $error("od_lsu: BIU load request for an access that is not an AXI load");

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

  // A denied access is never sent to the BIU or the register port; a denied access faults, and a
  // denied store is marked neither for the buffer nor for the store register (it traps at W).
  a_pmp_no_axi :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ax_req_q |-> pmp_x_allow_i)
  else $error("od_lsu: AXI load requested although the PMP denies it");

  a_pmp_fault_e2 :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    e2_valid_q && !pmp_x_allow_i |-> rsp_o.fault && !w_d.st && !w_d.pst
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
