// od_fetch: F1 and F2 of the front end: next fetch address, branch prediction, ITCM and AXI line
// requests, and the line write into the align unit's fetch queue. Specification: doc/fetch.rst.
// F1: next-PC priority boot > trap/return/debug redirect > handler > E1 mispredict > refetch >
// loop back edge > F2 predicted target > held/sequential; prediction (od_bpred), loop-end lookup;
// loop-buffer lookup of every registered candidate; one line request per cycle (ITCM fetch port,
// read suppressed on a loop-buffer hit, or the line-request interface) when the queue has room.
// F2: taken decision of od_bpred and the loop-end state (registered) steers F1 in the same
// cycle; ITCM lines (bank or loop buffer) are written at the end of F2, AXI lines (uncached from
// the BIU, cached from od_icache) when their in-order responses arrive. A prediction or loop end
// that splits a 32-bit instruction refetches.
// Vector read (REDIR_VECTOR): F1 reads the vector word's ITCM line, then waits; F2 selects the
// word (not PMP-checked), pulses vec_done_o and registers it as the next cycle's handler redirect.
// PMP: od_pmp checks the F1 line (two 4-byte words, registered into F2) with the fetch privilege
// (pmp_priv_o: machine mode after a trap or vector redirect); denied words are fault words with
// zero data, an AXI line whose needed words are all denied is a fault line without a request.
// Latency: a redirect valid in cycle t is fetched in F1 in cycle t; the line is written at the
// end of t+1 (ITCM). Handshakes: ITCM req/gnt (gnt from registered arbiter state, rdata one cycle
// after), line and cache requests valid/ready (may change while not accepted), responses valid
// only, one class of AXI request live at a time; responses of uncached requests made before a
// redirect are dropped by counting, the cache discards cached ones (ic_kill_o).
module od_fetch #(
    parameter  od_pkg::od_cfg_t Cfg        = od_pkg::OD_CFG_NPU_CONTROL,
    parameter  type             itcm_req_t = od_pkg::od_itcm_fetch_req_t,
    parameter  type             itcm_rsp_t = od_pkg::od_itcm_fetch_rsp_t,
    parameter  type             line_req_t = od_pkg::od_line_req_t,
    parameter  type             line_rsp_t = od_pkg::od_line_rsp_t,
    // F1 sources looked up in the loop buffer: trap, handler, mispredict, refetch, loop,
    // prediction, held
    localparam int unsigned     NumLbCand  = 7
) (
    // Clock and reset
    input logic clk_i,  // core clock
    input logic rst_ni,  // asynchronous reset, active low
    // Fetch addresses are halfword aligned and every redirect cause but REDIR_VECTOR is handled
    // alike, so bit 0 of the boot address, bit 0 of the PCs and the mispredict cause are not used.
    /* verilator lint_off UNUSEDSIGNAL */
    // Boot
    input logic [31:0] boot_addr_i,  // first fetch address after reset
    // Redirects (registered at their source)
    input od_pkg::od_redirect_t redirect_trap_i,  // trap, return, FENCE.I, debug, loop skip
    input od_pkg::od_redirect_t redirect_br_i,  // E1 mispredict
    /* verilator lint_on UNUSEDSIGNAL */
    // Prediction
    input od_pkg::od_bp_update_t bp_update_i,  // E1 resolution, one cycle per instruction
    input logic static_pred_i,  // odcfg[0]: static prediction mode
    // ITCM fetch port
    output itcm_req_t itcm_req_o,  // F1 line request
    input itcm_rsp_t itcm_rsp_i,  // grant (F1) and data (F2)
    // Line-request interface to the BIU
    output line_req_t line_req_o,  // F1 line request
    input logic line_req_ready_i,  // the request is taken
    input line_rsp_t line_rsp_i,  // in-order response
    // Instruction cache (od_icache): class of an AXI line, requests of cached lines
    input logic ic_en_i,  // odicctl.EN (register)
    input od_icache_pkg::od_ic_nc_t ic_nc_i,  // non-cacheable window (registers)
    output od_pkg::od_ic_req_t ic_req_o,  // F1 request of a cached line
    input logic ic_req_ready_i,  // the cache takes it
    // cached lines are never paired here (doc/fetch.rst, Line pairs): data2/err2 are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input od_pkg::od_ic_rsp_t ic_rsp_i,  // in-order response
    /* verilator lint_on UNUSEDSIGNAL */
    output logic ic_kill_o,  // kill_f2: earlier cached requests are discarded
    // Line write to od_align
    output logic fl_valid_o,  // a line is written to the fetch queue
    output od_pkg::line_addr_t fl_addr_o,  // line address
    output logic [1:0] fl_start_o,  // first valid halfword
    output logic [1:0] fl_end_o,  // last valid halfword
    output logic [63:0] fl_data_o,  // line data (zero in faulting words)
    output logic [1:0] fl_fault_o,  // [k]: instruction access fault on bytes 4k..4k+3
    output logic fl_taken_o,  // the instruction ending the line is taken
    output logic [31:0] fl_target_o,  // its predicted target
    output logic [1:0] fl_loop_end_o,  // loop back edge marks (L1, L0)
    output logic fl2_valid_o,  // the second line of a pair is written after the first
    output logic [63:0] fl2_data_o,  // its data (halfword 0 is its only valid halfword)
    output logic [1:0] fl2_fault_o,  // its fault words
    input logic [2:0] fq_count_i,  // lines in the fetch queue (registered)
    // Hardware loops (od_hwloop; registered there)
    input logic [od_pkg::NUM_HWLOOP-1:0] hwl_arm_i,  // next end takes the back edge
    input logic [od_pkg::NUM_HWLOOP-1:0][31:1] hwl_start_i,  // loop start
    input logic [od_pkg::NUM_HWLOOP-1:0][31:1] hwl_last_i,  // last parcel, end - 2
    output logic [od_pkg::NUM_HWLOOP-1:0] hwl_edge_o,  // F2 takes a back edge
    output logic [od_pkg::NUM_HWLOOP-1:0] hwl_undo_o,  // the refetch discards it
    // Loop buffer lookup (F1) and data (F2)
    output od_pkg::line_addr_t [NumLbCand-1:0] lk_cand_o,  // registered F1 candidates
    output logic [NumLbCand-1:0] lk_sel_o,  // candidate in F1 (one-hot or 0)
    output od_pkg::line_addr_t lk_line_o,  // F1 line address
    output logic lk_fire_o,  // F1 fires
    input logic lk_hit_i,  // the F1 line is in the buffer
    output logic lk_pair_o,  // F1 fetches a pair (the line after lk_line_o as well)
    input logic lk_hit2_i,  // the second line is in the buffer
    output logic lb_f2_kill_o,  // the F2 line is discarded
    output logic lb_f2_fault_o,  // the F2 ITCM line has an uncorrectable ECC word: not allocated
    output logic [od_pkg::FETCH_W-1:0] lb_f2_wdata_o,  // ITCM data of the F2 line
    input logic lb_f2_hit_i,  // the F2 line comes from the buffer
    input logic [od_pkg::FETCH_W-1:0] lb_f2_rdata_i,  // its data
    input logic lb_f2_hit2_i,  // the second line of the F2 pair comes from the buffer
    input logic [od_pkg::FETCH_W-1:0] lb_f2_rdata2_i,  // its data
    // Interrupt vector read
    output logic vec_done_o,  // F2 holds the vector line: the word is read
    output logic vec_valid_o,  // handler redirect valid (an F1 source this cycle)
    output logic [31:0] vec_pc_o,  // handler address (vector word, bit 0 cleared)
    // PMP check of the F1 line (od_pmp fetch port, combinational)
    input logic [1:0] priv_i,  // current privilege (od_csr), 11 machine, 00 user
    output od_pkg::line_addr_t pmp_line_o,  // F1 line address
    output logic [1:0] pmp_priv_o,  // privilege the F1 line is checked with
    input logic [1:0] pmp_allow_i,  // [k]: bytes 4k..4k+3 of the F1 line may be executed
    // Events
    output logic itcm_read_o  // one pulse per ITCM line read from the bank
);

  import od_pkg::*;

  localparam int unsigned FqLines = Cfg.fq_lines;
  localparam int unsigned MaxOut = Cfg.axim_rd_outstanding;
  localparam int unsigned OutW = $clog2(MaxOut + 1);
  localparam int unsigned RoomW = OutW + 2;

  localparam logic [OutW-1:0] OutMax = OutW'(MaxOut);
  localparam logic [RoomW-1:0] RoomFull = RoomW'(FqLines);

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_fetch: illegal configuration");
  end
  if (FqLines != 4) begin : g_check_fq
    $error("od_fetch: Cfg.fq_lines must be 4");
  end

  // -----------------------------------------------------------------------------------------------
  // Types
  // -----------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    SRC_ITCM  = 2'd0,  // ITCM fetch port, data in F2
    SRC_AXI   = 2'd1,  // line-request interface, data with the response
    SRC_FAULT = 2'd2   // not executable: fault line without a request
  } fetch_src_e;

  // What the queue write needs about a line besides its data
  typedef struct packed {
    line_addr_t  addr;
    logic [1:0]  start;   // first valid halfword
    logic        taken;   // predicted taken at pos
    logic [1:0]  pos;     // halfword index of the predicted branch's last parcel
    logic [31:1] target;  // predicted target
    logic [1:0]  loop;    // the taken transfer at pos is the back edge of loop i
    logic [1:0]  allow;   // PMP: word k of the line may be executed
  } line_meta_t;

  // -----------------------------------------------------------------------------------------------
  // Redirect and kill conditions (all registered at their source)
  // -----------------------------------------------------------------------------------------------
  logic boot_q;  // first cycle after reset
  logic refetch_q;  // an inconsistent prediction was written last cycle
  logic flush_ext;  // external redirect: the fetch queue is flushed as well
  logic kill_f2;  // F2 and in-flight AXI responses are discarded

  assign flush_ext = redirect_trap_i.valid || redirect_br_i.valid;
  assign kill_f2   = flush_ext || refetch_q;

  // -----------------------------------------------------------------------------------------------
  // F2 registers (loaded when F1 fires)
  // -----------------------------------------------------------------------------------------------
  logic                        f2_valid_q;
  logic       [          31:1] f2_pc_q;
  fetch_src_e                  f2_src_q;
  logic       [NUM_HWLOOP-1:0] f2_endm_q;  // the line holds the last parcel of loop i
  logic       [           1:0] f2_allow_q;  // PMP result of the F2 line, per word
  logic                        f2_pair_q;  // F2 holds a pair: the next line was read too

  // -----------------------------------------------------------------------------------------------
  // F2 taken decision of od_bpred (registered inputs only; instance below)
  // -----------------------------------------------------------------------------------------------
  logic                        f2_live;  // F2 holds a line that is kept
  logic                        f2_taken;  // the line in F2 is predicted taken at f2_pos
  logic       [           1:0] f2_pos;  // halfword index of the predicted last parcel
  logic       [          31:1] f2_target;

  assign f2_live = f2_valid_q && !kill_f2;

  // -----------------------------------------------------------------------------------------------
  // Interrupt vector read. vec_pend_q: a REDIR_VECTOR arrived and its line has not been fetched
  // (F1 retries it from f1_pc_q as the held address); f2_vec_q: the F2 line is the vector line.
  // While F2 holds the vector line F1 waits (no room), so the handler redirect of the next cycle
  // finds F2 and the fetch queue empty. Every other registered redirect cancels the read.
  // -----------------------------------------------------------------------------------------------
  logic        vec_redir;  // a REDIR_VECTOR redirect is in F1 this cycle
  logic        vec_f1;  // the F1 line is a vector line
  logic        f2_vec_q;  // the F2 line is the vector line
  logic        vec_pend_q;  // the vector line is still to be fetched
  logic        vec_wait;  // F2 holds a live vector line: F1 does not fire
  logic        vec_q;  // handler redirect valid (this cycle's F1 source)
  logic [31:1] vec_pc_q;  // handler address
  logic [31:1] vec_word;  // vector word selected from the F2 line (bit 0 is ignored)
  logic [63:0] itcm_f2_data;  // the F2 ITCM line, from the bank or the loop buffer

  assign vec_redir = redirect_trap_i.valid && (redirect_trap_i.cause == REDIR_VECTOR);
  assign vec_f1    = vec_redir || (vec_pend_q && !flush_ext);
  assign vec_wait  = f2_valid_q && f2_vec_q && !kill_f2;

  // -----------------------------------------------------------------------------------------------
  // F2 loop back edge (registered end matches, arm bits and loop registers only). Among the armed
  // loops that end in the line the one ending first wins, loop 0 on the same position. A BTB
  // prediction at or before that position comes first in program order (or is the last
  // instruction of the body, whose taken transfer leaves the loops alone): no back edge then.
  // -----------------------------------------------------------------------------------------------
  logic [NUM_HWLOOP-1:0] lp_armed;  // armed loop ends in the F2 line
  logic [NUM_HWLOOP-1:0] lp_win;  // one-hot: the loop whose end comes first
  logic [           1:0] lp_pos;  // its end position in the line
  logic                  f2_loop;  // the F2 line takes the back edge of lp_win at lp_pos
  logic                  f2_pred;  // the F2 line takes the BTB prediction
  logic [          31:1] lp_target;  // loop start of lp_win

  assign lp_armed = f2_endm_q & hwl_arm_i;

  always_comb begin
    lp_win = '0;
    if (lp_armed[0] && (!lp_armed[1] || (hwl_last_i[0][2:1] <= hwl_last_i[1][2:1]))) begin
      lp_win[0] = 1'b1;
    end else if (lp_armed[1]) begin
      lp_win[1] = 1'b1;
    end
  end

  assign lp_pos     = lp_win[1] ? hwl_last_i[1][2:1] : hwl_last_i[0][2:1];
  assign lp_target  = lp_win[1] ? hwl_start_i[1] : hwl_start_i[0];
  assign f2_loop    = f2_valid_q && (lp_win != '0) && !(f2_taken && (f2_pos <= lp_pos));
  assign f2_pred    = f2_taken && !f2_loop;

  assign hwl_edge_o = (f2_live && f2_loop) ? lp_win : '0;

  // -----------------------------------------------------------------------------------------------
  // F1 address select (one-hot priority over registered sources). The two redirect ports arrive
  // from registers of other units, late in the cycle as seen from here: they select only in the
  // last level of the address multiplexer, and the decodes that follow the F1 address are made
  // for each of them and for the internal sources in parallel and selected with the same select
  // (F1 groups below).
  // -----------------------------------------------------------------------------------------------
  // The sources after F1_BOOT are, in this order, the loop-buffer lookup candidates.
  typedef enum logic [2:0] {
    F1_BOOT,
    F1_TRAP,
    F1_VEC,
    F1_BR,
    F1_REFETCH,
    F1_LOOP,
    F1_PRED,
    F1_SEQ
  } f1_sel_e;

  localparam int unsigned NumF1Src = 8;

  logic [        31:1] f1_pc_q;  // held or sequential address
  logic [        31:1] refetch_pc_q;  // halfword after the inconsistent position
  logic [NumF1Src-1:0] int_sel;  // internal sources only (registered state): one-hot
  logic [        31:1] int_addr;  // address of the internal source
  logic                sel_trap;  // F1 takes redirect_trap_i
  logic                sel_br;  // F1 takes redirect_br_i
  // f1_sel[F1_BOOT] is read by the assertions only (the boot address is selected by int_sel)
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumF1Src-1:0] f1_sel;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [        31:1] f1_addr;

  // Internal sources in priority order: boot, handler redirect of a vector read, refetch,
  // hardware-loop back edge, predicted target, held/sequential.
  always_comb begin
    int_sel = '0;
    if (boot_q) begin
      int_sel[F1_BOOT] = 1'b1;
    end else if (vec_q) begin
      int_sel[F1_VEC] = 1'b1;
    end else if (refetch_q) begin
      int_sel[F1_REFETCH] = 1'b1;
    end else if (f2_loop) begin
      int_sel[F1_LOOP] = 1'b1;
    end else if (f2_pred) begin
      int_sel[F1_PRED] = 1'b1;
    end else begin
      int_sel[F1_SEQ] = 1'b1;
    end
  end

  always_comb begin
    int_addr = f1_pc_q;
    unique case (1'b1)
      int_sel[F1_BOOT]:    int_addr = boot_addr_i[31:1];
      int_sel[F1_VEC]:     int_addr = vec_pc_q;
      int_sel[F1_REFETCH]: int_addr = refetch_pc_q;
      int_sel[F1_LOOP]:    int_addr = lp_target;
      int_sel[F1_PRED]:    int_addr = f2_target;
      int_sel[F1_SEQ]:     int_addr = f1_pc_q;
      default:             int_addr = f1_pc_q;
    endcase
  end

  // Priority boot > od_trap's redirect > handler redirect > E1 mispredict > the rest: the trap
  // redirect yields to boot only, the mispredict to boot, the trap redirect and the handler
  // redirect, and every internal source after the handler redirect to both ports.
  assign sel_trap = redirect_trap_i.valid && !boot_q;
  assign sel_br   = redirect_br_i.valid && !redirect_trap_i.valid && !boot_q && !vec_q;

  always_comb begin
    f1_sel          = int_sel & ~{NumF1Src{flush_ext}};
    f1_sel[F1_BOOT] = int_sel[F1_BOOT];
    f1_sel[F1_TRAP] = sel_trap;
    f1_sel[F1_VEC]  = int_sel[F1_VEC] && !redirect_trap_i.valid;
    f1_sel[F1_BR]   = sel_br;
  end

  // -----------------------------------------------------------------------------------------------
  // F1 groups: od_trap's redirect, the E1 mispredict and the internal sources. Each group's
  // address is decoded on its own (ITCM and AXI region, the non-cacheable window, the address
  // part of the pair condition, the ITCM index of the next line), and the group select is an
  // AND-OR at the end, so a redirect port reaches the F1 requests through the select and a few
  // gates only.
  // -----------------------------------------------------------------------------------------------
  localparam int unsigned GrpTrap = 0;
  localparam int unsigned GrpBr = 1;
  localparam int unsigned GrpInt = 2;
  localparam int unsigned NumGrp = 3;
  // ITCM line index width: a pair keeps the next line inside the ITCM, so its address differs
  // from the F1 line in these bits only
  localparam int unsigned ItcmLineW = $clog2(Cfg.itcm_bytes) - 3;

  typedef struct packed {
    logic                 itcm;     // ITCM region
    logic                 axi;      // AXI region (outside the TCMs and the core-local region)
    logic                 nc;       // in the non-cacheable window of the instruction cache
    logic                 pair_ok;  // at halfword 3 of an ITCM line whose successor may be paired
    logic [ItcmLineW-1:0] idx2;     // ITCM line index of the next line
  } f1_dec_t;

  logic       [    NumGrp-1:0][31:1] grp_addr;
  logic       [    NumGrp-1:0]       grp_sel;  // one-hot
  f1_dec_t    [    NumGrp-1:0]       grp_dec;
  f1_dec_t                           f1_dec;  // the decode of f1_addr
  logic       [NUM_HWLOOP-1:0]       lp_end0;  // armed loop i ends at halfword 0 of its line
  line_addr_t [NUM_HWLOOP-1:0]       lp_prev_line;  // the line before loop i's last line

  assign grp_addr[GrpTrap] = redirect_trap_i.pc[31:1];
  assign grp_addr[GrpBr]   = redirect_br_i.pc[31:1];
  assign grp_addr[GrpInt]  = int_addr;
  assign grp_sel[GrpTrap]  = sel_trap;
  assign grp_sel[GrpBr]    = sel_br;
  assign grp_sel[GrpInt]   = !sel_trap && !sel_br;

  // From registers: a pair is not fetched when an armed loop ends at halfword 0 of the next line
  // (its back edge is taken by the next fetch of that line, which the pair would skip).
  always_comb begin
    for (int unsigned i = 0; i < NUM_HWLOOP; i++) begin
      lp_end0[i]      = hwl_arm_i[i] && (hwl_last_i[i][2:1] == 2'd0);
      lp_prev_line[i] = hwl_last_i[i][31:3] - 29'd1;
    end
  end

  always_comb begin
    for (int unsigned g = 0; g < NumGrp; g++) begin
      od_region_e region;
      logic       lp_block;  // an armed loop ends at halfword 0 of the next line
      lp_block = 1'b0;
      for (int unsigned i = 0; i < NUM_HWLOOP; i++) begin
        lp_block |= lp_end0[i] && (grp_addr[g][31:3] == lp_prev_line[i]);
      end
      region = addr_region(Cfg, {grp_addr[g], 1'b0});
      grp_dec[g].itcm = (region == REGION_ITCM);
      grp_dec[g].axi = (region == REGION_AXI);
      grp_dec[g].nc = ic_nc_i.en && (((grp_addr[g][31:5] ^ ic_nc_i.base) & ic_nc_i.mask) == '0);
      grp_dec[g].pair_ok = (grp_addr[g][2:1] == 2'd3) && grp_dec[g].itcm &&
                           (grp_addr[g][3+:ItcmLineW] != '1) && !lp_block;
      grp_dec[g].idx2 = grp_addr[g][3+:ItcmLineW] + ItcmLineW'(1);
    end
  end

  always_comb begin
    f1_addr = '0;
    f1_dec  = '0;
    for (int unsigned g = 0; g < NumGrp; g++) begin
      f1_addr |= grp_addr[g] & {31{grp_sel[g]}};
      f1_dec |= grp_dec[g] & {$bits(f1_dec_t) {grp_sel[g]}};
    end
  end

  // -----------------------------------------------------------------------------------------------
  // F1 source and room (registered counts; a redirect frees everything it discards)
  // -----------------------------------------------------------------------------------------------
  logic       [ OutW-1:0] unc_q;  // uncached requests without a response (live or dropped)
  logic       [ OutW-1:0] cq_q;  // cached requests in the cache's queue (live)
  logic       [ OutW-1:0] drop_q;  // uncached responses still to be discarded
  logic                   out_room;  // the F1 line's class may have one more outstanding
  logic       [ OutW-1:0] live;  // AXI requests that will write the queue
  logic       [ OutW-1:0] meta_count;  // AXI lines accepted, kept and past F2
  logic       [ OutW-1:0] live_eff;
  logic       [ OutW-1:0] live_int;  // live AXI lines unless a redirect port discards them
  logic       [      1:0] f2_line_eff;  // lines F2 will write (two for a pair)
  logic                   vec_wait_int;  // vec_wait unless a redirect port discards F2
  logic       [RoomW-1:0] reserved;
  logic                   room;
  logic                   room2;  // room for the two lines of a pair
  fetch_src_e             f1_src;

  // Live AXI lines: in F2 or waiting in the FIFO for their response (unc_q - drop_q + cq_q).
  assign live = meta_count + OutW'(f2_valid_q && (f2_src_q == SRC_AXI));
  assign live_eff = kill_f2 ? '0 : live;
  // The room is counted as without a redirect port (the refetch discards F2 and the live AXI
  // lines); a redirect port discards the queue as well, so F1 has room for a pair then.
  assign f2_line_eff = (f2_valid_q && (f2_src_q != SRC_AXI) && !refetch_q) ?
                       (f2_pair_q ? 2'd2 : 2'd1) : 2'd0;
  assign live_int = refetch_q ? '0 : live;
  assign reserved = RoomW'(fq_count_i) + RoomW'(f2_line_eff) + RoomW'(live_int);
  assign vec_wait_int = f2_valid_q && f2_vec_q && !refetch_q;
  assign room = flush_ext || ((reserved < RoomFull) && !vec_wait_int);
  assign room2 = flush_ext || ((reserved + RoomW'(1) < RoomFull) && !vec_wait_int);

  // Class of an AXI line (doc/icache.rst, Integration): uncached when the cache is disabled or the
  // line is in the non-cacheable window (the compare of each group's address with registers,
  // beside its region decode). Uncached lines go to the BIU as in the first release, cached ones
  // to od_icache.
  logic f1_cached;

  assign f1_cached = ic_en_i && !f1_dec.nc;

  // PMP: an AXI line is read only when a word it is fetched for may be executed (a denied access
  // is not performed on the bus); word 0 is not needed when the fetch starts in word 1. An ITCM
  // line is always read (no side effect), which keeps the check off the ITCM request path.
  logic f1_pmp_deny;  // every word the F1 fetch needs is denied

  assign pmp_line_o  = f1_addr[31:3];
  assign f1_pmp_deny = !pmp_allow_i[1] && (f1_addr[2] || !pmp_allow_i[0]);

  // Fetch privilege (doc/pmp.rst, fetch privilege): every trap and interrupt enters machine mode,
  // but an interrupt entry switches the privilege only at its push, after the vector read and
  // possibly after the handler's first fetches. Fetches started by a REDIR_TRAP or REDIR_VECTOR
  // redirect (the handler redirect of a vector read included) and their successors are therefore
  // checked as machine mode until the next redirect of od_trap; every other fetch uses the current
  // privilege, which od_csr has already switched when a return's or refetch's registered redirect
  // reaches F1. The mispredict redirects of E1 keep the mode: an interrupt entry issues nothing
  // before its push, and after a trap the current privilege is machine mode anyway.
  localparam logic [1:0] PrivM = 2'b11;

  logic fetch_m_q;  // the fetch stream was started by a trap-class redirect
  logic fetch_m;  // this cycle's F1 line is checked as machine mode

  assign fetch_m    = redirect_trap_i.valid ? ((redirect_trap_i.cause == REDIR_TRAP) ||
                                               (redirect_trap_i.cause == REDIR_VECTOR)) : fetch_m_q;
  assign pmp_priv_o = fetch_m ? PrivM : priv_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_m_q <= 1'b0;
    end else begin
      fetch_m_q <= fetch_m;
    end
  end

  always_comb begin
    if (f1_dec.itcm) begin
      f1_src = SRC_ITCM;
    end else if (f1_dec.axi && !f1_pmp_deny) begin
      f1_src = SRC_AXI;
    end else begin
      // X DTCM, Y DTCM, the core-local region and a denied AXI line
      f1_src = SRC_FAULT;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // F1 requests and fire. ITCM and fault lines wait until no live AXI request remains, so queue
  // writes stay in program order; an AXI response never arrives in the cycle of its request.
  // -----------------------------------------------------------------------------------------------
  logic       itcm_req;
  logic       axi_req;
  logic       meta_ready;  // the AXI line FIFO has room (always, by the outstanding limit)
  logic       fault_fire;
  logic       axi_accept;
  logic       f1_fire;
  logic       live_cached_q;  // class of the live AXI requests (valid while live_eff is not 0)
  logic       class_ok;  // the F1 line's class may be requested: the responses stay in order

  // Line pair (doc/fetch.rst, Line pairs): a fetch that starts at the last halfword of an ITCM
  // line reads the next line from the other bank in the same cycle, so that a 32-bit instruction
  // there is complete one cycle earlier. Not for a vector line, not when the next line leaves the
  // ITCM, and not when an armed loop ends at halfword 0 of the next line (F1 groups above).
  line_addr_t f1_next_line;  // the line after the F1 line (for f1_pc_q)
  line_addr_t f1_pair_line;  // the line after the F1 line when F1 fetches a pair
  logic       f1_pair;

  assign f1_next_line = f1_addr[31:3] + 29'd1;
  assign f1_pair_line = {f1_addr[31:3+ItcmLineW], f1_dec.idx2};
  assign f1_pair      = f1_dec.pair_ok && !vec_f1 && room2;

  assign itcm_req     = room && (f1_src == SRC_ITCM) && (live_eff == '0);
  assign class_ok     = (live_eff == '0) || (live_cached_q == f1_cached);
  // Each class is limited by what it occupies: uncached reads by the BIU's read credits (dropped
  // reads hold theirs until their responses come), cached requests by the cache's queue, which
  // a redirect empties. Both counts are registers; f1_cached only selects.
  assign out_room     = f1_cached ? (cq_q != OutMax) : (unc_q != OutMax);
  assign axi_req      = room && (f1_src == SRC_AXI) && out_room && meta_ready && class_ok;
  assign fault_fire   = room && (f1_src == SRC_FAULT) && (live_eff == '0);
  assign axi_accept   = axi_req && (f1_cached ? ic_req_ready_i : line_req_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_live_class
    if (!rst_ni) begin
      live_cached_q <= 1'b0;
    end else if (axi_accept) begin
      live_cached_q <= f1_cached;
    end
  end
  assign f1_fire = (itcm_req && itcm_rsp_i.gnt) || axi_accept || fault_fire;

  // A loop-buffer hit keeps the request (the arbiter decides as for a read) and only suppresses
  // the bank read.
  always_comb begin
    itcm_req_o         = '0;
    itcm_req_o.req     = itcm_req;
    itcm_req_o.addr    = f1_addr[31:3];
    itcm_req_o.lb_hit  = lk_hit_i;
    itcm_req_o.pair    = f1_pair;
    itcm_req_o.addr2   = f1_pair_line;
    itcm_req_o.lb_hit2 = lk_hit2_i;
    line_req_o         = '0;
    line_req_o.valid   = axi_req && !f1_cached;
    line_req_o.addr    = f1_addr[31:3];
    ic_req_o           = '0;
    ic_req_o.valid     = axi_req && f1_cached;
    ic_req_o.addr      = f1_addr[31:3];
  end

  assign itcm_read_o  = itcm_req && itcm_rsp_i.gnt && (!lk_hit_i || (f1_pair && !lk_hit2_i));

  // -----------------------------------------------------------------------------------------------
  // Loop-buffer lookup: every registered F1 source but the boot address (the buffer is empty after
  // reset), with the one-hot source select.
  // -----------------------------------------------------------------------------------------------
  assign lk_cand_o[0] = redirect_trap_i.pc[31:3];
  assign lk_cand_o[1] = vec_pc_q[31:3];
  assign lk_cand_o[2] = redirect_br_i.pc[31:3];
  assign lk_cand_o[3] = refetch_pc_q[31:3];
  assign lk_cand_o[4] = lp_target[31:3];
  assign lk_cand_o[5] = f2_target[31:3];
  assign lk_cand_o[6] = f1_pc_q[31:3];
  assign lk_sel_o     = f1_sel[F1_SEQ:F1_TRAP];
  assign lk_line_o    = f1_addr[31:3];
  assign lk_fire_o    = f1_fire;
  assign lk_pair_o    = f1_pair;

  // -----------------------------------------------------------------------------------------------
  // Loop-end lookup: the F1 line holds the last parcel of loop i at or after the F1 address
  // -----------------------------------------------------------------------------------------------
  logic [NUM_HWLOOP-1:0] f1_endm;

  always_comb begin
    for (int unsigned i = 0; i < NUM_HWLOOP; i++) begin
      f1_endm[i] = (f1_addr[31:3] == hwl_last_i[i][31:3]) && (hwl_last_i[i][2:1] >= f1_addr[2:1]);
    end
  end

  // -----------------------------------------------------------------------------------------------
  // F1 and F2 registers
  // -----------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boot_q     <= 1'b1;
      f1_pc_q    <= '0;
      f2_valid_q <= 1'b0;
      f2_pair_q  <= 1'b0;
    end else begin
      boot_q     <= 1'b0;
      // after a pair F1 continues at halfword 1 of the next line (its halfword 0 is in the pair)
      f1_pc_q    <= f1_fire ? {f1_next_line, f1_pair ? 2'b01 : 2'b00} : f1_addr;
      f2_valid_q <= f1_fire;
      f2_pair_q  <= f1_fire && f1_pair;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f2_vec_q   <= 1'b0;
      vec_pend_q <= 1'b0;
      vec_q      <= 1'b0;
    end else begin
      if (f1_fire) begin
        f2_vec_q <= vec_f1;
      end
      vec_pend_q <= vec_f1 && !f1_fire;
      vec_q      <= vec_done_o;
    end
  end

  // The vector word: address bit 2 of the F2 line selects it, from the bank or the loop buffer.
  assign vec_word = f2_pc_q[2] ? itcm_f2_data[63:33] : itcm_f2_data[31:1];

  always_ff @(posedge clk_i) begin
    if (vec_done_o) begin
      vec_pc_q <= vec_word;
    end
  end

  assign vec_done_o  = vec_wait;

  assign vec_valid_o = vec_q && !redirect_trap_i.valid;  // the F1 source unless superseded
  assign vec_pc_o    = {vec_pc_q, 1'b0};

  always_ff @(posedge clk_i) begin
    if (f1_fire) begin
      f2_pc_q    <= f1_addr;
      f2_src_q   <= f1_src;
      // a vector line predicts nothing: no loop end (and no prediction, od_bpred)
      f2_endm_q  <= vec_f1 ? '0 : f1_endm;
      f2_allow_q <= pmp_allow_i;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // AXI lines: F2 fields wait in a FIFO for the response (fall-through when the response comes
  // in the F2 cycle itself); responses of discarded requests are dropped by counting.
  // -----------------------------------------------------------------------------------------------
  line_meta_t            f2_meta;
  line_meta_t            axi_meta;
  logic                  meta_push;
  // the FIFO's valid flag is read by the assertions only (the queue write selects with axi_head)
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  axi_meta_valid;  // an AXI line's fields are waiting (FIFO or F2)
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  rsp_drop;
  logic                  rsp_write;
  logic                  rsp_cached;  // the response of this cycle is the cache's
  logic                  accept_uc;  // an uncached request is accepted
  logic                  accept_c;  // a cached request is accepted
  logic       [OutW-1:0] unc_d;
  logic       [OutW-1:0] cq_d;
  logic       [OutW-1:0] drop_d;

  assign f2_meta.addr   = f2_pc_q[31:3];
  assign f2_meta.start  = f2_pc_q[2:1];
  assign f2_meta.taken  = f2_pred || f2_loop;
  assign f2_meta.pos    = f2_loop ? lp_pos : f2_pos;
  assign f2_meta.target = f2_loop ? lp_target : f2_target;
  assign f2_meta.loop   = f2_loop ? lp_win : '0;
  assign f2_meta.allow  = f2_allow_q;

  // The live requests are of one class, so a cache response and a live BIU response never come
  // together; a BIU response to be dropped may come with a live cache response.
  assign meta_push      = f2_live && (f2_src_q == SRC_AXI);
  assign rsp_drop       = line_rsp_i.valid && ((drop_q != '0) || kill_f2);
  assign rsp_cached     = ic_rsp_i.valid && !kill_f2;
  assign rsp_write      = (line_rsp_i.valid && !rsp_drop) || rsp_cached;
  assign ic_kill_o      = kill_f2;

  od_fifo #(
      .Depth      (MaxOut),
      .T          (line_meta_t),
      .FallThrough(1'b1)
  ) u_axi_meta (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (kill_f2),
      .in_valid_i (meta_push),
      .in_ready_o (meta_ready),
      .in_data_i  (f2_meta),
      .out_valid_o(axi_meta_valid),
      .out_ready_i(rsp_write),
      .out_data_o (axi_meta),
      .count_o    (meta_count)
  );

  // A redirect leaves the uncached requests outstanding (their responses are dropped) and removes
  // the cached ones from the cache's queue (the cache answers none of them after this cycle, and
  // none in it); a request of the redirect cycle itself is kept.
  assign accept_uc = axi_accept && !f1_cached;
  assign accept_c  = axi_accept && f1_cached;
  assign unc_d     = unc_q + OutW'(accept_uc) - OutW'(line_rsp_i.valid);

  always_comb begin
    if (kill_f2) begin
      cq_d   = OutW'(accept_c);
      drop_d = unc_q - OutW'(line_rsp_i.valid);
    end else begin
      cq_d   = cq_q + OutW'(accept_c) - OutW'(ic_rsp_i.valid);
      drop_d = drop_q - OutW'(line_rsp_i.valid && (drop_q != '0));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unc_q  <= '0;
      cq_q   <= '0;
      drop_q <= '0;
    end else begin
      unc_q  <= unc_d;
      cq_q   <= cq_d;
      drop_q <= drop_d;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Queue write: ITCM or fault line at the end of F2, or an AXI response
  // -----------------------------------------------------------------------------------------------
  logic              wr_f2;  // ITCM or fault line from F2
  line_meta_t        wr_meta;
  logic       [63:0] wr_data;
  logic       [ 1:0] wr_fault;  // per 4-byte word
  logic       [63:0] wr_raw;  // line data before the fault words are cleared

  // Uncorrectable ECC words of the F2 ITCM lines (the bank reads nothing on a loop-buffer hit)
  logic       [ 1:0] itcm_f2_err;
  logic       [ 1:0] itcm_f2_err2;

  assign wr_f2        = f2_live && !f2_vec_q && (f2_src_q != SRC_AXI);
  assign itcm_f2_data = lb_f2_hit_i ? lb_f2_rdata_i : itcm_rsp_i.rdata;
  assign itcm_f2_err  = lb_f2_hit_i ? 2'b00 : itcm_rsp_i.err;
  assign itcm_f2_err2 = lb_f2_hit2_i ? 2'b00 : itcm_rsp_i.err2;

  // The data select is the FIFO's valid flag as it is without a kill (registered state only):
  // ITCM and fault lines are fetched only while no AXI line is live, so the two never wait at the
  // same time. A kill writes nothing, so the fields of a killed cycle do not matter and the
  // redirect ports stay out of the selects. A word is a fault word when the line faults (bus
  // error, non-executable region), the PMP denies it or its ITCM code word is uncorrectable
  // (doc/tcm.rst, ECC); its data is cleared so that nothing of it is decoded (an AND with
  // registered bits, and with the bank's err, which arrives with the data).
  logic axi_head;  // an AXI line's fields are at the FIFO head unless this cycle kills them

  assign axi_head = (meta_count != '0) || (f2_valid_q && (f2_src_q == SRC_AXI));

  always_comb begin
    if (axi_head) begin
      wr_meta  = axi_meta;
      wr_raw   = ic_rsp_i.valid ? ic_rsp_i.data : line_rsp_i.data;
      wr_fault = {2{ic_rsp_i.valid ? ic_rsp_i.err : line_rsp_i.err}};
    end else begin
      wr_meta  = f2_meta;
      wr_raw   = itcm_f2_data;
      wr_fault = (f2_src_q != SRC_ITCM) ? 2'b11 : itcm_f2_err;
    end
    wr_fault = wr_fault | ~wr_meta.allow;
    wr_data  = {wr_fault[1] ? 32'd0 : wr_raw[63:32], wr_fault[0] ? 32'd0 : wr_raw[31:0]};
  end

  // -----------------------------------------------------------------------------------------------
  // Consistency of the prediction with the instruction boundaries of the stream. carry_q: the
  // first valid halfword of the next line is the second parcel of a 32-bit instruction.
  // -----------------------------------------------------------------------------------------------
  logic       carry_q;
  logic [3:0] hw_first32;  // halfword starts a 32-bit instruction
  logic [3:0] hw_second;  // halfword is the second parcel of a 32-bit instruction
  logic       consistent;
  logic [1:0] wr_end;
  logic       wr_taken;

  // Four halfwords in order: a fixed chain of four small steps, not a search.
  always_comb begin
    logic prev_first32;
    prev_first32 = 1'b0;
    for (int unsigned h = 0; h < 4; h++) begin
      if (2'(h) < wr_meta.start) begin
        hw_second[h]  = 1'b0;
        hw_first32[h] = 1'b0;
      end else begin
        hw_second[h]  = (2'(h) == wr_meta.start) ? carry_q : prev_first32;
        hw_first32[h] = !hw_second[h] && (wr_data[16*h+:2] == 2'b11);
      end
      prev_first32 = hw_first32[h];
    end
  end

  // Second line of a pair: halfword 0 of the next line, written when the first line is not
  // taken. Its word 0 is checked by this cycle's F1 PMP check, whose line it is (F1 continues at
  // its halfword 1 whenever it is written). Its halfword continues the parse of the first line.
  logic        wr_f2_pair;  // the second line is written
  logic [63:0] itcm_f2_data2;
  logic        fault2;  // word 0 of the second line is denied
  logic        pair_second;  // its halfword 0 is the second parcel of a 32-bit instruction
  logic        pair_first32;  // its halfword 0 starts a 32-bit instruction

  assign wr_f2_pair = wr_f2 && f2_pair_q && !wr_meta.taken;
  assign itcm_f2_data2 = lb_f2_hit2_i ? lb_f2_rdata2_i : itcm_rsp_i.rdata2;
  assign fault2 = !pmp_allow_i[0] || itcm_f2_err2[0];
  assign pair_second = hw_first32[3];
  assign pair_first32 = !pair_second && (itcm_f2_data2[1:0] == 2'b11);

  assign fl2_valid_o = wr_f2_pair;
  assign fl2_data_o = {
    itcm_f2_err2[1] ? 32'd0 : itcm_f2_data2[63:32], fault2 ? 32'd0 : itcm_f2_data2[31:0]
  };
  assign fl2_fault_o = {itcm_f2_err2[1], fault2};

  assign consistent = !hw_first32[wr_meta.pos];
  assign wr_end = wr_meta.taken ? wr_meta.pos : 2'd3;
  assign wr_taken = wr_meta.taken && consistent;

  assign fl_valid_o = wr_f2 || rsp_write;
  assign fl_addr_o = wr_meta.addr;
  assign fl_start_o = wr_meta.start;
  assign fl_end_o = wr_end;
  assign fl_data_o = wr_data;
  assign fl_fault_o = wr_fault;
  assign fl_taken_o = wr_taken;
  assign fl_target_o = wr_taken ? {wr_meta.target, 1'b0} : 32'd0;
  assign fl_loop_end_o = wr_taken ? wr_meta.loop : 2'b00;

  // The loop buffer sees the F2 line with fetch's kill; only ITCM lines are allocated there.
  assign lb_f2_kill_o = kill_f2 || f2_vec_q;
  assign lb_f2_fault_o = |itcm_f2_err;
  assign lb_f2_wdata_o = itcm_rsp_i.rdata;

  // -----------------------------------------------------------------------------------------------
  // Carry and refetch state
  // -----------------------------------------------------------------------------------------------
  logic refetch_d;
  line_addr_t refetch_line_q;  // line whose BTB entry gave the inconsistent prediction
  logic refetch_btb_q;  // the inconsistent transfer was the BTB's
  logic [NUM_HWLOOP-1:0] refetch_loop_q;  // ... or the back edge of loop i

  assign refetch_d = fl_valid_o && wr_meta.taken && !consistent;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_q   <= 1'b0;
      refetch_q <= 1'b0;
    end else begin
      refetch_q <= refetch_d;
      if (flush_ext) begin
        carry_q <= 1'b0;
      end else if (wr_f2_pair) begin
        carry_q <= pair_first32;
      end else if (fl_valid_o) begin
        carry_q <= !wr_taken && hw_first32[wr_end];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (refetch_d) begin
      refetch_pc_q   <= {wr_meta.addr, wr_meta.pos} + 31'd1;
      refetch_line_q <= wr_meta.addr;
      refetch_btb_q  <= (wr_meta.loop == '0);
      refetch_loop_q <= wr_meta.loop;
    end
  end

  // The refetch discards the back edge that the inconsistent line took.
  assign hwl_undo_o = refetch_q ? refetch_loop_q : '0;

  // -----------------------------------------------------------------------------------------------
  // Prediction (doc/fetch.rst, Predictor): lookup of the F1 address, F2 decision, update from E1
  // -----------------------------------------------------------------------------------------------
  od_bpred #(
      .Cfg(Cfg)
  ) u_bpred (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .lookup_pc_i   (f1_addr),
      .lookup_fire_i (f1_fire),
      .lookup_en_i   (!vec_f1),
      .f2_valid_i    (f2_valid_q),
      .f2_live_i     (f2_live),
      .f2_line_i     (f2_pc_q[31:3]),
      .take_i        (f2_pred),
      .static_pred_i (static_pred_i),
      .taken_o       (f2_taken),
      .pos_o         (f2_pos),
      .target_o      (f2_target),
      .restore_i     (kill_f2),
      .bp_update_i   (bp_update_i),
      .refetch_inv_i (refetch_q && refetch_btb_q),
      .refetch_line_i(refetch_line_q)
  );

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  a_f1_sel_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot(f1_sel))
  else $error("od_fetch: F1 source select not one-hot");

  a_redirect_aligned :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    (!redirect_trap_i.valid || !redirect_trap_i.pc[0]) &&
    (!redirect_br_i.valid || !redirect_br_i.pc[0])
  )
  else $error("od_fetch: redirect to an odd address");

  a_rsp_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!line_rsp_i.valid || (unc_q != '0)) && (!ic_rsp_i.valid || (cq_q != '0)))
  else $error("od_fetch: line response without an outstanding request");

  a_rsp_one_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_cached |-> (live_cached_q && !(line_rsp_i.valid && !rsp_drop)))
  else $error("od_fetch: cache response while uncached requests are live");

  a_req_one_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(line_req_o.valid && ic_req_o.valid))
  else $error("od_fetch: cached and uncached request in one cycle");

  a_out_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (unc_q <= OutMax) && (cq_q <= OutMax) && (drop_q <= unc_q))
  else $error("od_fetch: outstanding or drop count out of range");

  a_count_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    live_cached_q ? (unc_q == drop_q) : (cq_q == '0))
  else $error("od_fetch: outstanding requests of the class that is not live");

  a_meta_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) meta_push |-> meta_ready)
  else $error("od_fetch: AXI line FIFO overflow");

  a_meta_present :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_write |-> axi_meta_valid)
  else $error("od_fetch: AXI response without its F2 fields");

  // the queue-write select without the kill is the FIFO's valid flag whenever nothing is killed
  a_axi_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !kill_f2 |-> (axi_head == axi_meta_valid))
  else $error("od_fetch: AXI head flag differs from the FIFO's valid flag");

  a_one_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_f2 |-> !axi_meta_valid)
  else $error("od_fetch: ITCM line written while an AXI line waits");

  a_live_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) live == (unc_q - drop_q + cq_q))
  else $error("od_fetch: live AXI lines differ from outstanding minus dropped");

  a_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fl_valid_o |-> (fq_count_i < 3'd4))
  else $error("od_fetch: line written into a full fetch queue");

  a_pair_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fl2_valid_o |-> (fq_count_i < 3'd3))
  else $error("od_fetch: line pair written into a queue without two free entries");

  a_pair_itcm :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    f1_pair |-> (f1_src == SRC_ITCM) && (f1_addr[2:1] == 2'd3)
  )
  else $error("od_fetch: pair outside the ITCM or not at the last halfword");

  // the PMP check of this cycle's F1 line covers the second line of the pair being written
  a_pair_pmp_line :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    fl2_valid_o |-> f1_sel[F1_SEQ] && (f1_addr == {f2_pc_q[31:3] + 29'd1, 2'b01})
  )
  else $error("od_fetch: second line of a pair written while F1 checks another line");

  a_taken_in_range :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    fl_valid_o && wr_meta.taken |-> (wr_meta.pos >= wr_meta.start)
  )
  else $error("od_fetch: predicted position before the first fetched halfword");

  a_loop_edge_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(hwl_edge_o))
  else $error("od_fetch: back edges of two loops in one line");

  a_vec_itcm :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (vec_f1 && f1_fire) |-> (f1_src == SRC_ITCM))
  else $error("od_fetch: vector line outside the ITCM");

  a_vec_no_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vec_wait |-> !fl_valid_o && !f1_fire)
  else $error("od_fetch: queue write or F1 fetch while the vector word is read");

  // the handler redirect finds F2 empty, so nothing has to be discarded with it
  a_vec_f2_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vec_q |-> !f2_valid_q)
  else $error("od_fetch: handler redirect with a line in F2");

  // A line whose needed words the PMP denies is never read on AXI (doc/pmp.rst).
  a_pmp_no_axi :
  assert property (@(posedge clk_i) disable iff (!rst_ni) line_req_o.valid |-> !f1_pmp_deny)
  else $error("od_fetch: AXI line request for a fetch the PMP denies");

  a_lb_hit_itcm :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lb_f2_hit_i |-> (f2_src_q == SRC_ITCM))
  else $error("od_fetch: loop-buffer data for a line outside the ITCM");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
