// od_icache_state: valid and LRU bits, replacement, the array writes of complete fill buffers and
// the maintenance operations of the instruction cache (doc/icache.rst, Replacement and locking,
// Line-fill buffers, Maintenance operations, Debug).
// Function: valid (way x set) and LRU (set) flops; invalidate-all of the unlocked ways; the
// write sequencer (victim at the first write: tag, fetch lines 0 and 1, victim invalidated;
// second write: lines 2 and 3, valid and LRU set); the operations that need an array read:
// the debug inspection read, invalidate the line of an address (CSR or debug write), the
// prefetch probe (it clears a line whose tag fails its parity, as a lookup does). They and a
// write that has waited IC_WR_ESC cycles take the L1 slot before a lookup (p1_req_o); a write
// otherwise takes a slot no lookup needs.
// Latency: an operation reads in the cycle its command arrives (one cycle later per operation
// granted before it) and acts in the next (the debug answer is registered one cycle after that).
// Handshakes: the commands and dbg_req_i come from registers at their source; a command that
// waits for the slot is held in a pending register (one of each kind).
module od_icache_state
  import od_pkg::*;
  import od_icache_pkg::*;
#(
    parameter  od_pkg::od_cfg_t Cfg  = od_pkg::OD_CFG_NPU_CONTROL,
    localparam int unsigned     IdxW = ic_idx_w(Cfg),
    localparam int unsigned     TagW = ic_tag_w(Cfg),
    localparam int unsigned     Sets = ic_sets(Cfg),
    localparam int unsigned     NL   = IC_NUM_LFB
) (
    // Clock and reset
    input logic clk_i,  // core clock
    input logic rst_ni,  // asynchronous reset, low
    // Control
    input logic [IC_WAYS-1:0] alloc_i,  // odicctl.ALLOC
    input logic [IC_WAYS-1:0] lock_i,  // odicctl.LOCK
    input logic pchk_i,  // odicctl.PCHK
    input od_ic_inj_t inj_i,  // parity injection
    output logic inj_used_o,  // ... applied this cycle
    // Commands (registered at their source: one cycle each)
    input logic inval_all_i,  // odicinva or FENCE.I
    input logic inv_csr_i,  // odicinvl
    input cl_addr_t inv_csr_cl_i,
    input logic inv_dbg_i,  // debug write
    input cl_addr_t inv_dbg_cl_i,
    input logic pf_cmd_i,  // odicpf
    input line_addr_t pf_cmd_line_i,
    output logic pf_probe_busy_o,
    // Debug inspection
    input od_ic_dbg_req_t dbg_req_i,
    output od_ic_dbg_rsp_t dbg_rsp_o,
    // L1 slot: p1_req_o takes it (the lookup yields); slot_free_i: no lookup needs it
    output logic p1_req_o,
    input logic slot_free_i,
    output logic rd_o,  // array read of an operation
    output logic [IdxW+1:0] rd_sp_o,  // {set, fetch line}
    // Array outputs (L2 of the operation's read)
    input logic [IC_WAYS-1:0][TagW-1:0] tag_cur_i,
    input logic [IC_WAYS-1:0] tag_cur_par_i,
    input logic [IC_WAYS-1:0] tag_cur_perr_i,
    input logic [IC_WAYS-1:0][63:0] dat_a_i,
    input logic [IC_WAYS-1:0][1:0] dat_a_par_i,
    input logic [IC_WAYS-1:0][1:0] dat_a_perr_i,
    // Array write port
    output logic wr_o,
    output logic wr_way_o,
    output logic wr_half_o,
    output logic [IdxW-1:0] wr_set_o,
    output logic [TagW-1:0] wr_tag_o,
    output logic [1:0][63:0] wr_data_o,
    output logic wr_inj_tag_o,
    output logic [1:0][1:0] wr_inj_dat_o,
    // Fill buffers
    input logic [NL-1:0] wr_cand_i,
    input logic [NL-1:0] wr_nowrite_i,
    input cl_addr_t [NL-1:0] wr_cl_i,
    output logic wr_idx_o,
    input logic [IC_LINE_FL-1:0][63:0] wr_fdata_i,
    output logic wr_done_o,
    output logic [IC_INV_PORTS-1:0] fill_inval_o,  // noalloc for a line, from the command on
    output cl_addr_t [IC_INV_PORTS-1:0] fill_inval_cl_o,
    output logic pf_load_o,  // the probe found it absent
    output line_addr_t pf_line_o,
    output logic [IC_WAYS-1:0] pf_perr_o,  // lines the probe clears: tag parity (events)
    output logic [IdxW-1:0] pf_perr_set_o,  // ... their set
    // Valid and LRU for the lookups, and their updates
    output logic [IC_WAYS-1:0][Sets-1:0] valid_o,
    input logic [1:0][IC_WAYS-1:0] perr_inv_i,  // [k] ways to invalidate (parity) ...
    input logic [1:0][IdxW-1:0] perr_set_i,  // ... in set [k]
    input logic [1:0] lru_upd_i,  // [part] hit: update
    input logic [1:0][IdxW-1:0] lru_set_i,
    input logic [1:0] lru_way_i  // the way that hit
);

  localparam int unsigned EscW = $clog2(IC_WR_ESC + 1);

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_icache_state: illegal configuration");
  end
  if (IdxW > 12) begin : g_check_idx
    $error("od_icache_state: the debug set field has 12 bits");
  end

  // Field extractors: each takes the whole line address and returns one field
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [IdxW-1:0] cl_set(cl_addr_t c);
    return c[5+:IdxW];
  endfunction

  function automatic logic [TagW-1:0] cl_tag(cl_addr_t c);
    return c[31-:TagW];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [IC_WAYS-1:0][Sets-1:0] valid_q;
  logic [   Sets-1:0]           lru_q;

  assign valid_o = valid_q;

  // -----------------------------------------------------------------------------------------------
  // Write sequencer
  // -----------------------------------------------------------------------------------------------
  logic                wr_act_q;  // phase 0 written, phase 1 to do
  logic                wr_idx_q;
  logic                wr_way_q;
  logic     [EscW-1:0] wr_wait_q;  // cycles the pending write has waited
  logic                cand;  // a complete buffer waits for its first write
  logic                cand_idx;
  logic                cur_idx;
  cl_addr_t            cur_cl;
  logic     [IdxW-1:0] cur_set;
  logic     [     1:0] ways_ok;  // candidate ways of a fill
  logic                victim;
  logic                no_victim;
  logic                skip;  // the buffer is not written (done without a slot)
  logic                wr_need;  // a write needs a slot this cycle
  logic                wr_esc;  // ... before the lookups
  logic                wr_go;

  assign cand     = |wr_cand_i;
  assign cand_idx = !wr_cand_i[0];
  assign cur_idx  = wr_act_q ? wr_idx_q : cand_idx;
  assign wr_idx_o = cur_idx;
  assign cur_cl   = wr_cl_i[cur_idx];
  assign cur_set  = cl_set(cur_cl);
  assign ways_ok  = alloc_i & ~lock_i;

  always_comb begin
    no_victim = 1'b0;
    victim    = 1'b0;
    unique case (ways_ok)
      2'b00:   no_victim = 1'b1;
      2'b01:   victim = 1'b0;
      2'b10:   victim = 1'b1;
      default: victim = valid_q[0][cur_set] ? (valid_q[1][cur_set] ? lru_q[cur_set] : 1'b1) : 1'b0;
    endcase
  end

  // Phase 0 is skipped for a buffer not to be written or without a candidate way; phase 1 is
  // abandoned when the buffer became noalloc or its way was locked after phase 0.
  assign skip    = wr_act_q ? (wr_nowrite_i[wr_idx_q] || lock_i[wr_way_q]) :
                   (cand && (wr_nowrite_i[cand_idx] || no_victim));
  assign wr_need = (wr_act_q || cand) && !skip;
  assign wr_esc = wr_need && (wr_wait_q == EscW'(IC_WR_ESC));

  // -----------------------------------------------------------------------------------------------
  // Operations and the prio-1 select: debug read > escalated write > invalidate (CSR, debug) >
  // prefetch probe. A command takes the slot in the cycle it arrives; one that waits is pending.
  // -----------------------------------------------------------------------------------------------
  typedef enum logic [2:0] {
    OP_NONE,
    OP_INV_CSR,
    OP_INV_DBG,
    OP_PF,
    OP_DBG
  } op_e;

  logic       inv_csr_q;  // pending commands and their lines
  cl_addr_t   inv_csr_cl_q;
  logic       inv_dbg_q;
  cl_addr_t   inv_dbg_cl_q;
  logic       pf_q;
  line_addr_t pf_line_q;
  logic       inv_csr;  // a command of each kind this cycle (pending or arriving)
  logic       inv_dbg;
  logic       pf;
  cl_addr_t   inv_csr_cl;
  cl_addr_t   inv_dbg_cl;
  line_addr_t pf_line;
  line_addr_t dbg_line;
  op_e        op;
  op_e        op_l2_q;  // the operation whose read is on the array outputs
  line_addr_t op_line;

  // The oldest invalidate of a kind first; a new prefetch command replaces a pending one
  assign inv_csr    = inv_csr_i || inv_csr_q;
  assign inv_dbg    = inv_dbg_i || inv_dbg_q;
  assign pf         = pf_cmd_i || pf_q;
  assign inv_csr_cl = inv_csr_q ? inv_csr_cl_q : inv_csr_cl_i;
  assign inv_dbg_cl = inv_dbg_q ? inv_dbg_cl_q : inv_dbg_cl_i;
  assign pf_line    = pf_cmd_i ? pf_cmd_line_i : pf_line_q;
  assign dbg_line   = line_addr_t'({dbg_req_i.set[IdxW-1:0], dbg_req_i.line});

  always_comb begin
    op = OP_NONE;
    if (dbg_req_i.valid) begin
      op = OP_DBG;
    end else if (wr_esc) begin
      op = OP_NONE;
    end else if (inv_csr) begin
      op = OP_INV_CSR;
    end else if (inv_dbg) begin
      op = OP_INV_DBG;
    end else if (pf) begin
      op = OP_PF;
    end
  end

  always_comb begin
    unique case (op)
      OP_INV_CSR: op_line = {inv_csr_cl, 2'b00};
      OP_INV_DBG: op_line = {inv_dbg_cl, 2'b00};
      OP_PF:      op_line = pf_line;
      default:    op_line = dbg_line;
    endcase
  end

  assign p1_req_o = wr_esc || (op != OP_NONE);
  assign rd_o     = op != OP_NONE;
  assign rd_sp_o  = op_line[IdxW+4:3];
  assign wr_go    = (wr_esc && (op == OP_NONE)) || (wr_need && !p1_req_o && slot_free_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inv_csr_q <= 1'b0;
      inv_dbg_q <= 1'b0;
      pf_q      <= 1'b0;
      op_l2_q   <= OP_NONE;
    end else begin
      inv_csr_q <= inv_csr && (op != OP_INV_CSR);
      inv_dbg_q <= inv_dbg && (op != OP_INV_DBG);
      pf_q      <= pf && (op != OP_PF);
      op_l2_q   <= op;
    end
  end

  always_ff @(posedge clk_i) begin
    if (inv_csr_i && !inv_csr_q) begin
      inv_csr_cl_q <= inv_csr_cl_i;
    end
    if (inv_dbg_i && !inv_dbg_q) begin
      inv_dbg_cl_q <= inv_dbg_cl_i;
    end
    if (pf_cmd_i) begin
      pf_line_q <= pf_cmd_line_i;
    end
  end

  assign pf_probe_busy_o = pf || (op_l2_q == OP_PF);

  // -----------------------------------------------------------------------------------------------
  // L2 of an operation: tag compare of the line read (both ways of its set); a stored tag whose
  // parity fails is trusted only with the parity check off (as a lookup does). With the check on,
  // the probe clears every valid line of the set whose tag parity fails, with its event (counted
  // by od_icache_ctrl), as a lookup does: the bad copy is gone before its prefetch is written
  // (the victim is chosen at the fill write), so the line is never valid in two ways.
  // -----------------------------------------------------------------------------------------------
  line_addr_t               l2_line_q;  // the fetch line the operation read
  logic                     l2_dbg_way_q;  // the way a debug read selects
  cl_addr_t                 l2_cl;
  logic       [IC_WAYS-1:0] l2_match;
  logic       [IC_WAYS-1:0] l2_hit;  // valid, tag equal, tag parity good or not checked
  logic       [IC_WAYS-1:0] l2_perr;  // the probe clears this line (valid, tag parity fails)
  logic       [   IdxW-1:0] l2_set;

  always_ff @(posedge clk_i) begin
    if (op != OP_NONE) begin
      l2_line_q    <= op_line;
      l2_dbg_way_q <= dbg_req_i.way;
    end
  end

  assign l2_cl  = l2_line_q[31:5];
  assign l2_set = cl_set(l2_cl);

  for (genvar w = 0; w < IC_WAYS; w++) begin : g_l2
    assign l2_match[w] = valid_q[w][l2_set] && (tag_cur_i[w] == cl_tag(l2_cl));
    assign l2_hit[w]   = l2_match[w] && !(pchk_i && tag_cur_perr_i[w]);
    assign l2_perr[w]  = (op_l2_q == OP_PF) && pchk_i && valid_q[w][l2_set] && tag_cur_perr_i[w];
  end

  logic l2_inv;  // an invalidate compares this cycle

  assign l2_inv             = (op_l2_q == OP_INV_CSR) || (op_l2_q == OP_INV_DBG);
  // A fill buffer holding the line stops answering and gets noalloc from the cycle the command
  // arrives until its compare, whatever takes the slot first: [0] the CSR invalidate (arriving or
  // pending), [1] the debug one, [2] the compare cycle (a buffer allocated in the read's cycle).
  assign fill_inval_o[0]    = inv_csr;
  assign fill_inval_cl_o[0] = inv_csr_cl;
  assign fill_inval_o[1]    = inv_dbg;
  assign fill_inval_cl_o[1] = inv_dbg_cl;
  assign fill_inval_o[2]    = l2_inv;
  assign fill_inval_cl_o[2] = l2_cl;
  assign pf_load_o          = (op_l2_q == OP_PF) && (l2_hit == '0) && (ways_ok != '0);
  assign pf_line_o          = l2_line_q;
  assign pf_perr_o          = l2_perr;
  assign pf_perr_set_o      = l2_set;

  // -----------------------------------------------------------------------------------------------
  // Debug answer (registered from the L2 of its read: way and set of that read)
  // -----------------------------------------------------------------------------------------------
  logic           dbg_valid_q;
  od_ic_dbg_rsp_t dbg_rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dbg_valid_q <= 1'b0;
    end else begin
      dbg_valid_q <= op_l2_q == OP_DBG;
    end
  end

  always_ff @(posedge clk_i) begin
    if (op_l2_q == OP_DBG) begin
      dbg_rsp_q.valid    <= 1'b1;  // replaced by dbg_valid_q at the output
      dbg_rsp_q.line     <= cl_addr_t'({tag_cur_i[l2_dbg_way_q], l2_set});
      dbg_rsp_q.tag_par  <= tag_cur_par_i[l2_dbg_way_q];
      dbg_rsp_q.tag_perr <= tag_cur_perr_i[l2_dbg_way_q];
      dbg_rsp_q.locked   <= lock_i[l2_dbg_way_q];
      dbg_rsp_q.lru      <= lru_q[l2_set];
      dbg_rsp_q.v        <= valid_q[l2_dbg_way_q][l2_set];
      dbg_rsp_q.data     <= dat_a_i[l2_dbg_way_q];
      dbg_rsp_q.dpar     <= dat_a_par_i[l2_dbg_way_q];
      dbg_rsp_q.dperr    <= dat_a_perr_i[l2_dbg_way_q];
    end
  end

  always_comb begin
    dbg_rsp_o       = dbg_rsp_q;
    dbg_rsp_o.valid = dbg_valid_q;
  end

  // -----------------------------------------------------------------------------------------------
  // Array write
  // -----------------------------------------------------------------------------------------------
  logic way_w;
  logic half;
  logic inj_here;

  assign way_w        = wr_act_q ? wr_way_q : victim;
  assign half         = wr_act_q;
  assign wr_o         = wr_go;
  assign wr_way_o     = way_w;
  assign wr_half_o    = half;
  assign wr_set_o     = cur_set;
  assign wr_tag_o     = cl_tag(cur_cl);
  assign wr_data_o    = half ? {wr_fdata_i[3], wr_fdata_i[2]} : {wr_fdata_i[1], wr_fdata_i[0]};
  assign wr_done_o    = (wr_go && wr_act_q) || (skip && (wr_act_q || cand));

  assign inj_here     = wr_go && inj_i.arm && (inj_i.tag ? !half : (inj_i.line[1] == half));
  assign inj_used_o   = inj_here;
  assign wr_inj_tag_o = inj_here && inj_i.tag;

  always_comb begin
    wr_inj_dat_o = '0;
    if (inj_here && !inj_i.tag) begin
      wr_inj_dat_o[inj_i.line[0]][inj_i.word] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_act_q  <= 1'b0;
      wr_wait_q <= '0;
    end else begin
      if (wr_done_o) begin
        wr_act_q <= 1'b0;
      end else if (wr_go) begin
        wr_act_q <= 1'b1;
      end
      if (wr_go || !wr_need) begin
        wr_wait_q <= '0;
      end else if (!wr_esc) begin
        wr_wait_q <= wr_wait_q + EscW'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_go && !wr_act_q) begin
      wr_idx_q <= cand_idx;
      wr_way_q <= victim;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Valid and LRU updates (every clear wins over the set of the same cycle)
  // -----------------------------------------------------------------------------------------------
  for (genvar w = 0; w < IC_WAYS; w++) begin : g_valid
    for (genvar s = 0; s < Sets; s++) begin : g_set
      logic clr;
      logic set;

      assign clr = (inval_all_i && !lock_i[w]) ||
                   (((l2_inv && l2_match[w]) || l2_perr[w]) && (l2_set == IdxW'(s))) ||
                   (perr_inv_i[0][w] && (perr_set_i[0] == IdxW'(s))) ||
                   (perr_inv_i[1][w] && (perr_set_i[1] == IdxW'(s))) ||
                   (wr_go && !wr_act_q && (victim == 1'(w)) && (cur_set == IdxW'(s)));
      assign set = wr_go && wr_act_q && (wr_way_q == 1'(w)) && (cur_set == IdxW'(s));

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          valid_q[w][s] <= 1'b0;
        end else if (clr) begin
          valid_q[w][s] <= 1'b0;
        end else if (set) begin
          valid_q[w][s] <= 1'b1;
        end
      end
    end
  end

  for (genvar s = 0; s < Sets; s++) begin : g_lru
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lru_q[s] <= 1'b0;
      end else if (wr_go && wr_act_q && (cur_set == IdxW'(s))) begin
        lru_q[s] <= !wr_way_q;
      end else if (lru_upd_i[0] && (lru_set_i[0] == IdxW'(s))) begin
        lru_q[s] <= !lru_way_i[0];
      end else if (lru_upd_i[1] && (lru_set_i[1] == IdxW'(s))) begin
        lru_q[s] <= !lru_way_i[1];
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_victim_unlocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (wr_go && !wr_act_q) |-> !lock_i[victim] && alloc_i[victim])
  else $error("od_icache_state: a locked or not allowed way chosen as victim");

  a_write_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (wr_go && !wr_act_q) |-> (wr_cand_i[cand_idx] && !wr_nowrite_i[cand_idx]))
  else $error("od_icache_state: a buffer written that is not complete or is noalloc");

  a_phase_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (wr_go && !wr_act_q && !wr_done_o) |=> wr_act_q)
  else $error("od_icache_state: second write without the first");

  a_one_way_valid_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (op_l2_q != OP_NONE) |-> !(l2_hit[0] && l2_hit[1]))
  else $error("od_icache_state: both ways hold one line");

  a_dbg_no_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (op == OP_DBG) |-> !wr_o)
  else $error("od_icache_state: a debug read with an array write");

  a_pending_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(inv_csr_i && inv_csr_q) && !(inv_dbg_i && inv_dbg_q))
  else $error("od_icache_state: an invalidate arrived while one of its kind is pending");

  a_dbg_at_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dbg_req_i.valid |-> rd_o && !wr_o)
  else $error("od_icache_state: a debug read did not take the slot of its cycle");
`endif

endmodule
