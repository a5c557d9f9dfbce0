// od_loop_buffer: set-associative buffer of ITCM fetch lines (Cfg.lb_lines lines, Cfg.lb_ways
// ways), per line tag, valid, executed and lock bits, per set a fill pointer. Specification:
// doc/loop_buffer.rst.
// F1: lookup of every registered next-PC candidate of fetch in parallel; lk_sel_i picks the one
// that is the F1 address, so lk_hit_o (ITCM read suppression) is ready early in the cycle.
// F2: a hit delivers the line from the data array (f2_rdata_o); a miss of an ITCM line is
// allocated at the end of F2 into the first invalid, else first executed, unlocked and not
// lock-pending, way from the set's fill pointer, or passes through when no way is replaceable.
// A use inside a hardware loop with remaining iterations leaves the line unexecuted; with no loop
// armed every line is executed. Lock mode, unlock all and invalidate all come from od_hwloop: a
// line allocated in lock mode is lock-pending and gets L in the cycle after an instruction of it
// commits (cm_*_i, registered). Line pairs: the line after the F1 line is looked up too
// (lk_pair_i); it supplies f2_rdata2_o on a hit and is never allocated or used by the pair.
// Latency: lookup combinational in F1, data in F2 (the cycle after lk_fire_i); a line allocated
// at the end of F2 hits in the same cycle's F1 (bypass) and in every later one. Debug reads
// answer in the next cycle and change nothing. Hit or miss never changes the cycle count.
module od_loop_buffer #(
    parameter od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_NPU_CONTROL,
    parameter int unsigned NumLookup = 6,  // F1 address candidates
    // [c]: candidate c is selected only with f2_kill_i (a redirect that discards F2), so nothing
    // is allocated in its cycle and its lookup has neither the bypass nor the victim exclusion
    parameter logic [NumLookup-1:0] KillCand = '0,
    localparam int unsigned Sets = Cfg.lb_lines / Cfg.lb_ways,
    localparam int unsigned IdxW = $clog2(Sets),
    localparam int unsigned IdxPW = (IdxW > 0) ? IdxW : 1,
    localparam int unsigned WayW = $clog2(Cfg.lb_ways),
    localparam int unsigned WayPW = (WayW > 0) ? WayW : 1
) (
    // Clock, reset, scan
    input logic clk_i,  // core clock
    input logic rst_ni,  // asynchronous reset
    input logic test_en_i,  // scan: array clock on
    // F1 lookup (from od_fetch)
    input od_pkg::line_addr_t [NumLookup-1:0] lk_cand_i,  // registered candidates
    input logic [NumLookup-1:0] lk_sel_i,  // candidate in F1, one-hot/0
    input od_pkg::line_addr_t lk_line_i,  // F1 line address
    input logic lk_fire_i,  // F1 fires
    output logic lk_hit_o,  // F1 line is held
    input logic lk_pair_i,  // F1 reads a pair: the next line as well
    output logic lk_hit2_o,  // the next line is held
    // F2 (from and to od_fetch)
    input logic f2_kill_i,  // F2 line discarded
    input logic f2_fault_i,  // F2 line is a fault line
    input logic [od_pkg::FETCH_W-1:0] f2_wdata_i,  // ITCM data of the F2 line
    output logic f2_hit_o,  // F2 line from the buffer
    output logic [od_pkg::FETCH_W-1:0] f2_rdata_o,  // its data
    output logic f2_hit2_o,  // second line of the F2 pair from the buffer
    output logic [od_pkg::FETCH_W-1:0] f2_rdata2_o,  // its data
    // Commits at W (od_core): the line of each committing instruction's first parcel
    input logic [1:0] cm_valid_i,  // instruction k commits
    input od_pkg::line_addr_t [1:0] cm_line_i,  // its line
    // Hardware loops (registered in od_hwloop)
    input logic [od_pkg::NUM_HWLOOP-1:0] hwl_arm_i,  // loop i re-passes
    input logic [od_pkg::NUM_HWLOOP-1:0][31:1] hwl_start_i,  // loop start
    input logic [od_pkg::NUM_HWLOOP-1:0][31:1] hwl_last_i,  // last parcel
    // Control (odlbctl and LBCTL, from od_hwloop)
    input logic lock_mode_i,  // allocations become lock-pending
    input logic unlock_all_i,  // clear every L
    input logic inval_all_i,  // clear every V
    // Debug read port
    input logic dbg_req_i,  // read one line
    input logic [IdxPW-1:0] dbg_set_i,  // its set
    input logic [WayPW-1:0] dbg_way_i,  // its way
    output logic dbg_valid_o,  // response (next cycle)
    output od_pkg::line_addr_t dbg_line_o,  // line address held
    output logic dbg_v_o,  // valid bit
    output logic dbg_e_o,  // executed bit
    output logic dbg_l_o,  // lock bit
    output logic [od_pkg::FETCH_W-1:0] dbg_data_o,  // line data
    // Events
    output logic evt_hit_o  // F1 fires with a hit
);

  import od_pkg::*;

  localparam int unsigned Ways = Cfg.lb_ways;
  localparam int unsigned ItcmW = $clog2(Cfg.itcm_bytes);
  localparam int unsigned TagW = ItcmW - 3 - IdxW;
  localparam line_addr_t ItcmLineMask = line_addr_t'((Cfg.itcm_bytes >> 3) - 1);
  localparam line_addr_t ItcmLineBase = Cfg.itcm_base[31:3];

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_loop_buffer: illegal configuration");
  end
  if (!is_pow2(
          Cfg.lb_lines
      ) || !is_pow2(
          Cfg.lb_ways
      ) || (Cfg.lb_ways > Cfg.lb_lines)) begin : g_check_geom
    $error("od_loop_buffer: lb_lines and lb_ways must be powers of two, ways <= lines");
  end
  if (ItcmW < 4 + IdxW) begin : g_check_tag
    $error("od_loop_buffer: ITCM too small for the number of sets (no tag bits)");
  end
  if (NumLookup < 1) begin : g_check_lookup
    $error("od_loop_buffer: NumLookup must be at least 1");
  end
  if (Cfg.lb_lines * FETCH_W > 4096) begin : g_check_size
    $error("od_loop_buffer: data array above 4096 bits does not stay in flops");
  end

  // -----------------------------------------------------------------------------------------------
  // Types and address fields
  // -----------------------------------------------------------------------------------------------
  typedef logic [TagW-1:0] tag_t;
  typedef logic [IdxPW-1:0] idx_t;
  typedef logic [WayPW-1:0] way_t;
  typedef logic [Ways-1:0] way_mask_t;
  typedef logic [FETCH_W-1:0] line_data_t;

  // The field extractors take a whole line address and return one field.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic idx_t set_of(line_addr_t a);
    return (IdxW > 0) ? a[3+:IdxPW] : '0;
  endfunction

  function automatic tag_t tag_of(line_addr_t a);
    return a[3+IdxW+:TagW];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic in_itcm(line_addr_t a);
    return (a & ~ItcmLineMask) == ItcmLineBase;
  endfunction

  // Index of the lowest set bit of a way mask (0 when empty): a fixed priority encoder.
  function automatic way_t first_way(way_mask_t m);
    way_t r;
    r = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (m[w]) r = way_t'(w);
    end
    return r;
  endfunction

  // First set bit at or after position p in circular order (p, p+1, ..., wrapping).
  function automatic way_t first_from(way_mask_t m, way_t p);
    way_mask_t upper;
    for (int unsigned w = 0; w < Ways; w++) begin
      upper[w] = m[w] && (way_t'(w) >= p);
    end
    return (upper != '0) ? first_way(upper) : first_way(m);
  endfunction

  function automatic way_mask_t way_onehot(way_t w);
    way_mask_t r;
    for (int unsigned k = 0; k < Ways; k++) begin
      r[k] = (way_t'(k) == w);
    end
    return r;
  endfunction

  // -----------------------------------------------------------------------------------------------
  // State
  // -----------------------------------------------------------------------------------------------
  tag_t tag_q[Sets][Ways];  // written at allocation, never read while invalid
  way_mask_t [Sets-1:0] v_q;  // valid
  way_mask_t [Sets-1:0] e_q;  // executed
  way_mask_t [Sets-1:0] l_q;  // locked
  way_mask_t [Sets-1:0] p_q;  // lock pending: allocated in lock mode, not yet committed
  way_t [Sets-1:0] ptr_q;  // fill pointer per set
  line_data_t data_q[Sets][Ways];  // on the gated array clock

  logic f2_valid_q;  // F2 holds a line requested by F1
  logic f2_hit_q;  // it hit in F1
  way_t f2_way_q;  // the way that hit
  line_addr_t f2_line_q;  // its line address
  logic f2_pair_q;  // F2 holds a pair: the next line was read as well
  logic f2_hit2_q;  // the next line hit in F1
  way_t f2_way2_q;  // its way
  logic [1:0] cm_valid_q;  // commits of the previous cycle
  line_addr_t [1:0] cm_line_q;

  // -----------------------------------------------------------------------------------------------
  // F2 decisions (registered inputs only, except the kill and fault bits of fetch's registers)
  // -----------------------------------------------------------------------------------------------
  idx_t s2;  // set of the F2 line
  logic hold;  // the F2 line lies in a loop with remaining iterations
  logic use_f2;  // a hit reaches the fetch queue
  logic miss_f2;  // an ITCM line that missed reaches the fetch queue
  way_mask_t inv2;  // invalid ways of the set
  way_mask_t repl2;  // replaceable ways of the set
  way_t victim;  // way the allocation overwrites
  logic alloc;  // allocate at the end of this cycle

  assign s2 = set_of(f2_line_q);

  always_comb begin
    hold = 1'b0;
    for (int unsigned i = 0; i < NUM_HWLOOP; i++) begin
      hold |= hwl_arm_i[i] && (f2_line_q >= hwl_start_i[i][31:3]) &&
              (f2_line_q <= hwl_last_i[i][31:3]);
    end
  end

  assign use_f2     = f2_valid_q && f2_hit_q && !f2_kill_i && !f2_fault_i;
  assign miss_f2    = f2_valid_q && !f2_hit_q && in_itcm(f2_line_q) && !f2_kill_i && !f2_fault_i;
  assign inv2       = ~v_q[s2];
  // a pending line is kept until its instruction commits or lock mode ends, so a line fetched
  // ahead in the locking pass never evicts one whose instruction has yet to commit
  assign repl2      = ~v_q[s2] | (e_q[s2] & ~l_q[s2] & ~p_q[s2]);
  assign victim     = first_from((inv2 != '0) ? inv2 : repl2, ptr_q[s2]);
  assign alloc      = miss_f2 && (repl2 != '0);

  assign f2_hit_o   = f2_valid_q && f2_hit_q;
  assign f2_rdata_o = data_q[s2][f2_way_q];
  // the set of the next line is the incremented set index (the tag does not select data)
  idx_t s2n;  // set of the second line of the F2 pair

  assign s2n         = (IdxW > 0) ? s2 + idx_t'(1) : '0;
  assign f2_hit2_o   = f2_valid_q && f2_pair_q && f2_hit2_q;
  assign f2_rdata2_o = data_q[s2n][f2_way2_q];

  // -----------------------------------------------------------------------------------------------
  // F1 lookup: one lookup per candidate from registered addresses, in parallel with the F1
  // source select of fetch; the select enters only the final AND-OR. The way overwritten by this
  // cycle's allocation does not hit (its data changes at the end of the cycle); the line being
  // allocated hits through the bypass (its data is in the array when F2 reads it).
  // -----------------------------------------------------------------------------------------------
  logic      [NumLookup-1:0] cand_hit;
  way_t      [NumLookup-1:0] cand_way;
  way_mask_t [NumLookup-1:0] cand_tag_hit;  // per way, for the assertions
  way_mask_t                 victim_mask;

  assign victim_mask = alloc ? way_onehot(victim) : '0;

  always_comb begin
    for (int unsigned c = 0; c < NumLookup; c++) begin
      idx_t sc;
      logic byp;
      sc = set_of(lk_cand_i[c]);
      for (int unsigned w = 0; w < Ways; w++) begin
        cand_tag_hit[c][w] = v_q[sc][w] && (tag_q[sc][w] == tag_of(lk_cand_i[c])) &&
            !(!KillCand[c] && victim_mask[w] && (sc == s2));
      end
      byp         = !KillCand[c] && alloc && (lk_cand_i[c] == f2_line_q);
      cand_hit[c] = in_itcm(lk_cand_i[c]) && ((cand_tag_hit[c] != '0) || byp);
      cand_way[c] = byp ? victim : first_way(cand_tag_hit[c]);
    end
  end

  way_t lk_way;  // way of the selected candidate

  always_comb begin
    lk_hit_o = 1'b0;
    lk_way   = '0;
    for (int unsigned c = 0; c < NumLookup; c++) begin
      lk_hit_o |= lk_sel_i[c] && cand_hit[c];
      lk_way |= lk_sel_i[c] ? cand_way[c] : '0;
    end
  end

  assign evt_hit_o = lk_fire_i && lk_hit_o;

  // -----------------------------------------------------------------------------------------------
  // F1 lookup of the second line of a pair (the line after each candidate). The set index is
  // incremented; when it wraps the next line is in set 0 with tag(a) + 1, which is compared as
  // tag(a) against the tags of set 0 minus one (from registers), so no adder follows the
  // candidate address. No bypass: the second line is never allocated by the pair, and a miss only
  // means that its bank is read. The way that this cycle's allocation overwrites does not hit.
  // Fetch pairs only lines whose successor is in the ITCM.
  // -----------------------------------------------------------------------------------------------
  logic      [NumLookup-1:0] cand_hit2;
  way_t      [NumLookup-1:0] cand_way2;
  way_mask_t [NumLookup-1:0] cand_tag_hit2;
  tag_t      [     Ways-1:0] tag0_dec;  // the tags of set 0, minus one

  always_comb begin
    for (int unsigned w = 0; w < Ways; w++) begin
      tag0_dec[w] = tag_q[0][w] - tag_t'(1);
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NumLookup; c++) begin
      idx_t sc;
      logic wrap;  // the set index wraps: the next line has the next tag
      tag_t tc;
      sc   = set_of(lk_cand_i[c]);
      wrap = (IdxW == 0) || (sc == idx_t'((1 << IdxW) - 1));
      tc   = tag_of(lk_cand_i[c]);
      sc   = (IdxW > 0) ? sc + idx_t'(1) : '0;
      for (int unsigned w = 0; w < Ways; w++) begin
        cand_tag_hit2[c][w] = v_q[sc][w] &&
            (wrap ? (tag0_dec[w] == tc) : (tag_q[sc][w] == tc)) &&
            !(!KillCand[c] && victim_mask[w] && (sc == s2));
      end
      cand_hit2[c] = in_itcm(lk_cand_i[c]) && (cand_tag_hit2[c] != '0);
      cand_way2[c] = first_way(cand_tag_hit2[c]);
    end
  end

  way_t lk_way2;  // way of the selected candidate's second line

  always_comb begin
    lk_hit2_o = 1'b0;
    lk_way2   = '0;
    for (int unsigned c = 0; c < NumLookup; c++) begin
      lk_hit2_o |= lk_pair_i && lk_sel_i[c] && cand_hit2[c];
      lk_way2 |= lk_sel_i[c] ? cand_way2[c] : '0;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // F2 register
  // -----------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f2_valid_q <= 1'b0;
      f2_hit_q   <= 1'b0;
      f2_pair_q  <= 1'b0;
      f2_hit2_q  <= 1'b0;
      cm_valid_q <= '0;
    end else begin
      f2_valid_q <= lk_fire_i;
      f2_hit_q   <= lk_fire_i && lk_hit_o;
      f2_pair_q  <= lk_fire_i && lk_pair_i;
      f2_hit2_q  <= lk_fire_i && lk_hit2_o;
      cm_valid_q <= cm_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lk_fire_i) begin
      f2_way_q  <= lk_way;
      f2_way2_q <= lk_way2;
      f2_line_q <= lk_line_i;
    end
  end

  // The commit lines are registered: the lock at commit is applied in the next cycle, away from
  // the W commit decision. They index the lock-bit update (qualified by cm_valid_q), so they are
  // reset like control state: the lock bits' next state then never depends on an unknown line,
  // also where a netlist does not simplify the qualification away.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cm_line_q <= '0;
    end else begin
      for (int unsigned k = 0; k < 2; k++) begin
        if (cm_valid_i[k]) begin
          cm_line_q[k] <= cm_line_i[k];
        end
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Lock at commit: the pending way of each committed instruction's line (the ways of one set
  // compared in parallel, at most one matches). The tag holds only the address bits inside the
  // ITCM, so a committed instruction outside the ITCM is excluded by its upper bits.
  // -----------------------------------------------------------------------------------------------
  way_mask_t [1:0] cm_hit;  // per commit, the pending way that holds its line
  idx_t      [1:0] cm_set;

  always_comb begin
    for (int unsigned k = 0; k < 2; k++) begin
      cm_set[k] = set_of(cm_line_q[k]);
      for (int unsigned w = 0; w < Ways; w++) begin
        // the way this cycle's allocation overwrites holds another line from now on
        cm_hit[k][w] = cm_valid_q[k] && in_itcm(cm_line_q[k]) && v_q[cm_set[k]][w] &&
            p_q[cm_set[k]][w] && (tag_q[cm_set[k]][w] == tag_of(cm_line_q[k])) &&
            !(victim_mask[w] && (cm_set[k] == s2));
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Next state of the line bits, in the order of the specification: use, allocation, lock at
  // commit, release, pending end, unlock all, invalidate all. A use and an allocation never meet
  // in one cycle (the F2 line either hit or missed).
  // -----------------------------------------------------------------------------------------------
  way_mask_t [Sets-1:0] v_d;
  way_mask_t [Sets-1:0] e_d;
  way_mask_t [Sets-1:0] l_d;
  way_mask_t [Sets-1:0] p_d;
  logic                 pend_end;  // every pending state ends
  way_t      [Sets-1:0] ptr_d;
  logic                 release_all;  // no loop armed: no line is held

  assign release_all = (hwl_arm_i == '0);

  always_comb begin
    e_d = e_q;
    if (use_f2) begin
      e_d[s2][f2_way_q] = !hold;
    end
    if (alloc) begin
      e_d[s2][victim] = !hold;
    end
    if (release_all) begin
      e_d = '1;
    end
  end

  always_comb begin
    v_d = v_q;
    if (alloc) begin
      v_d[s2][victim] = 1'b1;
    end
    if (inval_all_i) begin
      v_d = '0;
    end
  end

  assign pend_end = !lock_mode_i || unlock_all_i || inval_all_i;

  // A line is locked only when an instruction that starts in it commits: an allocation in lock
  // mode only makes it pending, so lines fetched on a wrong path never get L.
  always_comb begin
    l_d = l_q;
    if (alloc) begin
      l_d[s2][victim] = 1'b0;
    end
    for (int unsigned k = 0; k < 2; k++) begin
      l_d[cm_set[k]] = l_d[cm_set[k]] | cm_hit[k];
    end
    if (unlock_all_i) begin
      l_d = '0;
    end
  end

  always_comb begin
    p_d = p_q;
    if (alloc) begin
      p_d[s2][victim] = lock_mode_i;
    end
    for (int unsigned k = 0; k < 2; k++) begin
      p_d[cm_set[k]] = p_d[cm_set[k]] & ~cm_hit[k];
    end
    if (pend_end) begin
      p_d = '0;
    end
  end

  // Fill pointer: the way after the victim, modulo the number of ways.
  always_comb begin
    ptr_d = ptr_q;
    if (alloc) begin
      ptr_d[s2] = (Ways > 1) ? (victim + way_t'(1)) : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v_q   <= '0;
      e_q   <= '0;
      l_q   <= '0;
      p_q   <= '0;
      ptr_q <= '0;
    end else begin
      v_q   <= v_d;
      e_q   <= e_d;
      l_q   <= l_d;
      p_q   <= p_d;
      ptr_q <= ptr_d;
    end
  end

  // Tags: written at allocation only.
  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < Sets; s++) begin
      for (int unsigned w = 0; w < Ways; w++) begin
        if (alloc && (s2 == idx_t'(s)) && (victim == way_t'(w))) begin
          tag_q[s][w] <= tag_of(f2_line_q);
        end
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Data array: flops on a clock that is gated open only in cycles with an allocation, so the
  // array is idle while a loop runs from the buffer. Each line has its own write enable.
  // -----------------------------------------------------------------------------------------------
  logic data_clk;

  od_clk_gate u_data_cg (
      .clk_i    (clk_i),
      .en_i     (alloc),
      .test_en_i(test_en_i),
      .clk_o    (data_clk)
  );

  always_ff @(posedge data_clk) begin
    for (int unsigned s = 0; s < Sets; s++) begin
      for (int unsigned w = 0; w < Ways; w++) begin
        if (alloc && (s2 == idx_t'(s)) && (victim == way_t'(w))) begin
          data_q[s][w] <= f2_wdata_i;
        end
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Debug read port: the line as it is during the request cycle; no state is touched.
  // -----------------------------------------------------------------------------------------------
  logic       dbg_valid_q;
  tag_t       dbg_tag_q;
  idx_t       dbg_set_q;
  logic       dbg_v_q;
  logic       dbg_e_q;
  logic       dbg_l_q;
  line_data_t dbg_data_q;
  idx_t       dbg_set;
  way_t       dbg_way;

  assign dbg_set = (IdxW > 0) ? dbg_set_i : '0;
  assign dbg_way = (WayW > 0) ? dbg_way_i : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dbg_valid_q <= 1'b0;
    end else begin
      dbg_valid_q <= dbg_req_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dbg_req_i) begin
      dbg_tag_q  <= tag_q[dbg_set][dbg_way];
      dbg_set_q  <= dbg_set;
      dbg_v_q    <= v_q[dbg_set][dbg_way];
      dbg_e_q    <= e_q[dbg_set][dbg_way];
      dbg_l_q    <= l_q[dbg_set][dbg_way];
      dbg_data_q <= data_q[dbg_set][dbg_way];
    end
  end

  // Line address: ITCM base bits above the ITCM size, the tag, the set.
  always_comb begin
    dbg_line_o               = ItcmLineBase;
    dbg_line_o[3+IdxW+:TagW] = dbg_tag_q;
    if (IdxW > 0) begin
      dbg_line_o[3+:IdxPW] = dbg_set_q;
    end
  end

  assign dbg_valid_o = dbg_valid_q;
  assign dbg_v_o     = dbg_v_q;
  assign dbg_e_o     = dbg_e_q;
  assign dbg_l_o     = dbg_l_q;
  assign dbg_data_o  = dbg_data_q;

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  a_sel_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(lk_sel_i))
  else $error("od_loop_buffer: candidate select not one-hot");

  line_addr_t sel_line;  // the selected candidate, for the check below

  always_comb begin
    sel_line = '0;
    for (int unsigned c = 0; c < NumLookup; c++) begin
      sel_line |= lk_sel_i[c] ? lk_cand_i[c] : '0;
    end
  end

  a_sel_line :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni) (lk_sel_i != '0) |-> (lk_line_i == sel_line)
  )
  else $error("od_loop_buffer: selected candidate differs from the F1 line");

  // a candidate looked up without the bypass is selected only in a cycle that allocates nothing
  a_kill_cand :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((lk_sel_i & KillCand) != '0) |-> f2_kill_i)
  else $error("od_loop_buffer: a redirect candidate selected without the F2 kill");

  for (genvar c = 0; c < NumLookup; c++) begin : g_a_cand
    a_one_way :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(cand_tag_hit[c]))
    else $error("od_loop_buffer: a line is held in two ways");
  end

  a_hit_itcm :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lk_hit_o |-> in_itcm(lk_line_i))
  else $error("od_loop_buffer: hit outside the ITCM");

  a_alloc_miss :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc |-> !f2_hit_q)
  else $error("od_loop_buffer: allocation of a line that hit");

  a_victim_repl :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc |-> repl2[victim])
  else $error("od_loop_buffer: victim is not replaceable");

  for (genvar k = 0; k < 2; k++) begin : g_a_cm
    a_cm_one_way :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(cm_hit[k]))
    else $error("od_loop_buffer: a committed line is pending in two ways");
  end

  a_pair_succ_itcm :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lk_pair_i |-> in_itcm(
      lk_line_i + line_addr_t'(1)
  ))
  else $error("od_loop_buffer: pair whose second line is outside the ITCM");

  a_pending_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (p_q & ~v_q) == '0)
  else $error("od_loop_buffer: an invalid line is lock-pending");

  a_lock_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (p_q & l_q) == '0)
  else $error("od_loop_buffer: a line both locked and pending");

  a_ctrl_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        lk_fire_i,
        lk_sel_i,
        lk_pair_i,
        cm_valid_i,
        f2_kill_i,
        f2_fault_i,
        lock_mode_i,
        unlock_all_i,
        inval_all_i,
        dbg_req_i,
        hwl_arm_i
      }
  ))
  else $error("od_loop_buffer: unknown control input");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
