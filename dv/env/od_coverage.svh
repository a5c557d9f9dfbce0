// od_coverage: functional coverage of the main path, sampled from retire records (test plan,
// doc/testplan.rst): instruction class per slot, dual-issue pairings in both slot orders, register
// hazards by producer and distance (forwarding distance 1/2/3 in retire groups, load-use, dependent
// neighbours), address-register modes and pointer updates (linear, modulo wrap in both directions,
// bit-reversed), predication (static and dynamic, true and false), branches, exceptions, and the F
// extension (operation, rounding mode, each flag raised, class of each FPR result, FPR dependencies
// by producer and distance). Covergroups go to the coverage file (--coverage-user); the same bins
// are also counted here by name for the summary printed at the end of the test.
class od_coverage extends od_retire_listener;

  typedef od_instr_info::iclass_e iclass_e;

  // Groups of classes for pairings
  localparam int G_ALU = 0;   // RV ALU, SIMD, compare, flag logic (either slot)
  localparam int G_MEM = 1;   // loads, stores, AR loads/stores, dual load (slot 0)
  localparam int G_CTL = 2;   // branches, jumps, BRF (slot 0)
  localparam int G_ARC = 3;   // address-register control (slot 0)
  localparam int G_MUL = 4;   // MUL, DIV (slot 1)
  localparam int G_MAC = 5;   // MAC, accumulator operations (slot 1)
  localparam int G_FP  = 6;   // FP arithmetic (slot 1)
  localparam int G_SER = 7;   // serializing and other (alone)

  // Producer kinds for hazards
  localparam int P_ALU  = 0;
  localparam int P_LOAD = 1;
  localparam int P_MUL  = 2;
  localparam int P_OTH  = 3;

  // F operations (cg_fp)
  localparam int F_ADD = 0;
  localparam int F_SUB = 1;
  localparam int F_MUL = 2;
  localparam int F_DIV = 3;
  localparam int F_SQRT = 4;
  localparam int F_SGNJ = 5;
  localparam int F_MINMAX = 6;
  localparam int F_CMP = 7;
  localparam int F_CLASS = 8;
  localparam int F_CVT_W = 9;
  localparam int F_CVT_S = 10;
  localparam int F_MV_XW = 11;
  localparam int F_MV_WX = 12;
  localparam int F_FMA = 13;
  localparam int F_OTHER = 14;
  // FPR producers (FPR hazards)
  localparam int FP_P_FPU = 0;
  localparam int FP_P_FLW = 1;

  // Pointer update kinds
  localparam int U_LINEAR   = 0;
  localparam int U_MOD      = 1;
  localparam int U_WRAP_FWD = 2;
  localparam int U_WRAP_BWD = 3;
  localparam int U_BITREV   = 4;

  od_ref_adapter   ref_m;
  od_retire_txn    grp[$];
  int              hits[string];
  // last writer of every GPR: retire group, retire sequence and producer kind
  longint          lw_group[32];
  longint          lw_seq[32];
  int              lw_kind[32];
  bit [31:0]       shadow_a[8];
  bit [4:0]        fflags_seen;  // fflags as the records report it
  // last writer of every FPR: retire group and producer kind (-1: none)
  longint          fw_group[32];
  int              fw_kind[32];

  // class x slot: code = iclass * 4 + slot (slot 2 = issued alone), one bin per legal
  // combination (values from the order of od_instr_info::iclass_e); classes of slot 0
  // only pair in slot 0, slot-1 classes in slot 1, serializing instructions always alone
  covergroup cg_class with function sample(int s_code);
    cp_class_slot: coverpoint s_code {
      bins alu_slot0 = {0};
      bins alu_slot1 = {1};
      bins alu_alone = {2};
      bins simd_slot0 = {44};
      bins simd_slot1 = {45};
      bins simd_alone = {46};
      bins cmp_slot0 = {48};
      bins cmp_slot1 = {49};
      bins cmp_alone = {50};
      bins flog_slot0 = {52};
      bins flog_slot1 = {53};
      bins flog_alone = {54};
      bins load_slot0 = {12};
      bins load_alone = {14};
      bins store_slot0 = {16};
      bins store_alone = {18};
      bins branch_slot0 = {20};
      bins branch_alone = {22};
      bins jal_slot0 = {24};
      bins jal_alone = {26};
      bins jalr_slot0 = {28};
      bins jalr_alone = {30};
      bins brf_slot0 = {56};
      bins brf_alone = {58};
      bins arctl_slot0 = {64};
      bins arctl_alone = {66};
      bins arload_slot0 = {72};
      bins arload_alone = {74};
      bins arstore_slot0 = {76};
      bins arstore_alone = {78};
      bins dload_slot0 = {80};
      bins dload_alone = {82};
      bins mul_slot1 = {5};
      bins mul_alone = {6};
      bins div_slot1 = {9};
      bins div_alone = {10};
      bins csr_alone = {34};
      bins system_alone = {38};
      bins fence_alone = {42};
      bins fp_slot1 = {93};
      bins fp_alone = {94};
      bins fpmem_slot0 = {96};
      bins fpmem_alone = {98};
    }
  endgroup

  covergroup cg_pair with function sample(int s_code);
    cp_pair: coverpoint s_code {
      bins alu_alu = {G_ALU * 8 + G_ALU};
      bins alu_mem = {G_ALU * 8 + G_MEM};
      bins mem_alu = {G_MEM * 8 + G_ALU};
      bins alu_ctl = {G_ALU * 8 + G_CTL};
      bins ctl_alu = {G_CTL * 8 + G_ALU};
      bins alu_arc = {G_ALU * 8 + G_ARC};
      bins arc_alu = {G_ARC * 8 + G_ALU};
      bins alu_mul = {G_ALU * 8 + G_MUL};
      bins mul_alu = {G_MUL * 8 + G_ALU};
      bins mem_mul = {G_MEM * 8 + G_MUL};
      bins mul_mem = {G_MUL * 8 + G_MEM};
      bins ctl_mul = {G_CTL * 8 + G_MUL};
      bins mul_ctl = {G_MUL * 8 + G_CTL};
      bins arc_mul = {G_ARC * 8 + G_MUL};
      bins mul_arc = {G_MUL * 8 + G_ARC};
      bins alu_fp = {G_ALU * 8 + G_FP};
      bins fp_alu = {G_FP * 8 + G_ALU};
      bins mem_fp = {G_MEM * 8 + G_FP};
      bins fp_mem = {G_FP * 8 + G_MEM};
      bins ctl_fp = {G_CTL * 8 + G_FP};
      bins fp_ctl = {G_FP * 8 + G_CTL};
      bins arc_fp = {G_ARC * 8 + G_FP};
      bins fp_arc = {G_FP * 8 + G_ARC};
    }
  endgroup

  covergroup cg_hazard with function sample(int s_kind, int s_distance, bit s_adjacent);
    cp_kind: coverpoint s_kind {
      bins alu = {P_ALU};
      bins load = {P_LOAD};
      bins mul = {P_MUL};
    }
    cp_dist: coverpoint s_distance {
      bins d1 = {1};
      bins d2 = {2};
      bins d3 = {3};
    }
    cp_adjacent: coverpoint s_adjacent;
    x_kind_dist: cross cp_kind, cp_dist;
    x_kind_adjacent: cross cp_kind, cp_adjacent;
  endgroup

  // addressing mode x direction (code = mode * 2 + store; 16 = dual load)
  covergroup cg_amode with function sample(int s_code);
    cp_mode_dir: coverpoint s_code {
      bins postm_load = {0};
      bins postm_store = {1};
      bins posti_load = {2};
      bins posti_store = {3};
      bins prem_load = {4};
      bins prem_store = {5};
      bins prei_load = {6};
      bins prei_store = {7};
      bins idxr_load = {8};
      bins idxr_store = {9};
      bins idxi_load = {10};
      bins idxi_store = {11};
      bins dual_load = {16};
    }
  endgroup

  covergroup cg_update with function sample(int s_kind);
    cp_update: coverpoint s_kind {
      bins linear = {U_LINEAR};
      bins modulo = {U_MOD};
      bins wrap_fwd = {U_WRAP_FWD};
      bins wrap_bwd = {U_WRAP_BWD};
      bins bitrev = {U_BITREV};
    }
  endgroup

  covergroup cg_pred with function sample(bit s_dynamic, int s_cond, bit s_inv, bit s_truth);
    cp_dynamic: coverpoint s_dynamic;
    cp_cond: coverpoint s_cond {
      bins z = {1};
      bins s = {2};
      bins v = {3};
      bins p = {4};
    }
    cp_inv: coverpoint s_inv;
    cp_truth: coverpoint s_truth;
    x_kind_truth: cross cp_dynamic, cp_truth;
    x_cond_truth: cross cp_cond, cp_truth;
  endgroup

  // control transfers: code = iclass * 4 + taken * 2 + backward (iclass_e order; a not-taken
  // branch goes forward by definition; jumps are always taken)
  covergroup cg_branch with function sample(int s_code);
    cp_branch: coverpoint s_code {
      bins branch_not_taken = {20};
      bins branch_taken_forward = {22};
      bins branch_taken_backward = {23};
      bins brf_not_taken = {56};
      bins brf_taken_forward = {58};
      bins brf_taken_backward = {59};
      bins jal_forward = {26};
      bins jal_backward = {27};
      bins jalr_forward = {30};
      bins jalr_backward = {31};
    }
  endgroup

  covergroup cg_trap with function sample(int s_cause);
    cp_cause: coverpoint s_cause {
      bins instr_access = {1};
      bins illegal = {2};
      bins breakpoint = {3};
      bins load_misaligned = {4};
      bins load_access = {5};
      bins store_misaligned = {6};
      bins store_access = {7};
      bins ecall_u = {8};
      bins ecall_m = {11};
    }
  endgroup

  // F extension: operation; rounding mode of the rounding operations (0..4 static, 7 dynamic);
  // each flag raised (fflags_wdata of a record whose flags grew); class of the FPR result
  covergroup cg_fp with function sample(int s_op, int s_rm, bit [4:0] s_new, int s_rclass);
    cp_op: coverpoint s_op {
      bins add = {F_ADD};
      bins sub = {F_SUB};
      bins mul = {F_MUL};
      bins div = {F_DIV};
      bins sqrt = {F_SQRT};
      bins sgnj = {F_SGNJ};
      bins minmax = {F_MINMAX};
      bins cmp = {F_CMP};
      bins fclass = {F_CLASS};
      bins cvt_w_s = {F_CVT_W};
      bins cvt_s_w = {F_CVT_S};
      bins mv_x_w = {F_MV_XW};
      bins mv_w_x = {F_MV_WX};
      bins fma = {F_FMA};
    }
    cp_rm: coverpoint s_rm {
      bins rne = {0};
      bins rtz = {1};
      bins rdn = {2};
      bins rup = {3};
      bins rmm = {4};
      bins dyn = {7};
    }
    cp_nv: coverpoint s_new[4] {bins raised = {1};}
    cp_dz: coverpoint s_new[3] {bins raised = {1};}
    cp_of: coverpoint s_new[2] {bins raised = {1};}
    cp_uf: coverpoint s_new[1] {bins raised = {1};}
    cp_nx: coverpoint s_new[0] {bins raised = {1};}
    cp_rclass: coverpoint s_rclass {
      bins neg_inf = {0};
      bins neg_normal = {1};
      bins neg_subnormal = {2};
      bins neg_zero = {3};
      bins pos_zero = {4};
      bins pos_subnormal = {5};
      bins pos_normal = {6};
      bins pos_inf = {7};
      bins snan = {8};
      bins qnan = {9};
    }
  endgroup

  // FPR read after write: producer (FPU, FLW) x distance in retire groups
  covergroup cg_fp_hazard with function sample(int s_kind, int s_distance);
    cp_kind: coverpoint s_kind {
      bins fpu = {FP_P_FPU};
      bins flw = {FP_P_FLW};
    }
    cp_dist: coverpoint s_distance {
      bins d1 = {1};
      bins d2 = {2};
      bins d3 = {3};
      bins d4 = {4};
    }
    x_kind_dist: cross cp_kind, cp_dist;
  endgroup

  function new(od_ref_adapter m);
    ref_m = m;
    cg_class = new;
    cg_pair = new;
    cg_hazard = new;
    cg_amode = new;
    cg_update = new;
    cg_pred = new;
    cg_branch = new;
    cg_trap = new;
    cg_fp = new;
    cg_fp_hazard = new;
    restart();
  endfunction

  // After a reset: new model, no register history
  function void restart();
    for (int i = 0; i < 32; i++) begin
      lw_group[i] = -1;
      lw_seq[i] = -1;
      lw_kind[i] = P_OTH;
    end
    for (int i = 0; i < 8; i++) shadow_a[i] = 32'd0;
    for (int i = 0; i < 32; i++) begin
      fw_group[i] = -1;
      fw_kind[i] = FP_P_FPU;
    end
    fflags_seen = '0;
    grp.delete();
  endfunction

  function void set_model(od_ref_adapter m);
    ref_m = m;
    restart();
  endfunction

  // if/else instead of ?: on strings: Verilator pads both arms of a string ?: to one width
  static function string pick(bit c, string a, string b);
    if (c) return a;
    return b;
  endfunction

  static function string kind_name(int k);
    case (k)
      P_ALU: return "alu";
      P_LOAD: return "load";
      P_MUL: return "mul";
      default: return "other";
    endcase
  endfunction

  static function string update_name(int k);
    case (k)
      U_LINEAR: return "linear";
      U_MOD: return "modulo";
      U_WRAP_FWD: return "wrap_fwd";
      U_WRAP_BWD: return "wrap_bwd";
      default: return "bitrev";
    endcase
  endfunction

  static function string dcond_name(bit [2:0] c);
    case (c)
      3'd1: return "z";
      3'd2: return "s";
      3'd3: return "v";
      default: return "p";
    endcase
  endfunction

  local function void hit(string name);
    if (hits.exists(name)) hits[name]++;
    else hits[name] = 1;
  endfunction

  static function int group_of(od_instr_info i);
    case (i.iclass)
      od_instr_info::IC_ALU, od_instr_info::IC_SIMD, od_instr_info::IC_CMP,
      od_instr_info::IC_FLOG: return G_ALU;
      od_instr_info::IC_LOAD, od_instr_info::IC_STORE, od_instr_info::IC_ARLOAD,
      od_instr_info::IC_ARSTORE, od_instr_info::IC_DLOAD, od_instr_info::IC_FPMEM: return G_MEM;
      od_instr_info::IC_BRANCH, od_instr_info::IC_JAL, od_instr_info::IC_JALR,
      od_instr_info::IC_BRF: return G_CTL;
      od_instr_info::IC_ARCTL: return G_ARC;
      od_instr_info::IC_MUL, od_instr_info::IC_DIV: return G_MUL;
      od_instr_info::IC_MAC, od_instr_info::IC_ACC: return G_MAC;
      od_instr_info::IC_FP: return G_FP;
      default: return G_SER;
    endcase
  endfunction

  static function string group_name(int g);
    case (g)
      G_ALU: return "alu";
      G_MEM: return "mem";
      G_CTL: return "ctl";
      G_ARC: return "arc";
      G_MUL: return "mul";
      G_MAC: return "mac";
      G_FP: return "fp";
      default: return "ser";
    endcase
  endfunction

  local function int producer_kind(od_instr_info i);
    if (i.iclass inside {od_instr_info::IC_LOAD, od_instr_info::IC_ARLOAD,
                         od_instr_info::IC_DLOAD}) return P_LOAD;
    if (i.iclass inside {od_instr_info::IC_MUL, od_instr_info::IC_ACC}) return P_MUL;
    if (i.iclass inside {od_instr_info::IC_ALU, od_instr_info::IC_SIMD, od_instr_info::IC_JAL,
                         od_instr_info::IC_JALR}) return P_ALU;
    return P_OTH;
  endfunction

  // Slots of a retire group, inferred from the steering rules: the older instruction takes the
  // slot its class needs, the younger the other one.
  local function void slots(ref int s[2]);
    od_instr_info::slot_req_e r0;
    od_instr_info::slot_req_e r1;
    if (grp.size() == 1) begin
      r0 = grp[0].info.slot_req();
      s[0] = (r0 == od_instr_info::SLOT_0) ? 0 : ((r0 == od_instr_info::SLOT_1) ? 1 : 2);
      return;
    end
    r0 = grp[0].info.slot_req();
    r1 = grp[1].info.slot_req();
    if (r0 == od_instr_info::SLOT_0) s[0] = 0;
    else if (r0 == od_instr_info::SLOT_1) s[0] = 1;
    else s[0] = (r1 == od_instr_info::SLOT_0) ? 1 : 0;
    s[1] = 1 - s[0];
  endfunction

  local function void sample_hazards(od_retire_txn t);
    od_instr_info i;
    i = t.info;
    for (int r = 1; r < 32; r++) begin
      if (i.reads(r[4:0]) && lw_group[r] >= 0) begin
        longint dg;
        bit adj;
        dg = longint'(t.group) - lw_group[r];
        adj = (longint'(t.seq) - lw_seq[r]) == 1;
        if (dg >= 0 && dg <= 3 && lw_kind[r] != P_OTH) begin
          cg_hazard.sample(lw_kind[r], int'(dg), adj);
          hit($sformatf("hazard.%s.d%0d%s", kind_name(lw_kind[r]), dg,
                        pick(adj, ".adjacent", "")));
        end
      end
    end
    if (!t.rec.trap && !t.rec.pred_off) begin
      if (t.rec.gpr_we && t.rec.gpr_waddr != 0) begin
        lw_group[t.rec.gpr_waddr] = longint'(t.group);
        lw_seq[t.rec.gpr_waddr] = longint'(t.seq);
        lw_kind[t.rec.gpr_waddr] = producer_kind(i);
      end
      if (t.rec.gpr2_we && t.rec.gpr2_waddr != 0) begin
        lw_group[t.rec.gpr2_waddr] = longint'(t.group);
        lw_seq[t.rec.gpr2_waddr] = longint'(t.seq);
        lw_kind[t.rec.gpr2_waddr] = P_LOAD;
      end
    end
  endfunction

  // Step of the pointer update an AR instruction asks for
  local function bit [31:0] ar_step(od_instr_info i, int ar);
    bit [31:0] m;
    int size;
    bit [5:0] off6;
    m = ref_m.csr(12'h818 + 12'(ar));
    case (i.iclass)
      od_instr_info::IC_DLOAD: return m;
      od_instr_info::IC_ARCTL: return {{22{i.raw[24]}}, i.raw[24:15]};
      default: begin
        size = (i.raw[13:12] == 2'b00 || i.raw[14:12] == 3'b011) ? 1 :
               ((i.raw[14:12] inside {3'b001, 3'b101, 3'b110}) ? 2 : 4);
        off6 = (i.iclass == od_instr_info::IC_ARSTORE) ? {i.raw[26], i.raw[11:7]} :
                                                         {i.raw[26], i.raw[24:20]};
        if (i.amode inside {0, 2}) return m;
        return {{26{off6[5]}}, off6} * size;
      end
    endcase
  endfunction

  local function void sample_ar(od_retire_txn t);
    od_instr_info i;
    i = t.info;
    if (t.rec.trap || t.rec.pred_off) return;
    if (i.iclass inside {od_instr_info::IC_ARLOAD, od_instr_info::IC_ARSTORE}) begin
      cg_amode.sample(i.amode * 2 + int'(i.iclass == od_instr_info::IC_ARSTORE));
      hit($sformatf("amode.%0d.%s", i.amode, pick(i.iclass == od_instr_info::IC_ARSTORE, "st",
                                                    "ld")));
    end else if (i.iclass == od_instr_info::IC_DLOAD) begin
      cg_amode.sample(16);
      hit("amode.dual");
    end
    for (int k = 0; k < 2; k++) begin
      // pointer updates of accesses and ARADDI (ARWR sets a pointer, it does not step it)
      if (t.rec.ar_we[k] && (i.iclass != od_instr_info::IC_ARCTL || i.raw[26:25] == 2'b10))
      begin
        int ar;
        bit [31:0] old_a;
        bit [31:0] s;
        bit [31:0] delta;
        int kind;
        bit [31:0] armode;
        ar = int'(t.rec.ar_idx[k]);
        armode = ref_m.csr(12'h808);
        old_a = shadow_a[ar];
        s = ar_step(i, ar);
        delta = t.rec.ar_wdata[k] - old_a;
        if (armode[ar]) kind = U_BITREV;
        else if (ref_m.csr(12'h828 + 12'(ar)) == 32'd0) kind = U_LINEAR;
        else if (delta == s) kind = U_MOD;
        else kind = s[31] ? U_WRAP_BWD : U_WRAP_FWD;
        cg_update.sample(kind);
        hit({"update.", update_name(kind)});
      end
    end
    for (int a = 0; a < 8; a++) shadow_a[a] = ref_m.csr(12'h810 + 12'(a));
  endfunction

  local function void sample_pred(od_retire_txn t);
    od_instr_info i;
    bit truth;
    i = t.info;
    if (i.pred_kind == od_instr_info::PK_NONE || t.rec.trap) return;
    if (i.iclass == od_instr_info::IC_BRF) truth = (t.rec.next_pc != t.rec.pc + 32'd4);
    else truth = !t.rec.pred_off;
    cg_pred.sample(i.pred_kind == od_instr_info::PK_DYNAMIC, int'(i.pred[2:0]), i.pred[3],
                   truth);
    if (i.pred_kind == od_instr_info::PK_DYNAMIC)
      hit({"pred.dynamic.", dcond_name(i.pred[2:0]), pick(truth, ".true", ".false")});
    else hit({"pred.static", pick(truth, ".true", ".false")});
  endfunction

  local function void sample_branch(od_retire_txn t);
    od_instr_info i;
    bit [31:0] len;
    bit taken;
    i = t.info;
    if (t.rec.trap) return;
    if (!(i.iclass inside {od_instr_info::IC_BRANCH, od_instr_info::IC_BRF,
                           od_instr_info::IC_JAL, od_instr_info::IC_JALR})) return;
    len = t.rec.rvc ? 32'd2 : 32'd4;
    taken = t.rec.next_pc != t.rec.pc + len;
    cg_branch.sample(int'(i.iclass) * 4 + int'(taken) * 2 + int'(t.rec.next_pc < t.rec.pc));
    hit({"branch.", i.class_name(), pick(taken, ".taken", ".not_taken"),
         pick(t.rec.next_pc < t.rec.pc, ".backward", ".forward")});
  endfunction

  // IEEE 754 class of a binary32 value in FCLASS bit order (0 -inf ... 9 quiet NaN)
  static function int fp_class(bit [31:0] v);
    bit neg;
    neg = v[31];
    if (v[30:23] == 8'hff) begin
      if (v[22:0] == '0) return neg ? 0 : 7;
      return v[22] ? 9 : 8;
    end
    if (v[30:23] == 8'h00) begin
      if (v[22:0] == '0) return neg ? 3 : 4;
      return neg ? 2 : 5;
    end
    return neg ? 1 : 6;
  endfunction

  static function int fp_op(bit [31:0] raw);
    if (raw[6:0] != 7'b1010011) return F_FMA;
    case (raw[31:27])
      5'b00000: return F_ADD;
      5'b00001: return F_SUB;
      5'b00010: return F_MUL;
      5'b00011: return F_DIV;
      5'b01011: return F_SQRT;
      5'b00100: return F_SGNJ;
      5'b00101: return F_MINMAX;
      5'b10100: return F_CMP;
      5'b11000: return F_CVT_W;
      5'b11010: return F_CVT_S;
      5'b11100: return raw[12] ? F_CLASS : F_MV_XW;
      5'b11110: return F_MV_WX;
      default: return F_OTHER;
    endcase
  endfunction

  static function string fp_op_name(int op);
    case (op)
      F_ADD: return "add";
      F_SUB: return "sub";
      F_MUL: return "mul";
      F_DIV: return "div";
      F_SQRT: return "sqrt";
      F_SGNJ: return "sgnj";
      F_MINMAX: return "minmax";
      F_CMP: return "cmp";
      F_CLASS: return "class";
      F_CVT_W: return "cvt_w_s";
      F_CVT_S: return "cvt_s_w";
      F_MV_XW: return "mv_x_w";
      F_MV_WX: return "mv_w_x";
      F_FMA: return "fma";
      default: return "other";
    endcase
  endfunction

  local function void sample_fp(od_retire_txn t);
    od_instr_info i;
    int op;
    int rm;
    bit [4:0] raised;
    int rclass;
    i = t.info;
    if (t.rec.trap) return;
    // FPR reads: rs1, rs2 (and rs3) of FPU instructions, the store data of FSW
    if (i.iclass inside {od_instr_info::IC_FP, od_instr_info::IC_FPMEM}) begin
      bit [4:0] fr[3];
      int n;
      n = 0;
      if (i.iclass == od_instr_info::IC_FP && i.raw[6:0] != 7'b1010011) begin
        fr[0] = i.raw[19:15];
        fr[1] = i.raw[24:20];
        fr[2] = i.raw[31:27];
        n = 3;
      end else if (i.iclass == od_instr_info::IC_FP) begin
        // rs1 is a GPR for FCVT.S.W(U) and FMV.W.X; rs2 is an FPR for the two-operand forms
        if (!(i.raw[31:27] inside {5'b11010, 5'b11110})) begin
          fr[n] = i.raw[19:15];
          n++;
        end
        if (i.raw[31:27] inside {5'b00000, 5'b00001, 5'b00010, 5'b00011, 5'b00100, 5'b00101,
                                 5'b10100}) begin
          fr[n] = i.raw[24:20];
          n++;
        end
      end else if (!i.rvc && i.raw[6:0] == 7'b0100111) begin
        fr[0] = i.raw[24:20];
        n = 1;
      end
      for (int k = 0; k < n; k++) begin
        if (fw_group[fr[k]] >= 0) begin
          longint dg;
          dg = longint'(t.group) - fw_group[fr[k]];
          if (dg >= 1 && dg <= 4) begin
            cg_fp_hazard.sample(fw_kind[fr[k]], int'(dg));
            hit($sformatf("fp_hazard.%s.d%0d", pick(fw_kind[fr[k]] == FP_P_FLW, "flw", "fpu"),
                          dg));
          end
        end
      end
    end
    if (t.rec.fpr_we) begin
      fw_group[t.rec.fpr_waddr] = longint'(t.group);
      fw_kind[t.rec.fpr_waddr] = (i.iclass == od_instr_info::IC_FPMEM) ? FP_P_FLW : FP_P_FPU;
    end
    if (t.rec.csr_we && t.rec.csr_addr inside {12'h001, 12'h003}) begin
      fflags_seen = t.rec.csr_wdata[4:0];
    end
    if (i.iclass != od_instr_info::IC_FP || !t.rec.fflags_we) return;
    op = fp_op(i.raw);
    rm = (op inside {F_ADD, F_SUB, F_MUL, F_DIV, F_SQRT, F_CVT_W, F_CVT_S, F_FMA}) ?
         int'(i.raw[14:12]) : 8;
    raised = t.rec.fflags_wdata & ~fflags_seen;
    fflags_seen = t.rec.fflags_wdata;
    rclass = t.rec.fpr_we ? fp_class(t.rec.fpr_wdata) : 10;
    cg_fp.sample(op, rm, raised, rclass);
    hit({"fp.", fp_op_name(op)});
    if (rm != 8) hit($sformatf("fp.%s.rm%0d", fp_op_name(op), rm));
    for (int b = 0; b < 5; b++) begin
      if (raised[b]) hit($sformatf("fp.flag%0d", b));
    end
    if (rclass != 10) hit($sformatf("fp.result_class%0d", rclass));
  endfunction

  virtual function void write(od_retire_txn t);
    grp.push_back(t);
    sample_fp(t);
    sample_hazards(t);
    sample_ar(t);
    sample_pred(t);
    sample_branch(t);
    if (t.rec.trap) begin
      cg_trap.sample(int'(t.rec.trap_cause));
      hit($sformatf("trap.cause%0d", t.rec.trap_cause));
    end
  endfunction

  virtual function void group_done(longint unsigned cycle);
    int s[2];
    slots(s);
    foreach (grp[k]) begin
      cg_class.sample(int'(grp[k].info.iclass) * 4 + ((grp.size() == 1) ? 2 : s[k]));
      hit({"class.", grp[k].info.class_name(),
           pick(grp.size() == 1, ".alone", pick(s[k] == 0, ".slot0", ".slot1"))});
    end
    if (grp.size() == 2) begin
      int g0;
      int g1;
      g0 = group_of(grp[0].info);
      g1 = group_of(grp[1].info);
      cg_pair.sample(g0 * 8 + g1);
      hit($sformatf("pair.%s_%s", group_name(g0), group_name(g1)));
    end
    grp.delete();
  endfunction

  function void report();
    $display("COVERAGE %0d distinct bins hit (full data in the coverage file)", hits.num());
    foreach (hits[k]) $display("  COV %-40s %0d", k, hits[k]);
  endfunction

endclass
