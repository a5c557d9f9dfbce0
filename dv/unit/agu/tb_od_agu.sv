// tb_od_agu: self-checking unit test of od_agu (address registers, update rules, addressing
// modes, pointer forwarding, commit, CSR access).
// The reference is written from the instruction-set page (address registers and update rules,
// address-register loads and stores, dual X/Y load) and the registers page (odarmode, a/m/b/l):
// a sequential model executes the instruction stream in program order; the bench drives the
// stream through an E1/E2/W pipeline with bubbles, predicated-off and faulting instructions,
// replays after a trap at W, and serialized CSR reads and writes. Checked every cycle: the E1
// access addresses and regions, the ARRD value, the E2 pointer updates, and the CSR read data.
// The reverse-carry add and the modulo rule are computed independently of the design's
// carry-save formulation (bit-serial reverse carry, 64-bit compares).
// Pass: prints "TEST PASSED" and "N passed, 0 failed".
module tb_od_agu;
  import od_pkg::*;
  import od_isa_pkg::*;

`ifdef OD_CFG_SENSOR
  localparam od_cfg_t Cfg = OD_CFG_SENSOR_HUB;
`else
  localparam od_cfg_t Cfg = OD_CFG_NPU_CONTROL;
`endif
  localparam int unsigned NumIns = 20000;

  // -----------------------------------------------------------------------------------------------
  // Clock, reset, DUT
  // -----------------------------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic                 e1_adv;
  logic                 e2_adv;
  logic                 w_adv;
  logic                 kill_e1;
  logic                 kill_e2;
  logic                 commit;
  od_lsu_req_t          req;
  od_dec_pkg::od_agu_d_t d_rec;  // D stage: the instruction entering E1 at the next edge
  od_dec_pkg::od_agu_fwd_t fwd;  // results entering E2 and W in the D cycle
  logic                 e1_pred_off;
  logic                 e1_fault;
  word_t                addr_x;
  od_region_e           region_x;
  word_t                addr_y;
  od_region_e           region_y;
  word_t                addr_x2;
  od_region_e           region_x2;
  word_t                addr_y2;
  od_region_e           region_y2;
  word_t                rd_value;
  logic           [1:0] ar_we;
  ar_idx_t        [1:0] ar_idx;
  word_t          [1:0] ar_wdata;
  od_csr_rd_req_t       csr_rd_req;
  od_csr_rd_rsp_t       csr_rd_rsp;
  od_csr_wr_t           csr_wr;

  od_agu #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .e1_adv_i     (e1_adv),
      .e2_adv_i     (e2_adv),
      .w_adv_i      (w_adv),
      .kill_e1_i    (kill_e1),
      .kill_e2_i    (kill_e2),
      .commit_i     (commit),
      .d_i          (d_rec),
      .fwd_i        (fwd),
      .req_i        (req),
      .e1_pred_off_i(e1_pred_off),
      .e1_fault_i   (e1_fault),
      .addr_x_o     (addr_x),
      .region_x_o   (region_x),
      .addr_y_o     (addr_y),
      .region_y_o   (region_y),
      .addr_x2_o    (addr_x2),
      .region_x2_o  (region_x2),
      .addr_y2_o    (addr_y2),
      .region_y2_o  (region_y2),
      .rd_value_o   (rd_value),
      .e2_ar_we_o   (ar_we),
      .e2_ar_idx_o  (ar_idx),
      .e2_ar_wdata_o(ar_wdata),
      .csr_rd_req_i (csr_rd_req),
      .csr_rd_rsp_o (csr_rd_rsp),
      .csr_wr_i     (csr_wr)
  );

  // -----------------------------------------------------------------------------------------------
  // Reference model (instruction-set page)
  // -----------------------------------------------------------------------------------------------
  word_t       ra    [8];
  word_t       rm    [8];
  word_t       rb    [8];
  word_t       rl    [8];
  logic  [7:0] rbrev;

  // Reverse-carry addition: carries run from bit 31 towards bit 0, the carry out of bit 0 drops.
  function automatic word_t rev_carry_add(word_t a, word_t s);
    word_t r;
    logic  c;
    c = 1'b0;
    for (int i = 31; i >= 0; i--) begin
      r[i] = a[i] ^ s[i] ^ c;
      c    = (a[i] & s[i]) | (a[i] & c) | (s[i] & c);
    end
    return r;
  endfunction

  // Upper-halfword address of a 32-bit load (instruction-set page, 32-bit loads in the DTCMs):
  // upd(a, t + 2) for an access formed with step t (0 for POST and dual), access + 2 when the
  // register is bit-reversed
  function automatic word_t model_a2(int i, word_t a, word_t t, word_t acc);
    if (rbrev[i]) return acc + 32'd2;
    return model_upd(i, a, t + 32'd2);
  endfunction

  function automatic word_t model_upd(int i, word_t a, word_t s);
    longint unsigned n;
    longint unsigned e;
    if (rbrev[i]) return rev_carry_add(a, s);
    n = (longint'(a) + longint'(s)) & 64'hFFFF_FFFF;
    if (rl[i] == 0) return word_t'(n);
    e = (longint'(rb[i]) + longint'(rl[i])) & 64'hFFFF_FFFF;
    if (!s[31] && (n >= e)) return word_t'(n - longint'(rl[i]));
    if (s[31] && (n < longint'(rb[i]))) return word_t'(n + longint'(rl[i]));
    return word_t'(n);
  endfunction

  // Region by base and size (the memory map of the configuration)
  function automatic od_region_e model_region(word_t a);
    if (a >= Cfg.itcm_base && longint'(a) < longint'(Cfg.itcm_base) + Cfg.itcm_bytes)
      return REGION_ITCM;
    if (a >= Cfg.xdtcm_base && longint'(a) < longint'(Cfg.xdtcm_base) + Cfg.xdtcm_bytes)
      return REGION_XDTCM;
    if (a >= Cfg.ydtcm_base && longint'(a) < longint'(Cfg.ydtcm_base) + Cfg.ydtcm_bytes)
      return REGION_YDTCM;
    if (a >= Cfg.periph_base && longint'(a) < longint'(Cfg.periph_base) + Cfg.periph_bytes)
      return REGION_PERIPH;
    return REGION_AXI;
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Instruction stream
  // -----------------------------------------------------------------------------------------------
  typedef enum int {
    K_LSU,     // an od_lsu_req_t instruction
    K_CSR_RD,  // serialized CSR read
    K_CSR_WR   // serialized CSR write
  } kind_e;

  typedef struct {
    kind_e       kind;
    od_lsu_req_t r;
    logic        pred_off;
    logic        fault;
    logic        ext_trap;      // traps at W for a reason outside the AGU (no commit, no fault)
    logic        chk_addr_x;
    logic        chk_addr_y;
    logic        chk_rd;
    word_t       exp_addr_x;
    word_t       exp_addr_y;
    word_t       exp_addr_x2;   // upper-halfword addresses
    word_t       exp_addr_y2;
    word_t       exp_rd;
    logic [1:0]  exp_we;
    ar_idx_t     exp_idx[2];
    word_t       exp_wdata[2];
    logic [11:0] csr;
    word_t       csr_data;      // write data or expected read data
    logic        csr_hit;
  } ins_t;

  ins_t        prog                                     [$];
  int unsigned seed;
  int unsigned seed0;  // seed given on the command line

  function automatic int unsigned rnd(int unsigned n);
    seed = seed * 32'd1664525 + 32'd1013904223;
    return (seed >> 7) % n;
  endfunction

  function automatic word_t rnd32();
    return {16'(rnd(65536)), 16'(rnd(65536))};
  endfunction

  // Interesting values: TCM bases, odd alignments, region edges, wrap-around
  function automatic word_t rnd_ptr();
    case (rnd(
        6
    ))
      0:       return Cfg.xdtcm_base + word_t'(rnd(Cfg.xdtcm_bytes));
      1:       return Cfg.ydtcm_base + word_t'(rnd(Cfg.ydtcm_bytes));
      2:       return Cfg.itcm_base + word_t'(rnd(Cfg.itcm_bytes));
      3:       return Cfg.xdtcm_base + Cfg.xdtcm_bytes - word_t'(rnd(16));
      4:       return 32'hFFFF_FFF0 + word_t'(rnd(16));
      default: return rnd32();
    endcase
  endfunction

  function automatic word_t rnd_len();
    case (rnd(
        5
    ))
      0:       return '0;
      1:       return word_t'(rnd(64));
      2:       return word_t'(rnd(4096));
      3:       return rnd32();
      default: return word_t'(rnd(300)) + 1;
    endcase
  endfunction

  // A step within +-l mostly, sometimes larger than the buffer
  function automatic word_t rnd_step(int i);
    word_t s;
    if ((rl[i] != 0) && (rnd(4) != 0)) begin
      s = word_t'(rnd((rl[i] > 32'd100000) ? 100000 : rl[i] + 1));
    end else begin
      s = word_t'(rnd(256));
    end
    return (rnd(2) != 0) ? -s : s;
  endfunction

  function automatic word_t field_of(int i, int sel);
    case (sel)
      0:       return ra[i];
      1:       return rm[i];
      2:       return rb[i];
      default: return rl[i];
    endcase
  endfunction

  task automatic set_field(int i, int sel, word_t v);
    case (sel)
      0:       ra[i] = v;
      1:       rm[i] = v;
      2:       rb[i] = v;
      default: rl[i] = v;
    endcase
  endtask

  // Put pointer i inside its modulo buffer (the range where the rule is exact)
  task automatic gen_arwr(int i, int sel, word_t v, bit may_fail = 1'b1);
    ins_t t;
    t          = '{kind: K_LSU, default: '0};
    t.kind     = K_LSU;
    t.r.valid  = 1'b1;
    t.r.op     = LSU_ARWR;
    t.r.ar     = ar_idx_t'(i);
    t.r.ar_sel = 2'(sel);
    t.r.base   = v;
    t.pred_off = may_fail && (rnd(20) == 0);
    t.ext_trap = may_fail && !t.pred_off && (rnd(40) == 0);
    if (!t.pred_off && !t.ext_trap) begin
      set_field(i, sel, v);
    end
    t.exp_we       = (!t.pred_off && (sel == 0)) ? 2'b01 : 2'b00;
    t.exp_idx[0]   = ar_idx_t'(i);
    t.exp_wdata[0] = v;
    prog.push_back(t);
  endtask

  task automatic gen_csr_wr(logic [11:0] n, word_t v);
    ins_t t;
    t          = '{kind: K_LSU, default: '0};
    t.kind     = K_CSR_WR;
    t.csr      = n;
    t.csr_data = v;
    if (n == CSR_ODARMODE) begin
      rbrev = v[7:0];
    end else begin
      set_field(int'(n[2:0]), int'(n[5:3]) - 2, v);
    end
    prog.push_back(t);
  endtask

  task automatic gen_csr_rd(logic [11:0] n);
    ins_t t;
    t         = '{kind: K_LSU, default: '0};
    t.kind    = K_CSR_RD;
    t.csr     = n;
    t.csr_hit = (n == CSR_ODARMODE) || ((n >= 12'h810) && (n <= 12'h82F));
    if (n == CSR_ODARMODE) begin
      t.csr_data = {24'b0, rbrev};
    end else if (t.csr_hit) begin
      t.csr_data = field_of(int'(n[2:0]), int'(n[5:3]) - 2);
    end
    prog.push_back(t);
  endtask

  // Memory access or pointer arithmetic through address register i
  task automatic gen_access();
    ins_t  t;
    int    i;
    int    j;
    word_t s;
    word_t na;
    t            = '{kind: K_LSU, default: '0};
    t.kind       = K_LSU;
    t.r.valid    = 1'b1;
    t.pred_off   = (rnd(12) == 0);
    t.fault      = !t.pred_off && (rnd(25) == 0);
    t.ext_trap   = !t.pred_off && !t.fault && (rnd(40) == 0);
    i            = int'(rnd(8));
    t.r.ar       = ar_idx_t'(i);
    t.exp_idx[0] = ar_idx_t'(i);
    case (rnd(
        10
    ))
      0: begin  // RV form: base + offset
        t.r.op       = (rnd(2) != 0) ? LSU_LOAD : LSU_STORE;
        t.r.base     = rnd_ptr();
        t.r.offset   = (rnd(2) != 0) ? word_t'(rnd(2048)) : -word_t'(rnd(2048));
        t.chk_addr_x = 1'b1;
        t.exp_addr_x = t.r.base + t.r.offset;
        t.exp_addr_x2 = t.exp_addr_x + 32'd2;
      end
      1, 2: begin  // dual load
        j              = (i + 1 + int'(rnd(7))) % 8;
        t.r.op         = LSU_DUAL;
        t.r.ar_y       = ar_idx_t'(j);
        t.chk_addr_x   = 1'b1;
        t.chk_addr_y   = 1'b1;
        t.exp_addr_x   = ra[i];
        t.exp_addr_y   = ra[j];
        t.exp_addr_x2  = model_a2(i, ra[i], 32'd0, ra[i]);
        t.exp_addr_y2  = model_a2(j, ra[j], 32'd0, ra[j]);
        t.exp_idx[1]   = ar_idx_t'(j);
        t.exp_wdata[0] = model_upd(i, ra[i], rm[i]);
        t.exp_wdata[1] = model_upd(j, ra[j], rm[j]);
        if (!t.pred_off && !t.fault) begin
          t.exp_we = 2'b11;
        end
        if (!t.pred_off && !t.fault && !t.ext_trap) begin
          ra[i] = t.exp_wdata[0];
          ra[j] = t.exp_wdata[1];
        end
      end
      3: begin  // ARADDI
        t.r.op         = LSU_ARADDI;
        s              = rnd_step(i);
        t.r.offset     = s;
        t.exp_wdata[0] = model_upd(i, ra[i], s);
        t.fault        = 1'b0;
        if (!t.pred_off) begin
          t.exp_we = 2'b01;
        end
        if (!t.pred_off && !t.ext_trap) begin
          ra[i] = t.exp_wdata[0];
        end
      end
      4: begin  // ARRD
        t.r.op     = LSU_ARRD;
        t.r.ar_sel = 2'(rnd(4));
        t.chk_rd   = 1'b1;
        t.exp_rd   = field_of(i, int'(t.r.ar_sel));
        t.fault    = 1'b0;
      end
      default: begin  // AR load or store, every mode
        t.r.op       = (rnd(2) != 0) ? LSU_LOAD : LSU_STORE;
        t.r.ar_form  = 1'b1;
        t.r.amode    = 3'(rnd(6));
        t.chk_addr_x = 1'b1;
        case (t.r.amode)
          AM_POSTM, AM_PREM: s = rm[i];
          AM_IDXR: begin
            s         = (rnd(2) != 0) ? word_t'(rnd(1024)) : -word_t'(rnd(1024));
            t.r.index = s;
          end
          default: begin
            s          = rnd_step(i);
            t.r.offset = s;
          end
        endcase
        na = model_upd(i, ra[i], s);
        unique case (t.r.amode)
          AM_POSTM, AM_POSTI: t.exp_addr_x = ra[i];
          AM_PREM, AM_PREI:   t.exp_addr_x = na;
          default:            t.exp_addr_x = ra[i] + s;
        endcase
        unique case (t.r.amode)
          AM_POSTM, AM_POSTI: t.exp_addr_x2 = model_a2(i, ra[i], 32'd0, t.exp_addr_x);
          AM_PREM, AM_PREI:   t.exp_addr_x2 = model_a2(i, ra[i], s, t.exp_addr_x);
          default:            t.exp_addr_x2 = t.exp_addr_x + 32'd2;
        endcase
        t.exp_wdata[0] = na;
        if ((t.r.amode <= AM_PREI) && !t.pred_off && !t.fault) begin
          t.exp_we = 2'b01;
        end
        if ((t.r.amode <= AM_PREI) && !t.pred_off && !t.fault && !t.ext_trap) begin
          ra[i] = na;
        end
      end
    endcase
    prog.push_back(t);
  endtask

  // Register setup that keeps pointers inside their buffers most of the time
  task automatic gen_setup();
    int    i;
    word_t b;
    word_t l;
    word_t span;
    i    = int'(rnd(8));
    b    = rnd_ptr();
    l    = rnd_len();
    span = (l > 32'd65536) ? 32'd65536 : l;
    gen_arwr(i, 2, b);
    gen_arwr(i, 3, l);
    // the pointer starts inside its buffer (anywhere for a linear register)
    gen_arwr(i, 0, (l == 0) ? rnd_ptr() : b + word_t'(rnd(span)));
    gen_arwr(i, 1, rnd_step(i));
  endtask

  task automatic gen_program();
    for (int i = 0; i < 8; i++) begin
      ra[i] = '0;
      rm[i] = '0;
      rb[i] = '0;
      rl[i] = '0;
    end
    rbrev = '0;
    // Directed: FFT-order walk through a 16-entry table of 4-byte elements (N/2 * size = 32)
    gen_csr_wr(CSR_ODARMODE, 32'h0000_0001);
    gen_arwr(0, 0, Cfg.xdtcm_base + 32'h100, 1'b0);
    gen_arwr(0, 1, 32'd32, 1'b0);
    for (int k = 0; k < 16; k++) begin
      ins_t t;
      t              = '{kind: K_LSU, default: '0};
      t.kind         = K_LSU;
      t.r.valid      = 1'b1;
      t.r.op         = LSU_LOAD;
      t.r.ar_form    = 1'b1;
      t.r.amode      = AM_POSTM;
      t.r.ar         = '0;
      t.chk_addr_x   = 1'b1;
      // element k of the table in bit-reversed order of its 4-bit index
      t.exp_addr_x   = Cfg.xdtcm_base + 32'h100 + 32'({k[0], k[1], k[2], k[3]}) * 4;
      t.exp_addr_x2  = t.exp_addr_x + 32'd2;
      t.exp_we       = 2'b01;
      t.exp_wdata[0] = model_upd(0, ra[0], rm[0]);
      if (t.exp_addr_x != ra[0]) begin
        $display("tb_od_agu: MISMATCH model bit-reverse walk disagrees with the FFT order");
        errors++;
      end
      ra[0] = t.exp_wdata[0];
      prog.push_back(t);
    end
    gen_csr_wr(CSR_ODARMODE, 32'h0);
    // Directed: modulo buffer at an odd base with a length that is not a power of two
    gen_arwr(1, 2, Cfg.ydtcm_base + 32'd3, 1'b0);
    gen_arwr(1, 3, 32'd10, 1'b0);
    gen_arwr(1, 0, Cfg.ydtcm_base + 32'd9, 1'b0);
    gen_arwr(1, 1, 32'd4, 1'b0);
    for (int k = 0; k < 12; k++) begin
      gen_access();
    end
    // Random stream
    while (prog.size() < NumIns) begin
      case (rnd(
          20
      ))
        0, 1:    gen_setup();
        2:       gen_csr_wr(12'h810 + 12'(rnd(32)), (rnd(2) != 0) ? rnd_ptr() : rnd_len());
        3:       gen_csr_rd((rnd(8) == 0) ? 12'h800 + 12'(rnd(64)) : 12'h810 + 12'(rnd(32)));
        4:       gen_csr_wr(CSR_ODARMODE, {24'b0, 8'(rnd(256))});
        default: gen_access();
      endcase
    end
    for (int n = 'h810; n < 'h830; n++) begin
      gen_csr_rd(12'(n));
    end
    gen_csr_rd(CSR_ODARMODE);
  endtask

  // -----------------------------------------------------------------------------------------------
  // Pipeline driver: E1 -> E2 -> W, one instruction per stage
  // -----------------------------------------------------------------------------------------------
  int pc;
  bit e1_v;
  bit e2_v;
  bit w_v;
  int e1_i;
  int e2_i;
  int w_i;
  int checks;
  int errors;
  bit trap;
  int csr_i;  // CSR operation done this cycle (-1: none)
  bit stall;  // E2 (and so E1) holds this cycle; W receives a bubble

  bit          iss_ok;  // the next instruction may enter E1 at the next edge
  int unsigned fwd_src;  // forwarding source of its GPR operand A (od_fwd_sel_t bit)
  word_t       junk[6];  // values of the sources it does not select

  always @(negedge clk) begin
    stall   = (rnd(10) == 0);
    iss_ok  = (rnd(6) != 0);
    fwd_src = rnd(6);
    for (int k = 0; k < 6; k++) begin
      junk[k] = rnd32();
    end
  end

  // GPR operand A of an instruction: the index register of IDXR, else the base (RV forms, ARWR);
  // the core sends the one forwarded operand as both
  function automatic word_t opnd_a(od_lsu_req_t r);
    if ((r.op inside {LSU_LOAD, LSU_STORE}) && r.ar_form && (r.amode == AM_IDXR)) return r.index;
    return r.base;
  endfunction

  function automatic bit traps(int i);
    return prog[i].fault || prog[i].ext_trap;
  endfunction

  function automatic bit is_csr(int i);
    return prog[i].kind != K_LSU;
  endfunction

  // D stage: the AGU registers the instruction at pc with the next edge; its operand A arrives
  // through the source the bench picks: the D value (opnd), an E1 result of either slot (E2 result
  // register next), a final E2 result of either slot or rd_y (W result register next). The other
  // sources carry unrelated values.
  od_lsu_req_t d_r;

  always_comb begin
    d_r         = '0;
    d_rec       = '0;
    fwd.e1_result = {junk[0], junk[1]};
    fwd.e2_result = {junk[2], junk[3]};
    fwd.e2_rd2    = junk[4];
    if ((pc < prog.size()) && !is_csr(pc)) begin
      d_r = prog[pc].r;
    end
    d_rec.op      = d_r.op;
    d_rec.ar_form = d_r.ar_form;
    d_rec.amode   = d_r.amode;
    d_rec.ar      = d_r.ar;
    d_rec.ar_y    = d_r.ar_y;
    d_rec.ar_sel  = d_r.ar_sel;
    d_rec.offset  = d_r.offset;
    d_rec.opa     = junk[5];
    d_rec.sel_a   = od_dec_pkg::od_fwd_sel_t'(6'b1 << fwd_src);
    unique case (fwd_src)
      0: d_rec.opa = opnd_a(d_r);
      1: fwd.e1_result[0] = opnd_a(d_r);
      2: fwd.e1_result[1] = opnd_a(d_r);
      3: fwd.e2_result[0] = opnd_a(d_r);
      4: fwd.e2_result[1] = opnd_a(d_r);
      default: fwd.e2_rd2 = opnd_a(d_r);
    endcase
  end

  always_comb begin
    req         = '0;
    e1_pred_off = 1'b0;
    e1_fault    = 1'b0;
    if (e1_v) begin
      req         = prog[e1_i].r;
      req.base    = opnd_a(prog[e1_i].r);
      req.index   = opnd_a(prog[e1_i].r);
      e1_pred_off = prog[e1_i].pred_off;
      e1_fault    = prog[e1_i].fault;
    end
    trap       = w_v && traps(w_i);
    e1_adv     = !stall;
    e2_adv     = !stall;
    w_adv      = 1'b1;
    commit     = w_v && !trap;
    kill_e1    = trap;
    kill_e2    = trap;
    csr_rd_req = '0;
    csr_wr     = '0;
    csr_i      = -1;
    if (!e1_v && !e2_v && !w_v && (pc < prog.size()) && is_csr(pc)) begin
      csr_i = pc;
      if (prog[pc].kind == K_CSR_RD) begin
        csr_rd_req.re   = 1'b1;
        csr_rd_req.addr = prog[pc].csr;
      end else begin
        csr_wr.we    = 1'b1;
        csr_wr.addr  = prog[pc].csr;
        csr_wr.wdata = prog[pc].csr_data;
      end
    end
  end

  task automatic fail(string what, int i, word_t got, word_t exp);
    errors++;
    if (errors < 20) begin
      $display("tb_od_agu: MISMATCH %s ins %0d: got %h expected %h", what, i, got, exp);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      // E1 checks. An instruction behind one that traps at W is discarded and replayed: it may
      // have used values forwarded from the trapping instruction and is not checked.
      if (e1_v && !(e2_v && traps(e2_i)) && !(w_v && traps(w_i))) begin
        if (prog[e1_i].chk_addr_x) begin
          checks++;
          if (addr_x !== prog[e1_i].exp_addr_x) fail("addr_x", e1_i, addr_x, prog[e1_i].exp_addr_x);
          if (addr_x2 !== prog[e1_i].exp_addr_x2) begin
            fail("addr_x2", e1_i, addr_x2, prog[e1_i].exp_addr_x2);
          end
          if (region_x2 !== model_region(prog[e1_i].exp_addr_x2)) begin
            fail("region_x2", e1_i, word_t'(region_x2),
                 word_t'(model_region(prog[e1_i].exp_addr_x2)));
          end
          if (region_x !== model_region(prog[e1_i].exp_addr_x)) begin
            fail("region_x", e1_i, word_t'(region_x), word_t'(model_region(prog[e1_i].exp_addr_x)));
          end
        end
        if (prog[e1_i].chk_addr_y) begin
          checks++;
          if (addr_y !== prog[e1_i].exp_addr_y) fail("addr_y", e1_i, addr_y, prog[e1_i].exp_addr_y);
          if (addr_y2 !== prog[e1_i].exp_addr_y2) begin
            fail("addr_y2", e1_i, addr_y2, prog[e1_i].exp_addr_y2);
          end
          if (region_y2 !== model_region(prog[e1_i].exp_addr_y2)) begin
            fail("region_y2", e1_i, word_t'(region_y2),
                 word_t'(model_region(prog[e1_i].exp_addr_y2)));
          end
          if (region_y !== model_region(prog[e1_i].exp_addr_y)) begin
            fail("region_y", e1_i, word_t'(region_y), word_t'(model_region(prog[e1_i].exp_addr_y)));
          end
        end
        if (prog[e1_i].chk_rd && !prog[e1_i].pred_off) begin
          checks++;
          if (rd_value !== prog[e1_i].exp_rd) fail("arrd", e1_i, rd_value, prog[e1_i].exp_rd);
        end
      end
      // E2 checks: pointer updates for the retire record
      if (e2_v && !(w_v && traps(w_i))) begin
        checks++;
        if (ar_we !== prog[e2_i].exp_we) begin
          fail("ar_we", e2_i, word_t'(ar_we), word_t'(prog[e2_i].exp_we));
        end
        for (int k = 0; k < 2; k++) begin
          if (prog[e2_i].exp_we[k]) begin
            if (ar_idx[k] !== prog[e2_i].exp_idx[k]) begin
              fail("ar_idx", e2_i, word_t'(ar_idx[k]), word_t'(prog[e2_i].exp_idx[k]));
            end
            if (ar_wdata[k] !== prog[e2_i].exp_wdata[k]) begin
              fail("ar_wdata", e2_i, ar_wdata[k], prog[e2_i].exp_wdata[k]);
            end
          end
        end
      end
      // CSR read check
      if ((csr_i >= 0) && (prog[csr_i].kind == K_CSR_RD)) begin
        checks++;
        if (csr_rd_rsp.hit !== prog[csr_i].csr_hit) begin
          fail("csr hit", csr_i, word_t'(csr_rd_rsp.hit), word_t'(prog[csr_i].csr_hit));
        end else if (csr_rd_rsp.hit && (csr_rd_rsp.rdata !== prog[csr_i].csr_data)) begin
          fail("csr rdata", csr_i, csr_rd_rsp.rdata, prog[csr_i].csr_data);
        end
      end
      // Advance: a trap at W drops W, E2 and E1 and restarts after the trapping instruction
      if (trap) begin
        w_v  <= 1'b0;
        e2_v <= 1'b0;
        e1_v <= 1'b0;
        pc   <= w_i + 1;
      end else if (stall) begin
        w_v <= 1'b0;
      end else begin
        w_v  <= e2_v;
        w_i  <= e2_i;
        e2_v <= e1_v;
        e2_i <= e1_i;
        if (csr_i >= 0) begin
          e1_v <= 1'b0;
          pc   <= pc + 1;
        end else if ((pc < prog.size()) && !is_csr(pc) && iss_ok) begin
          e1_v <= 1'b1;
          e1_i <= pc;
          pc   <= pc + 1;
        end else begin
          e1_v <= 1'b0;
        end
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Run
  // -----------------------------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    seed0  = seed;
    pc     = 0;
    e1_v   = 1'b0;
    e2_v   = 1'b0;
    w_v    = 1'b0;
    e1_i   = 0;
    e2_i   = 0;
    w_i    = 0;
    checks = 0;
    errors = 0;
    gen_program();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    wait (pc >= prog.size() && !e1_v && !e2_v && !w_v);
    repeat (4) @(posedge clk);
    $display("tb_od_agu: %0d instructions, %0d checks, %0d errors (seed %0d)", prog.size(), checks,
             errors, seed0);
    if ((errors == 0) && (checks > NumIns)) begin
      $display("TEST PASSED");
      $display("1 passed, 0 failed");
    end else begin
      $display("TEST FAILED");
      $display("0 passed, 1 failed");
    end
    $finish;
  end

endmodule
