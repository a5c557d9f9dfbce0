// od_dbg_predictor: checks the debug port against the reference model and the run-control rules
// of doc/debug.rst, from the completed APB transfers (od_dbg_predictor_apb, an APB listener)
// and the retire stream (this class, a retire listener). It drives nothing.
//   Reads: ID from the configuration; CTRL, BP, WP, MEM_ADDR and MEM_CTRL as last written (reset
//   values after a debug reset; MEM_ADDR advanced by AUTOINC); GPR, FPR, CSR and DPC against the
//   model (DPC is the model's next PC); CSR reads of mip, cycle, mcycle and the event counters
//   are skipped (the scoreboard takes them from the design), and so are registers the design
//   does not reset (GPRs, FPRs, fcsr, the extension's datapath CSRs) until written since reset;
//   memory reads of TCM bytes against the model while the core is known to be halted, and
//   while it runs only for bytes that no retired program store has written since reset and
//   that lie outside every region reserved for the AXI agent; AXI-space reads for bytes that a
//   debug write has written since the core reset (or a retired program store, while halted),
//   outside the reserved regions (the AXI agent's memory holds an address pattern elsewhere,
//   which the model does not know); loop-buffer reads are not predicted. With strict_reads set
//   (a sequence that reads only predictable state) a GPR, FPR, CSR or MEM_DATA read that is
//   not predicted fails the test instead of being skipped.
//   Writes: GPR (with its Z and S flags, V = 0), FPR, CSR, DPC (the model's next PC) and memory
//   (TCM and AXI space) are applied to the model, so that the scoreboard goes on comparing after
//   the resume.
//   Errors: every transfer's PSLVERR against the set of outcomes the page allows in the state the
//   predictor knows (DECODE for the address rules, NOT_HALTED while the core is known to run,
//   ILLEGAL for an undefined or read-only CSR, an odd DPC, two run commands, MEM_CTRL size 3,
//   ALIGN, ACCESS for the core-local region); the next ERR read against the code.
//   Run control: no retire record later than LAG core cycles after an observation that the core
//   is halted (STATUS.HALTED, or a successful access that needs a halted core) and before the
//   start of the next RESUME or STEP transfer (converted from debug to core cycles); after a
//   STEP exactly one record before the next halt (none for an EBREAK with CTRL.EBREAK_HALT);
//   CAUSE against the requests that can have started the halt, and for a breakpoint the DPC at
//   that breakpoint's address (its instruction not retired), for a watchpoint the last retired
//   access matching it (lowest index in both).
//   ECC (doc/debug.rst ERR_ECC, doc/tcm.rst ECC): a test names the 32-bit TCM words it made
//   uncorrectable (set_ue). A MEM_DATA read of such a word ends with ERR_ECC (its PRDATA is not
//   checked: doc/debug.rst gives 0 for a refused access and the data as read for this one); a
//   sub-word write into it ends with ERR_ECC and writes nothing; a DTCM word write rewrites it
//   clean. An ITCM write into a line with such a half, other than a sub-word write into that
//   half, may end either way (the page does not say which half's base word counts).
// Transfers during or shortly after a core or debug reset are not predicted (doc/debug.rst,
// Resets: the outcome depends on where the reset falls); a successful register access during
// which the core reset asserted is no halt observation (it read a core halted before the reset).
class od_dbg_predictor extends od_retire_listener;

  // Register map of doc/debug.rst
  localparam bit [15:0] A_ID = 16'h0000;
  localparam bit [15:0] A_STATUS = 16'h0004;
  localparam bit [15:0] A_CMD = 16'h0008;
  localparam bit [15:0] A_CTRL = 16'h000C;
  localparam bit [15:0] A_CAUSE = 16'h0010;
  localparam bit [15:0] A_ERR = 16'h0014;
  localparam bit [15:0] A_MEM_ADDR = 16'h0020;
  localparam bit [15:0] A_MEM_CTRL = 16'h0024;
  localparam bit [15:0] A_MEM_DATA = 16'h0028;
  localparam bit [15:0] A_DPC = 16'h1100;

  // Halt causes and error codes of the page
  localparam int unsigned CAUSE_HALT = 1;
  localparam int unsigned CAUSE_STEP = 2;
  localparam int unsigned CAUSE_BP = 3;
  localparam int unsigned CAUSE_WP = 4;
  localparam int unsigned CAUSE_RESET = 5;
  localparam int unsigned CAUSE_EBREAK = 6;
  // Outcome sets: bit 0 success, bit n error code n (ERR_NOT_HALTED 1 ... ERR_ALIGN 6)
  localparam bit [7:0] M_OK = 8'h01;
  localparam bit [7:0] M_NOT_HALTED = 8'h02;
  localparam bit [7:0] M_ILLEGAL = 8'h04;
  localparam bit [7:0] M_ACCESS = 8'h08;
  localparam bit [7:0] M_DECODE = 8'h20;
  localparam bit [7:0] M_ALIGN = 8'h40;
  localparam bit [7:0] M_ECC = 8'h80;
  localparam bit [7:0] M_ERRS = 8'hFE;

  // Core cycles a record may trail the halted state (retire port register and the monitor's
  // falling-edge sample, doc/verification.rst) and margin of the debug-to-core conversion
  localparam longint unsigned LAG = 4;

  typedef enum int unsigned {
    K_UNDEF,
    K_ID,
    K_STATUS,
    K_CMD,
    K_CTRL,
    K_CAUSE,
    K_ERR,
    K_MEM_ADDR,
    K_MEM_CTRL,
    K_MEM_DATA,
    K_BP,
    K_WP_ADDR,
    K_WP_MASK,
    K_WP_CTRL,
    K_GPR,
    K_FPR,
    K_DPC,
    K_LB,
    K_CSR,
    K_TRACE,
    K_IC_SEL,
    K_IC_DATA,
    K_IC_INFO
  } kind_e;

  typedef struct {
    longint unsigned    cycle;
    od_pkg::od_retire_t rec;
  } rec_t;

  od_tb_cfg          cfg;
  od_test_status     st;
  virtual od_tb_if   vif;
  od_scoreboard      sb;           // its ref_m is the current model (replaced after a reset)
  od_axi_mbox        axi_mbox;     // regions reserved for the AXI agent (not predicted)
  od_apb_monitor     apb_mon;      // the transfer in flight at the end of the test
  od_dbg_predictor_apb apb_side;
  real               ratio;        // core cycles per debug cycle

  // debug-side registers as written
  bit [1:0]          ctrl;
  bit [31:0]         ic_sel;        // instruction-cache window: IC_SEL as last written
  bit                ic_sel_known;
  bit [31:0]         bp[4];
  bit [31:0]         wp_addr[2];
  bit [31:0]         wp_mask[2];
  bit [1:0]          wp_ctrl[2];
  bit [31:0]         mem_addr;
  bit [1:0]          mem_size;
  bit                mem_autoinc;
  bit                err_known;
  bit [7:0]          err_set;      // codes the ERR register may hold
  bit                ecc_ue[bit [31:0]];  // uncorrectable TCM words (word address), set by a test

  // run state
  bit                known_halted;     // a halt was observed and no run command since
  bit                known_running;    // resumed, and no request can have halted it since
  longint unsigned   halt_obs_cycle;
  bit                halt_cmd_since_run;
  bit                step_open;        // a STEP whose halt has not been observed yet
  longint unsigned   run_recs;         // records since the start of the last run command
  rec_t              suspects[$];      // records after a halted observation
  rec_t              last_rec;
  bit                any_rec;
  bit [7:0]          cause_set;        // causes that can have started the observed halt
  int                bp_idx;           // lowest breakpoint matching the DPC, -1 none
  int                wp_idx;           // lowest watchpoint matching the last access, -1 none
  bit                ebreak_at_dpc;
  bit                reset_since_halt;
  bit                records_since_reset;
  realtime           release_time;     // last release of either reset
  real               dbg_ps;           // debug clock period in ps
  bit                reset_seen;       // a reset was active since the previous transfer
  bit                core_reset_seen;  // the core reset asserted since the previous transfer
  bit [31:0]         dpc_pending;      // DPC read that differs from the model (checked below)
  bit                dpc_pending_valid;
  bit [31:0]         dpc_model;        // the model's next PC at that read
  bit                stored[bit [31:0]]; // bytes written by retired program stores
  bit                dbg_written[bit [31:0]]; // bytes written by debug MEM_DATA writes
  bit                strict_reads;     // an unpredicted model read fails (set by a sequence)
  // Registers the design does not reset (GPRs, FPRs, and the datapath CSRs of the extension and
  // fcsr, doc/verification.rst, Program flow): predicted only once written since the core reset
  bit [31:0]         gpr_def;
  bit [31:0]         fpr_def;
  bit                csr_def[bit [11:0]];

  // statistics
  longint unsigned   n_txn;
  longint unsigned   n_checked_reads;
  longint unsigned   n_applied_writes;
  longint unsigned   n_err_checked;
  longint unsigned   n_halts;
  longint unsigned   n_steps;
  longint unsigned   n_skipped;
  longint unsigned   n_axi_checked;    // AXI-space reads checked against the model

  function new(od_tb_cfg c, od_test_status s, virtual od_tb_if v, od_scoreboard b,
               od_axi_mbox m, od_apb_monitor am);
    longint unsigned period;
    cfg = c;
    st = s;
    vif = v;
    sb = b;
    axi_mbox = m;
    apb_mon = am;
    apb_side = new(this);
    if (!$value$plusargs("dbg_period_ps=%d", period)) period = 10000;
    if (period < 2000) period = 2000;
    dbg_ps = real'(period);
    ratio = dbg_ps / 2500.0;
    release_time = 0;
    n_txn = 0;
    n_checked_reads = 0;
    n_applied_writes = 0;
    n_err_checked = 0;
    n_halts = 0;
    n_steps = 0;
    n_skipped = 0;
    n_axi_checked = 0;
    strict_reads = 1'b0;
    debug_reset();
    core_reset();
    any_rec = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // resets
  // ---------------------------------------------------------------------------------------------
  function void debug_reset();
    ctrl = '0;
    ic_sel_known = 1'b0;
    foreach (bp[i]) bp[i] = '0;
    foreach (wp_addr[i]) wp_addr[i] = '0;
    foreach (wp_mask[i]) wp_mask[i] = '0;
    foreach (wp_ctrl[i]) wp_ctrl[i] = '0;
    mem_addr = '0;
    mem_size = 2'd2;
    mem_autoinc = 1'b0;
    err_known = 1'b1;
    err_set = M_OK;
    // a halted core resumes at its DPC when the debug side is reset
    known_halted = 1'b0;
    known_running = 1'b0;
    step_open = 1'b0;
    halt_cmd_since_run = 1'b0;
    suspects.delete();
    dpc_pending_valid = 1'b0;
    reset_seen = 1'b1;
  endfunction

  function void core_reset();
    // IC_SEL sits on the core-clock side of the debug unit: not predicted across a core reset
    ic_sel_known = 1'b0;
    known_halted = 1'b0;
    known_running = 1'b0;
    step_open = 1'b0;
    halt_cmd_since_run = 1'b0;
    suspects.delete();
    dpc_pending_valid = 1'b0;
    reset_since_halt = 1'b1;
    records_since_reset = 1'b0;
    stored.delete();
    dbg_written.delete();
    gpr_def = 32'h1;
    fpr_def = '0;
    csr_def.delete();
    err_known = 1'b0;  // an access during the reset ends with ERR_RESET
    reset_seen = 1'b1;
    core_reset_seen = 1'b1;
    any_rec = 1'b0;
  endfunction

  // Watches the resets (the predictor itself is called only at transfers and records)
  task run();
    fork
      forever begin
        @(negedge vif.rst_n);
        core_reset();
        @(posedge vif.rst_n);
        release_time = $realtime;
        reset_seen = 1'b1;
      end
      forever begin
        @(negedge vif.dbg_rst_n);
        debug_reset();
        @(posedge vif.dbg_rst_n);
        release_time = $realtime;
        reset_seen = 1'b1;
      end
    join_none
  endtask

  // ---------------------------------------------------------------------------------------------
  // helpers
  // ---------------------------------------------------------------------------------------------
  function void fail(string msg);
    st.fail("debug predictor", msg);
  endfunction

  function od_ref_adapter model();
    return sb.ref_m;
  endfunction

  function od_pkg::od_cfg_t dcfg();
    return cfg.dut_cfg;
  endfunction

  static function int unsigned clog2(int unsigned v);
    int unsigned r;
    r = 0;
    while ((32'd1 << r) < v) r++;
    return r;
  endfunction

  function od_pkg::od_region_e region(bit [31:0] a);
    return od_pkg::addr_region(dcfg(), a);
  endfunction

  static function string err_name(int unsigned c);
    case (c)
      0: return "NONE";
      1: return "NOT_HALTED";
      2: return "ILLEGAL";
      3: return "ACCESS";
      4: return "RESET";
      5: return "DECODE";
      6: return "ALIGN";
      7: return "ECC";
      default: return "?";
    endcase
  endfunction

  static function string set_str(bit [7:0] s);
    string r;
    r = "";
    for (int unsigned i = 0; i < 8; i++) begin
      if (s[i]) begin
        if (r != "") r = {r, "|"};
        r = {r, err_name(i)};
      end
    end
    return r;
  endfunction

  // Register decode of the page's map
  function kind_e decode(bit [15:0] a, bit write, bit [3:0] strb, output int unsigned idx);
    int unsigned nbp;
    int unsigned nwp;
    int unsigned nlb;
    nbp = dcfg().num_breakpoints;
    nwp = dcfg().num_watchpoints;
    nlb = dcfg().lb_lines;
    idx = 0;
    // the trace encoder's window (doc/debug.rst, doc/trace.rst, Registers): not od_dbg's
    if (a >= 16'h3800 && a < 16'h4000) begin
      idx = 32'(a - 16'h3800);
      return K_TRACE;
    end
    if (a[1:0] != 2'b00) return K_UNDEF;
    if (write && strb != 4'hF) return K_UNDEF;
    case (a)
      A_ID: return write ? K_UNDEF : K_ID;
      A_STATUS: return write ? K_UNDEF : K_STATUS;
      A_CMD: return write ? K_CMD : K_UNDEF;
      A_CTRL: return K_CTRL;
      A_CAUSE: return write ? K_UNDEF : K_CAUSE;
      A_ERR: return K_ERR;
      A_MEM_ADDR: return K_MEM_ADDR;
      A_MEM_CTRL: return K_MEM_CTRL;
      A_MEM_DATA: return K_MEM_DATA;
      A_DPC: return K_DPC;
      default: ;
    endcase
    if (a >= 16'h0100 && a < 16'h0100 + 16'(4 * nbp)) begin
      idx = 32'(a - 16'h0100) >> 2;
      return K_BP;
    end
    if (a >= 16'h0200 && a < 16'h0200 + 16'(16 * nwp)) begin
      idx = 32'(a - 16'h0200) >> 4;
      case (a[3:2])
        2'd0: return K_WP_ADDR;
        2'd1: return K_WP_MASK;
        2'd2: return K_WP_CTRL;
        default: return K_UNDEF;
      endcase
    end
    if (a >= 16'h1000 && a < 16'h1080) begin
      idx = 32'(a - 16'h1000) >> 2;
      return K_GPR;
    end
    if (a >= 16'h1080 && a < 16'h1100) begin
      idx = 32'(a - 16'h1080) >> 2;
      return K_FPR;
    end
    if (a >= 16'h2000 && a < 16'h2000 + 16'(16 * nlb)) begin
      idx = 32'(a - 16'h2000) >> 4;
      if (write || a[3:2] == 2'd3) return K_UNDEF;
      return K_LB;
    end
    if (a >= 16'h4000 && a < 16'h8000) begin
      idx = 32'(a - 16'h4000) >> 2;
      return K_CSR;
    end
    // instruction-cache inspection (doc/icache.rst, Debug): IC_SEL, the read-only IC_TAG,
    // IC_DLO, IC_DHI, IC_DPAR and IC_INFO at 0x3400 .. 0x3414 (doc/debug.rst, Register map);
    // every other offset of 0x3000 .. 0x37FF is undefined
    if (dcfg().icache_bytes != 0) begin
      if (a == 16'h3400) return K_IC_SEL;
      if (a >= 16'h3404 && a <= 16'h3410) return write ? K_UNDEF : K_IC_DATA;
      if (a == 16'h3414) return write ? K_UNDEF : K_IC_INFO;
    end
    return K_UNDEF;
  endfunction

  // Lowest enabled breakpoint at pc (bits [31:1]), -1 when none
  function int bp_match(bit [31:1] pc);
    for (int i = 0; i < int'(dcfg().num_breakpoints); i++) begin
      if (bp[i][0] && bp[i][31:1] == pc) return i;
    end
    return -1;
  endfunction

  // Lowest watchpoint matching a committed access of the record, -1 when none
  /* verilator lint_off UNUSEDSIGNAL */
  // only the trap, predicate and access fields of the record take part
  function int wp_match(od_pkg::od_retire_t r);
    if (r.trap || r.pred_off) return -1;
    for (int n = 0; n < int'(dcfg().num_watchpoints); n++) begin
      for (int i = 0; i < 2; i++) begin
        bit [31:0] sz;
        bit        en;
        if (r.mem[i].kind == od_pkg::MEMK_NONE) continue;
        en = (r.mem[i].kind == od_pkg::MEMK_LOAD) ? wp_ctrl[n][0] : wp_ctrl[n][1];
        sz = (32'd1 << r.mem[i].size) - 32'd1;
        if (en && ((r.mem[i].addr ^ wp_addr[n]) & ~(wp_mask[n] | sz)) == 32'd0) return n;
      end
    end
    return -1;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function bit any_bp_wp();
    for (int i = 0; i < int'(dcfg().num_breakpoints); i++) if (bp[i][0]) return 1'b1;
    for (int i = 0; i < int'(dcfg().num_watchpoints); i++) if (wp_ctrl[i] != 2'b00) return 1'b1;
    return 1'b0;
  endfunction

  // EBREAK or C.EBREAK at the model's next PC
  function bit ebreak_at(bit [31:0] pc);
    bit [31:0] w;
    w = {model().read_byte(pc + 3), model().read_byte(pc + 2), model().read_byte(pc + 1),
         model().read_byte(pc)};
    return (w == 32'h0010_0073) || (w[15:0] == 16'h9002);
  endfunction

  // Core cycle of the setup phase of a transfer (its start in the core domain)
  function longint unsigned start_cycle(od_apb_txn t);
    real d;
    d = real'(t.t_end - t.t_start + 1) * ratio + 2.0;
    if (real'(t.core_cycle_end) <= d) return 0;
    return t.core_cycle_end - longint'(d);
  endfunction

  // A byte inside a region the program reserved for the AXI agent (its writes bypass the model)
  function bit axi_reserved(bit [31:0] a);
    foreach (axi_mbox.cmds[i]) begin
      if (axi_mbox.cmds[i].cmd == od_axi_mbox::CMD_REGION) begin
        bit [31:0] base;
        bit [31:0] size;
        base = {axi_mbox.cmds[i].arg, 8'h00};
        size = 32'hFFFF_FFFF;
        if (i + 1 < axi_mbox.cmds.size() && axi_mbox.cmds[i + 1].cmd == od_axi_mbox::CMD_SIZE) begin
          size = {axi_mbox.cmds[i + 1].arg, 8'h00};
        end
        if (a >= base && a - base < size) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // CSRs whose design value is undefined until written (not reset)
  static function bit csr_unreset(bit [11:0] a);
    return (a >= 12'h001 && a <= 12'h003) || a == 12'h800 || a == 12'h801 || a == 12'h808 ||
           (a >= 12'h810 && a <= 12'h837);
  endfunction

  function void csr_written(bit [11:0] a);
    csr_def[a] = 1'b1;
    if (a == 12'h003) begin
      csr_def[12'h001] = 1'b1;
      csr_def[12'h002] = 1'b1;
    end
    if (csr_def.exists(12'h001) && csr_def.exists(12'h002)) csr_def[12'h003] = 1'b1;
  endfunction

  function bit csr_defined(bit [11:0] a);
    return !csr_unreset(a) || csr_def.exists(a);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // retire side
  // ---------------------------------------------------------------------------------------------
  virtual function void write(od_retire_txn t);
    rec_t r;
    if (st.done) return;
    r.cycle = t.cycle;
    r.rec = t.rec;
    if (dpc_pending_valid) begin
      // a DPC that differed from the model's next PC: allowed only for an interrupt entry that
      // the design completed before the halt and the model learns from this record
      if (!(t.rec.intr_before && t.rec.pc == dpc_pending)) begin
        string why;
        why = "";
        if (!t.rec.intr_before) why = " (no interrupt entry)";
        fail($sformatf({"DPC read %08h, the model's next PC was %08h, and the next retired ",
                        "instruction is at %08h%s"}, dpc_pending, dpc_model, t.rec.pc, why));
      end
      dpc_pending_valid = 1'b0;
    end
    if (known_halted && t.cycle > halt_obs_cycle + LAG) suspects.push_back(r);
    else run_recs++;
    if (!t.rec.trap && !t.rec.pred_off) begin
      if (t.rec.gpr_we) gpr_def[t.rec.gpr_waddr] = 1'b1;
      if (t.rec.gpr2_we) gpr_def[t.rec.gpr2_waddr] = 1'b1;
      if (t.rec.fpr_we) fpr_def[t.rec.fpr_waddr] = 1'b1;
      if (t.rec.csr_we) csr_written(t.rec.csr_addr);
      for (int i = 0; i < od_pkg::NUM_ACC; i++) begin
        if (t.rec.acc_we[i]) begin
          csr_def[12'h830 + 12'(2 * i)] = 1'b1;
          csr_def[12'h831 + 12'(2 * i)] = 1'b1;
        end
      end
      for (int i = 0; i < 2; i++) begin
        if (t.rec.mem[i].kind == od_pkg::MEMK_STORE) begin
          for (int unsigned b = 0; b < (32'd1 << t.rec.mem[i].size); b++) begin
            stored[t.rec.mem[i].addr + b] = 1'b1;
          end
        end
      end
    end
    last_rec = r;
    any_rec = 1'b1;
    records_since_reset = 1'b1;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // halt observation and cause
  // ---------------------------------------------------------------------------------------------
  function void observe_halted(od_apb_txn t);
    bit [31:0] pc;
    if (known_halted) begin
      if (suspects.size() != 0) begin
        fail($sformatf({"instruction at %08h retired at core cycle %0d while the core was ",
                        "halted (halt seen at %0d, no RESUME or STEP since)"},
                       suspects[0].rec.pc, suspects[0].cycle, halt_obs_cycle));
        suspects.delete();
      end
      return;
    end
    known_halted = 1'b1;
    known_running = 1'b0;
    halt_obs_cycle = t.core_cycle_end;
    n_halts++;
    pc = model().next_pc();
    bp_idx = bp_match(pc[31:1]);
    wp_idx = (any_rec && !reset_since_halt) ? wp_match(last_rec.rec) : -1;
    ebreak_at_dpc = ctrl[1] && ebreak_at(pc);
    cause_set = '0;
    if (halt_cmd_since_run) cause_set[CAUSE_HALT] = 1'b1;
    if (step_open) cause_set[CAUSE_STEP] = 1'b1;
    if (bp_idx >= 0) cause_set[CAUSE_BP] = 1'b1;
    if (wp_idx >= 0) cause_set[CAUSE_WP] = 1'b1;
    if (reset_since_halt && ctrl[0] && !records_since_reset) cause_set[CAUSE_RESET] = 1'b1;
    if (ebreak_at_dpc) cause_set[CAUSE_EBREAK] = 1'b1;
    if (step_open) begin
      n_steps++;
      if (!(run_recs == 1 || (run_recs == 0 && ebreak_at_dpc))) begin
        fail($sformatf({"a STEP retired %0d instructions before the halt (exactly one, or none ",
                        "for an EBREAK with CTRL.EBREAK_HALT)"}, run_recs));
      end
    end
    if (cause_set == 0) begin
      fail($sformatf({"the core halted at DPC %08h (model) without a request the predictor ",
                      "knows: no HALT command, step, matching breakpoint or watchpoint, halt on ",
                      "reset or EBREAK"}, pc));
    end
    step_open = 1'b0;
    reset_since_halt = 1'b0;
  endfunction

  function void check_cause(bit [2:0] cause, bit [1:0] index);
    int unsigned c;
    int unsigned idx;
    c = 32'(cause);
    idx = 32'(index);
    if (!known_halted) return;  // while running, CAUSE may change at any time
    if (c < 8 && !cause_set[c]) begin
      fail($sformatf("CAUSE %0d (index %0d), the halt can have been started by causes %b", c,
                     idx, cause_set));
      return;
    end
    if (c == CAUSE_BP && int'(idx) != bp_idx) begin
      fail($sformatf({"CAUSE BP index %0d, the lowest enabled breakpoint at the DPC %08h is %0d ",
                      "(its instruction must not have retired)"}, idx, model().next_pc(), bp_idx));
    end
    if (c == CAUSE_WP && int'(idx) != wp_idx) begin
      fail($sformatf({"CAUSE WP index %0d, the lowest watchpoint matching the last retired ",
                      "access (pc %08h) is %0d"}, idx, last_rec.rec.pc, wp_idx));
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // APB side
  // ---------------------------------------------------------------------------------------------
  // Outcomes (bit per ERR code, bit 0 = success) the page allows for the transfer
  /* verilator lint_off UNUSEDSIGNAL */
  // idx is a 12-bit CSR number for K_CSR, the only kind whose index matters here
  function bit [7:0] allowed(od_apb_txn t, kind_e k, int unsigned idx);
    bit [7:0] s;
    bit [7:0] halted_only;
    s = M_OK;
    // registers that need a halted core
    halted_only = known_halted ? M_OK : (known_running ? M_NOT_HALTED : (M_OK | M_NOT_HALTED));
    case (k)
      K_UNDEF: s = M_DECODE;
      K_CMD: begin
        if ($countones(t.wdata[2:0]) > 1) s = M_ILLEGAL;
        else if (t.wdata[2]) s = halted_only;
      end
      K_GPR: s = halted_only;
      K_FPR: s = halted_only;
      K_DPC: begin
        s = halted_only;
        if (t.write && t.wdata[0]) s = known_halted ? M_ILLEGAL : (M_ILLEGAL | M_NOT_HALTED);
      end
      K_CSR: begin
        int unsigned legal;
        legal = model().csr_access(12'(idx), t.write);
        s = halted_only;
        if (legal == 1) s = known_halted ? M_ILLEGAL : (M_ILLEGAL | M_NOT_HALTED);
        if (legal == 2) s = s | M_ILLEGAL;
      end
      K_MEM_CTRL: if (t.write && t.wdata[1:0] == 2'd3) s = M_ILLEGAL;
      K_MEM_DATA: begin
        od_pkg::od_region_e rg;
        bit mis;
        rg = region(mem_addr);
        mis = (mem_addr & ((32'd1 << mem_size) - 32'd1)) != 0;
        s = M_OK;
        if (rg == od_pkg::REGION_PERIPH) s = M_ACCESS;
        if (rg == od_pkg::REGION_AXI) s = M_OK | M_ACCESS;
        if (mis) s = (rg == od_pkg::REGION_PERIPH) ? (M_ALIGN | M_ACCESS) : M_ALIGN;
        if (!mis && rg inside {od_pkg::REGION_ITCM, od_pkg::REGION_XDTCM, od_pkg::REGION_YDTCM})
          s = ecc_outcome(t.write, rg == od_pkg::REGION_ITCM);
      end
      default: s = M_OK;
    endcase
    return s;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function void set_ue(bit [31:0] a, bit ue);
    bit [31:0] w;
    w = {a[31:2], 2'b00};
    if (ue) ecc_ue[w] = 1'b1;
    else if (ecc_ue.exists(w)) ecc_ue.delete(w);
  endfunction

  // Outcomes of a TCM MEM_DATA access at mem_addr by the ECC rules above
  function bit [7:0] ecc_outcome(bit wr, bit itcm);
    bit [31:0] w;
    bit [31:0] other;
    w = {mem_addr[31:2], 2'b00};
    other = w ^ 32'd4;
    if (!wr) return ecc_ue.exists(w) ? M_ECC : M_OK;
    if (ecc_ue.exists(w) && mem_size != 2'd2) return M_ECC;
    if (itcm && (ecc_ue.exists(w) || ecc_ue.exists(other))) return M_OK | M_ECC;
    return M_OK;
  endfunction

  function void apb_done(od_apb_txn t);
    kind_e k;
    int unsigned idx;
    bit [7:0] ok_set;
    bit unsure;
    bit core_rst;
    realtime t_setup;
    n_txn++;
    k = decode(t.addr, t.write, t.strb, idx);
    // after the verdict the retire monitor delivers nothing more and the model stops there:
    // nothing is checked; a run command still ends the halted state, so that the records it
    // let retire just before the verdict are not reported at the end of the test
    if (st.done) begin
      if (t.write && !t.slverr && k == K_CMD && (t.wdata[1] || t.wdata[2])) begin
        known_halted = 1'b0;
        suspects.delete();
      end
      return;
    end
    // a transfer that overlaps a reset or starts within 100 ns of a release is not predicted
    t_setup = $realtime - real'(t.t_end - t.t_start + 1) * dbg_ps * 1ps;
    unsure = t.in_reset || reset_seen || vif.rst_n !== 1'b1 || vif.dbg_rst_n !== 1'b1 ||
             sb.ref_m == null || t_setup < release_time + 100ns;
    core_rst = core_reset_seen;
    core_reset_seen = 1'b0;
    // trace window: a listed offset (0x00 .. 0x2C, word aligned, full strobes on a write)
    // completes, any other ends with PSLVERR; ERR does not change; values are not predicted
    if (k == K_TRACE) begin
      bit listed;
      listed = idx <= 32'h2C && idx[1:0] == 2'b00 && (!t.write || t.strb == 4'hF);
      if (!unsure && t.slverr == listed) begin
        fail($sformatf("%s: trace window offset 0x%02h %s", t.sprint(), idx,
                       listed ? "refused (a listed register)" : "completed (not listed)"));
      end
      reset_seen = 1'b0;
      return;
    end
    reset_seen = 1'b0;
    if (unsure) begin
      n_skipped++;
    end else begin
      ok_set = allowed(t, k, idx);
      n_err_checked++;
      if (t.slverr && (ok_set & M_ERRS) == 8'h00) begin
        fail($sformatf("%s: PSLVERR, the page allows only success here", t.sprint()));
      end else if (!t.slverr && !ok_set[0]) begin
        fail($sformatf("%s: completed without PSLVERR, the page gives %s", t.sprint(),
                       set_str(ok_set)));
      end
    end
    if (t.slverr) begin
      err_set = unsure ? M_ERRS : (ok_set & M_ERRS);
      err_known = !unsure;
      if (!unsure && ok_set == M_ECC && !t.write) return;
      if (t.rdata != 0) fail($sformatf("%s: a refused access reads 0", t.sprint()));
      return;
    end
    // a successful access that needs a halted core shows that it is halted, unless a core
    // reset asserted during it (a read across a core reset returns its data, doc/debug.rst,
    // Resets: the core was halted before the reset and runs after it); a successful write took
    // place and goes to the model even where the outcome was not predicted
    if (k inside {K_GPR, K_FPR, K_DPC, K_CSR} && !core_rst && vif.rst_n === 1'b1) begin
      observe_halted(t);
    end
    if (t.write) apply_write(t, k, idx);
    else if (!unsure) check_read(t, k, idx);
    else begin
      if (k == K_MEM_DATA && mem_autoinc) mem_addr += 32'd1 << mem_size;
      if (k == K_STATUS && t.rdata[0]) observe_halted(t);
    end
  endfunction

  function void check_read(od_apb_txn t, kind_e k, int unsigned idx);
    bit [31:0] e;
    bit        chk;
    chk = 1'b1;
    e = '0;
    case (k)
      K_ID: begin
        e = {8'hD5, 4'd1, 4'(clog2(dcfg().lb_ways)), 8'(dcfg().lb_lines),
             4'(dcfg().num_watchpoints), 4'(dcfg().num_breakpoints)};
      end
      K_STATUS: begin
        chk = 1'b0;
        if (t.rdata[0]) observe_halted(t);
      end
      K_CTRL: e = {30'd0, ctrl};
      K_CAUSE: begin
        chk = 1'b0;
        check_cause(t.rdata[2:0], t.rdata[9:8]);
      end
      K_ERR: begin
        chk = 1'b0;
        if (err_known && !err_set[t.rdata[2:0]]) begin
          fail($sformatf("%s: ERR %0d (%s), the last refused access allows %s", t.sprint(),
                         t.rdata[2:0], err_name(32'(t.rdata[2:0])), set_str(err_set)));
        end
        if (t.rdata[31:3] != 0) fail($sformatf("%s: ERR bits [31:3] read nonzero", t.sprint()));
      end
      K_MEM_ADDR: e = mem_addr;
      K_MEM_CTRL: e = {27'd0, mem_autoinc, 2'd0, mem_size};
      // IC_SEL: way [0], fetch line [2:1] and the set bits [15:4] below log2 of the set count
      // as written (doc/debug.rst, Register map); predicted once written since the last reset.
      // The cache contents (IC_TAG .. IC_DPAR) are not architectural and not predicted.
      K_IC_SEL: begin
        chk = ic_sel_known;
        e = ic_sel & (32'h7 | ((dcfg().icache_bytes / 64 - 1) << 4));
      end
      K_IC_INFO: e = (dcfg().icache_bytes / 64) | (32'd2 << 16) | (32'd5 << 24);
      K_BP: e = bp[idx];
      K_WP_ADDR: e = wp_addr[idx];
      K_WP_MASK: e = wp_mask[idx];
      K_WP_CTRL: e = {30'd0, wp_ctrl[idx]};
      K_GPR: begin
        chk = gpr_def[idx];
        e = (idx == 0) ? 32'd0 : model().gpr(idx);
        if (!chk) n_skipped++;
      end
      K_FPR: begin
        chk = fpr_def[idx];
        e = model().fpr(idx);
        if (!chk) n_skipped++;
      end
      K_DPC: begin
        chk = 1'b0;
        if (t.rdata != model().next_pc()) begin
          dpc_model = model().next_pc();
          dpc_pending = t.rdata;
          dpc_pending_valid = 1'b1;
        end
      end
      K_CSR: begin
        chk = model().csr_predicted(12'(idx)) && csr_defined(12'(idx));
        if (chk) e = model().csr(12'(idx));
        else n_skipped++;
      end
      K_MEM_DATA: begin
        chk = mem_predicted(mem_addr, mem_size);
        if (chk) e = model().mem_read(mem_addr, mem_size);
        else n_skipped++;
        if (chk && region(mem_addr) == od_pkg::REGION_AXI) n_axi_checked++;
        if (mem_autoinc) mem_addr += 32'd1 << mem_size;
      end
      default: chk = 1'b0;  // loop-buffer lines are not modelled
    endcase
    if (strict_reads && !chk && k inside {K_GPR, K_FPR, K_CSR, K_MEM_DATA}) begin
      fail($sformatf("%s: read not predicted by the model (strict_reads)", t.sprint()));
    end
    if (chk) begin
      n_checked_reads++;
      if (t.rdata != e) begin
        string src;
        if (k inside {K_GPR, K_FPR, K_CSR, K_MEM_DATA}) src = "reference model";
        else src = "register as last written";
        fail($sformatf("%s: read %08h, the %s gives %08h", t.sprint(), t.rdata, src, e));
      end
    end
  endfunction

  function bit mem_predicted(bit [31:0] a, bit [1:0] size);
    od_pkg::od_region_e rg;
    rg = region(a);
    if (rg == od_pkg::REGION_AXI) begin
      for (int unsigned b = 0; b < (32'd1 << size); b++) begin
        if (axi_reserved(a + b)) return 1'b0;
        if (!dbg_written.exists(a + b) && !(known_halted && stored.exists(a + b))) return 1'b0;
      end
      return 1'b1;
    end
    if (!(rg inside {od_pkg::REGION_ITCM, od_pkg::REGION_XDTCM, od_pkg::REGION_YDTCM})) begin
      return 1'b0;
    end
    for (int unsigned b = 0; b < (32'd1 << size); b++) begin
      if (axi_reserved(a + b)) return 1'b0;
      if (!known_halted && stored.exists(a + b)) return 1'b0;
    end
    return 1'b1;
  endfunction

  function void apply_write(od_apb_txn t, kind_e k, int unsigned idx);
    case (k)
      K_CMD: run_command(t);
      K_CTRL: ctrl = t.wdata[1:0];
      K_IC_SEL: begin
        ic_sel = t.wdata;
        ic_sel_known = 1'b1;
      end
      K_ERR: begin
        err_known = 1'b1;
        err_set = M_OK;
      end
      K_MEM_ADDR: mem_addr = t.wdata;
      K_MEM_CTRL: begin
        mem_size = t.wdata[1:0];
        mem_autoinc = t.wdata[4];
      end
      K_MEM_DATA: begin
        od_pkg::od_region_e rg;
        rg = region(mem_addr);
        if (rg != od_pkg::REGION_PERIPH) begin
          if (mem_size == 2'd2) set_ue(mem_addr, 1'b0);
          model().mem_write(mem_addr, mem_size, t.wdata);
          for (int unsigned b = 0; b < (32'd1 << mem_size); b++) dbg_written[mem_addr + b] = 1'b1;
          n_applied_writes++;
        end
        if (mem_autoinc) mem_addr += 32'd1 << mem_size;
      end
      K_BP: bp[idx] = t.wdata;
      K_WP_ADDR: wp_addr[idx] = t.wdata;
      K_WP_MASK: wp_mask[idx] = t.wdata;
      K_WP_CTRL: wp_ctrl[idx] = t.wdata[1:0];
      K_GPR: begin
        gpr_def[idx] = 1'b1;
        model().write_gpr(idx, t.wdata);
        n_applied_writes++;
      end
      K_FPR: begin
        fpr_def[idx] = 1'b1;
        model().write_fpr(idx, t.wdata);
        n_applied_writes++;
      end
      K_CSR: begin
        csr_written(12'(idx));
        model().write_csr(12'(idx), t.wdata);
        n_applied_writes++;
      end
      K_DPC: begin
        model().write_pc(t.wdata);
        dpc_pending_valid = 1'b0;
        n_applied_writes++;
      end
      default: ;
    endcase
  endfunction

  function void run_command(od_apb_txn t);
    longint unsigned s;
    if (t.wdata[0]) begin
      halt_cmd_since_run = 1'b1;
      known_running = 1'b0;
    end
    if (!(t.wdata[1] || t.wdata[2])) return;
    // RESUME or STEP: records up to the start of the transfer are violations of a halt
    s = start_cycle(t);
    run_recs = 0;
    foreach (suspects[i]) begin
      if (suspects[i].cycle + 1 < s) begin
        fail($sformatf({"instruction at %08h retired at core cycle %0d while the core was ",
                        "halted (halt seen at %0d; the run command started near %0d)"},
                       suspects[i].rec.pc, suspects[i].cycle, halt_obs_cycle, s));
      end else begin
        run_recs++;
      end
    end
    suspects.delete();
    known_halted = 1'b0;
    halt_cmd_since_run = 1'b0;
    step_open = t.wdata[2];
    known_running = t.wdata[1] && !any_bp_wp() && !ctrl[1];
  endfunction

  // End of the test: records after a halt that no run command followed. The test ends at the
  // program's tohost store, which a RESUME or STEP still in flight may have let retire: then
  // the records are not reported.
  function void final_check();
    bit run_in_flight;
    run_in_flight = apb_mon != null && apb_mon.pending != null && apb_mon.pending.write &&
                    apb_mon.pending.addr == A_CMD && (apb_mon.pending.wdata[1] ||
                                                      apb_mon.pending.wdata[2]);
    if (known_halted && suspects.size() != 0 && !run_in_flight) begin
      fail($sformatf({"instruction at %08h retired at core cycle %0d while the core was halted ",
                      "(halt seen at %0d, no RESUME or STEP after it)"}, suspects[0].rec.pc,
                     suspects[0].cycle, halt_obs_cycle));
    end
    if (dpc_pending_valid) begin
      fail($sformatf({"DPC read %08h, the model's next PC was %08h, and nothing retired ",
                      "after it"}, dpc_pending, dpc_model));
    end
  endfunction

  function string summary();
    return $sformatf({"DEBUG PREDICTOR: %0d transfers, %0d reads checked against the model or ",
                      "the registers, %0d writes applied to the model, %0d outcomes checked, %0d ",
                      "halts (%0d steps), %0d not predicted, %0d AXI-space reads checked"},
                     n_txn, n_checked_reads, n_applied_writes, n_err_checked, n_halts, n_steps,
                     n_skipped, n_axi_checked);
  endfunction

endclass
