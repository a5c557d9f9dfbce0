// od_core_pkg: pipeline-register records of od_core (D/E1, E1/E2, E2/W) and the E1 forwarding
// multiplexer.
// Function: types and one function only; no logic. One record per slot per stage; the older flag
// of each record says which slot holds the older instruction of the bundle, so W commits,
// traps and retires in program order whatever the steering was.
package od_core_pkg;

  import od_pkg::*;
  import od_dec_pkg::*;

  // ---------------------------------------------------------------------------------------------
  // D/E1 register: the decoded instruction with its D-stage operands and forwarding selects
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic        older;        // the older instruction of its bundle (or issued alone)
    word_t       pc;
    logic [31:0] raw;          // instruction bits as fetched (RVC in [15:0])
    logic        rvc;
    logic        pred_taken;   // fetch prediction
    word_t       pred_target;
    logic [1:0]  loop_end;     // hardware-loop back edge taken after this instruction
    word_t       seq_pc;       // pc + length
    od_dec_t     dec;          // decoded record
    word_t       opa;          // operand A captured in D (register file, PC, zero or uimm)
    word_t       opb;          // operand B captured in D (register file or immediate)
    od_fwd_sel_t sel_a;        // forwarding select of operand A in E1
    od_fwd_sel_t sel_b;        // forwarding select of operand B in E1
  } od_e1_rec_t;

  // The record of an instruction with a D-stage exception as E1 sees it: nothing but the trap
  // (the decoded fields cleared, as od_decode's exception override leaves them; no operands)
  function automatic od_e1_rec_t e1_exc_rec(od_e1_rec_t r);
    od_e1_rec_t o;
    o               = r;
    o.dec           = '0;
    o.dec.valid     = r.dec.valid;
    o.dec.slot0_ok  = 1'b1;
    o.dec.serial    = 1'b1;
    o.dec.exc       = 1'b1;
    o.dec.exc_cause = r.dec.exc_cause;
    o.dec.exc_tval  = r.dec.exc_tval;
    o.opa           = '0;
    o.opb           = '0;
    o.sel_a         = FWD_OPND;
    o.sel_b         = FWD_OPND;
    return o;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // D/E1 register of the FPR operands (od_core_fp): slot 1 uses a, b, c (the FPU operation),
  // slot 0 uses b (the FSW store data). Values captured in D, selects registered from
  // od_fp_scoreboard.
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    word_t      a;
    word_t      b;
    word_t      c;
    od_fp_sel_t sel_a;
    od_fp_sel_t sel_b;
    od_fp_sel_t sel_c;
  } od_fp_e1_t;

  // E1 FPR forwarding multiplexer: AND-OR over the one-hot registered select
  function automatic word_t fp_fwd_mux(od_fp_sel_t sel, word_t opnd, word_t wl, word_t ff);
    return ({XLEN{sel.opnd}} & opnd) | ({XLEN{sel.wl}} & wl) | ({XLEN{sel.ff}} & ff);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // E1/E2 register. Write enables are final: a predicated-off or killed instruction has none.
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic        older;
    word_t       pc;
    logic [31:0] raw;
    logic        rvc;
    word_t       next_pc;      // resolved PC of the next instruction in program order
    logic        exc;          // exception found in D or E1 (E2 adds the LSU fault)
    logic [5:0]  cause;
    word_t       tval;
    logic        pred_off;     // predicated off: writes nothing, accesses no memory
    logic        serial;       // serializing instruction
    od_unit_e    unit;         // result producer (LSU and MUL results join in E2)
    word_t       result;       // E1 result: ALU, link, CSR read data, DIV
    logic        res_v;        // V flag of the result
    logic        rd_we;
    reg_idx_t    rd;
    logic        rd2_we;       // rd_y of the dual load
    reg_idx_t    rd2;
    logic        frd_we;       // FPR write: FLW at W, FPU FPR results in FW
    reg_idx_t    frd;
    logic        sf_we;        // static flag write
    sflag_idx_t  sf_idx;
    logic        sf_val;
    logic        csr_we;       // CSR write at commit
    logic [11:0] csr_addr;
    word_t       csr_wdata;    // new CSR value
    logic        mret;
    logic        wfi;
    logic        fencei;       // refetch after commit (FENCE.I)
    logic        badpred;      // refetch after commit (non-control-flow predicted taken)
    od_lsu_op_e  lsu_op;
    logic [1:0]  lsu_size;
    word_t       st_data;      // store data, aligned to bit 0 and masked to the access size
    // hardware loops
    word_t       seq_pc;       // pc + length: the loop-end compare
    logic [1:0]  loop_end;     // fetch's loop back edge marks (L1, L0)
    logic        cf_taken;     // a taken branch or jump
    logic        lp_valid;     // LPSETUP/LPSETUPI, not predicated off
    logic        lp_lid;       // its loop
    word_t       lp_end;       // its end, pc + offset
    word_t       lp_count;     // its count, x[rs1] or the immediate
    logic        lbctl_valid;  // LBCTL, not predicated off
    logic [1:0]  lbctl_op;     // its operation
  } od_e2_rec_t;

  // ---------------------------------------------------------------------------------------------
  // E2/W register: the E2 record with the final results and the memory access of the retire
  // record. result holds the load or multiply result for those units.
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    od_e2_rec_t           ins;
    word_t                rd2_data;  // rd_y value of the dual load
    od_retire_mem_t [1:0] mem;       // memory accesses ([1]: Y half of the dual load)
    logic [1:0]           ar_we;     // address-register pointer updates at commit
    ar_idx_t [1:0]        ar_idx;
    word_t [1:0]          ar_wdata;
    logic                 arwr_we;   // ARWR of m, b or l at commit (ar_idx[0], ar_wdata[0])
    logic [1:0]           arwr_sel;  // its field
  } od_w_rec_t;

  // ---------------------------------------------------------------------------------------------
  // E1 forwarding multiplexer: AND-OR over one-hot registered selects (two gate levels)
  // ---------------------------------------------------------------------------------------------
  function automatic word_t fwd_mux(od_fwd_sel_t sel, word_t opnd, word_t e2s0, word_t e2s1,
                                    word_t ws0, word_t ws1, word_t wy);
    return ({XLEN{sel.opnd}} & opnd) |
           ({XLEN{sel.e2s0}} & e2s0) |
           ({XLEN{sel.e2s1}} & e2s1) |
           ({XLEN{sel.ws0}}  & ws0)  |
           ({XLEN{sel.ws1}}  & ws1)  |
           ({XLEN{sel.wy}}   & wy);
  endfunction

endpackage
