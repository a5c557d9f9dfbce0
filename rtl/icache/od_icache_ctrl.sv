// od_icache_ctrl: request queue, lookup and answers of the instruction cache (doc/icache.rst,
// Request queue and lookup, Miss sequence, Bypass, Parity errors).
// Function: every accepted request enters the queue and leaves it with its answer, in order.
// One L1 lookup per cycle (after the operations of od_icache_state that claim the slot): the
// head when it needs one, else the entry after a head that answers this cycle, else fetch's
// new request (its late F1 address) when it will be the head next cycle. The head answers when
// each of its parts (one fetch line, two for a pair) is available from a fill buffer or hits in
// its L2; a missing part allocates a fill buffer (one per cycle; a next-line prefetch decided
// with it allocates the second); bypass entries are read as single beats in request order while
// every older entry is bypass.
// Latency: a hit answers in the cycle after its request; a miss L + 3 cycles later (doc).
// Handshakes: req_ready_o is 1 (fetch keeps at most Cfg.axim_rd_outstanding outstanding);
// rsp_o valid only; kill_i empties the queue of the requests accepted before it.
module od_icache_ctrl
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
    input  logic                                    clk_i,            // core clock
    input  logic                                    rst_ni,           // asynchronous reset, low
    // Fetch side
    input  od_ic_req_t                              req_i,            // F1 request
    output logic                                    req_ready_o,      // always 1
    input  logic                                    kill_i,           // fetch's kill_f2
    output od_ic_rsp_t                              rsp_o,            // in request order
    // Control
    input  od_ic_ctl_t                              ctl_i,
    input  od_ic_nc_t                               nc_i,
    // L1 slot
    input  logic                                    p1_req_i,         // od_icache_state takes it
    output logic                                    slot_free_o,      // no lookup needs it
    output logic                                    lk_rd_o,          // lookup read
    output logic         [   IdxW+1:0]              lk_sp_o,          // {set, fetch line}
    // Array outputs (L2)
    input  logic         [IC_WAYS-1:0][   TagW-1:0] tag_cur_i,
    input  logic         [IC_WAYS-1:0]              tag_cur_perr_i,
    input  logic         [IC_WAYS-1:0][   TagW-1:0] tag_nxt_i,
    input  logic         [IC_WAYS-1:0]              tag_nxt_perr_i,
    input  logic         [IC_WAYS-1:0][       63:0] dat_a_i,
    input  logic         [IC_WAYS-1:0][        1:0] dat_a_perr_i,
    input  logic         [IC_WAYS-1:0][       63:0] dat_b_i,
    input  logic         [IC_WAYS-1:0][        1:0] dat_b_perr_i,
    // Valid, LRU and parity invalidation (od_icache_state): [0] part A's set, [1] the next set
    input  logic         [IC_WAYS-1:0][   Sets-1:0] valid_i,
    output logic         [        1:0][IC_WAYS-1:0] perr_inv_o,
    output logic         [        1:0][   IdxW-1:0] perr_set_o,
    input  logic         [IC_WAYS-1:0]              pf_perr_i,        // lines the probe clears
    input  logic         [   IdxW-1:0]              pf_perr_set_i,    // ... in this set
    output logic         [        1:0]              lru_upd_o,
    output logic         [        1:0][   IdxW-1:0] lru_set_o,
    output logic         [        1:0]              lru_way_o,
    // Fill buffers (od_icache_fill)
    input  logic                                    alloc_ok_i,
    output logic                                    alloc_o,
    output line_addr_t                              alloc_line_o,
    output logic                                    byp_valid_o,
    output line_addr_t                              byp_line_o,
    input  logic                                    byp_taken_i,
    input  od_line_rsp_t                            byp_beat_i,
    output line_addr_t   [        1:0]              lkf_line_o,
    input  logic         [        1:0]              lkf_match_i,
    input  logic         [        1:0]              lkf_idx_i,
    input  logic         [        1:0]              lkf_ready_i,
    input  logic         [        1:0][       63:0] lkf_data_i,
    input  logic         [        1:0]              lkf_err_i,
    output logic         [     NL-1:0]              hold_o,
    output logic                                    pf_load_o,        // next-line prefetch
    output cl_addr_t                                pf_cl_o,          // ... of this line
    input  logic                                    pf_busy_i,        // a prefetch is pending
    input  logic                                    fill_busy_i,      // a fill buffer is busy
    // Parity event (to the registers and the ECC status)
    output logic                                    perr_o,           // one or more events
    output logic         [        2:0]              perr_n_o,         // events (lines) this cycle
    output logic                                    perr_pulse_o,     // one cycle per event
    output logic                                    perr_tag_o,       // the first error: a tag's
    output logic                                    perr_way_o,
    output cl_addr_t                                perr_cl_o,
    // Events
    output logic                                    evt_hit_o,
    output logic                                    evt_miss_cycle_o
);

  localparam int unsigned Depth = Cfg.axim_rd_outstanding;
  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CntW = $clog2(Depth + 1);

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_icache_ctrl: illegal configuration");
  end
  if (Cfg.icache_ways != IC_WAYS) begin : g_check_ways
    $error("od_icache_ctrl: Cfg.icache_ways must be 2");
  end

  function automatic logic [PtrW-1:0] wrap_add(logic [PtrW-1:0] p, logic [CntW-1:0] n);
    logic [4:0] s;  // Depth <= 8: pointer and count fit in four bits
    s = 5'(p) + 5'(n);
    return (s >= 5'(Depth)) ? PtrW'(s - 5'(Depth)) : PtrW'(s);
  endfunction

  // Bypass class: the cache is disabled or the line is in the non-cacheable window. These
  // functions take the whole fetch-line address and use a field of it.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic is_byp(line_addr_t a);
    return !ctl_i.en || (nc_i.en && (((a[31:5] ^ nc_i.base) & nc_i.mask) == '0));
  endfunction

  function automatic logic [IdxW-1:0] la_set(line_addr_t a);
    return a[5+:IdxW];
  endfunction

  function automatic logic [TagW-1:0] la_tag(line_addr_t a);
    return a[31-:TagW];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // -----------------------------------------------------------------------------------------------
  // Request queue
  // -----------------------------------------------------------------------------------------------
  line_addr_t [Depth-1:0] q_addr_q;
  logic       [Depth-1:0] q_pair_q;
  logic       [Depth-1:0] q_byp_q;  // the entry's class, decided at acceptance
  logic       [ PtrW-1:0] head_q;
  logic       [ CntW-1:0] cnt_q;
  logic       [ PtrW-1:0] tail;  // where this cycle's request is written
  logic       [ PtrW-1:0] h1;  // the entry after the head
  logic                   push;
  logic                   pop;
  logic                   answer;  // the head is answered this cycle

  assign req_ready_o = 1'b1;
  assign push        = req_i.valid;
  assign pop         = answer && !kill_i;
  assign tail        = kill_i ? head_q : wrap_add(head_q, cnt_q);
  assign h1          = wrap_add(head_q, CntW'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      cnt_q  <= '0;
    end else if (kill_i) begin
      cnt_q <= CntW'(push);
    end else begin
      head_q <= pop ? h1 : head_q;
      cnt_q  <= cnt_q + CntW'(push) - CntW'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      q_addr_q[tail] <= req_i.addr;
      q_pair_q[tail] <= req_i.pair;
      q_byp_q[tail]  <= is_byp(req_i.addr);
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Head and its parts (registers)
  // -----------------------------------------------------------------------------------------------
  line_addr_t h_a;  // part A: the requested fetch line
  line_addr_t h_b;  // part B: the next fetch line (pairs)
  logic h_valid;
  logic h_pair;
  logic h_byp;
  logic h_cross;  // part B is in the next set (A is the last fetch line of its line)
  logic look_q;  // a lookup read last cycle ...
  logic [PtrW-1:0] look_idx_q;  // ... for this entry
  logic h_look;  // the array outputs are the head's lookup
  logic wait_q;  // the head waits for beats only

  assign h_valid       = cnt_q != '0;
  assign h_a           = q_addr_q[head_q];
  assign h_b           = h_a + 29'd1;
  assign h_pair        = q_pair_q[head_q];
  assign h_byp         = q_byp_q[head_q];
  assign h_cross       = h_a[4:3] == 2'd3;
  assign h_look        = look_q && (look_idx_q == head_q) && h_valid && !h_byp;

  assign lkf_line_o[0] = h_a;
  assign lkf_line_o[1] = h_b;

  // -----------------------------------------------------------------------------------------------
  // L2 of the head: hits and parity per part and way
  // -----------------------------------------------------------------------------------------------
  logic [   IdxW-1:0] set_a;
  logic [   IdxW-1:0] set_b;
  logic [IC_WAYS-1:0] good_a;  // valid, tag equal, parity good
  logic [IC_WAYS-1:0] good_b;
  logic [IC_WAYS-1:0] perr_a;  // the line of that way fails its parity
  logic [IC_WAYS-1:0] perr_b;
  logic               arr_a;  // part A hits in the arrays (head lookup)
  logic               arr_b;
  logic               way_a;
  logic               way_b;

  assign set_a = la_set(h_a);
  assign set_b = la_set(h_b);

  for (genvar w = 0; w < IC_WAYS; w++) begin : g_hit
    logic [TagW-1:0] tb;
    logic            tb_perr;
    logic            eq_a;
    logic            eq_b;

    assign tb = h_cross ? tag_nxt_i[w] : tag_cur_i[w];
    assign tb_perr = h_cross ? tag_nxt_perr_i[w] : tag_cur_perr_i[w];
    assign eq_a = valid_i[w][set_a] && (tag_cur_i[w] == la_tag(h_a));
    assign eq_b = valid_i[w][set_b] && (tb == la_tag(h_b));
    assign perr_a[w] = ctl_i.pchk && valid_i[w][set_a] &&
                       (tag_cur_perr_i[w] || (eq_a && (dat_a_perr_i[w] != '0)));
    assign perr_b[w] = ctl_i.pchk && valid_i[w][set_b] &&
                       (tb_perr || (eq_b && (dat_b_perr_i[w] != '0)));
    assign good_a[w] = eq_a && !perr_a[w];
    assign good_b[w] = eq_b && !perr_b[w];
  end

  assign arr_a = h_look && (good_a != '0);
  assign arr_b = h_look && (good_b != '0);
  assign way_a = good_a[1];
  assign way_b = good_b[1];

  // -----------------------------------------------------------------------------------------------
  // Availability and the answer
  // -----------------------------------------------------------------------------------------------
  logic        fm_a;  // a fill buffer holds part A's line
  logic        fm_b;
  logic        av_a;
  logic        av_b;
  logic        ans_cached;
  logic        ans_byp;
  logic        bb_q;  // the first beat of a bypass pair has arrived
  logic [63:0] bb_data_q;
  logic        bb_err_q;

  assign fm_a       = lkf_match_i[0];
  assign fm_b       = lkf_match_i[1];
  assign av_a       = fm_a ? lkf_ready_i[0] : arr_a;
  assign av_b       = fm_b ? lkf_ready_i[1] : arr_b;
  assign ans_cached = h_valid && !h_byp && av_a && (!h_pair || av_b);
  assign ans_byp    = h_valid && h_byp && byp_beat_i.valid && (!h_pair || bb_q);
  assign answer     = ans_cached || ans_byp;

  always_comb begin
    rsp_o       = '0;
    rsp_o.valid = answer && !kill_i;
    if (h_byp) begin
      rsp_o.data  = h_pair ? bb_data_q : byp_beat_i.data;
      rsp_o.err   = h_pair ? bb_err_q : byp_beat_i.err;
      rsp_o.data2 = byp_beat_i.data;
      rsp_o.err2  = byp_beat_i.err;
    end else begin
      rsp_o.data  = fm_a ? lkf_data_i[0] : dat_a_i[way_a];
      rsp_o.err   = fm_a && lkf_err_i[0];
      rsp_o.data2 = fm_b ? lkf_data_i[1] : dat_b_i[way_b];
      rsp_o.err2  = fm_b && lkf_err_i[1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bb_q <= 1'b0;
    end else if (kill_i || pop) begin
      bb_q <= 1'b0;
    end else if (h_valid && h_byp && h_pair && byp_beat_i.valid) begin
      bb_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (byp_beat_i.valid && !bb_q) begin
      bb_data_q <= byp_beat_i.data;
      bb_err_q  <= byp_beat_i.err;
    end
  end

  // Fill buffers holding a part of the head are not freed
  for (genvar i = 0; i < NL; i++) begin : g_hold
    assign hold_o[i] = h_valid && !h_byp &&
                       ((fm_a && (lkf_idx_i[0] == 1'(i))) ||
                        (h_pair && fm_b && (lkf_idx_i[1] == 1'(i))));
  end

  // LRU: every part answered from the arrays
  assign lru_upd_o[0] = ans_cached && !kill_i && !fm_a;
  assign lru_upd_o[1] = ans_cached && !kill_i && h_pair && !fm_b;
  assign lru_set_o[0] = set_a;
  assign lru_set_o[1] = set_b;
  assign lru_way_o[0] = way_a;
  assign lru_way_o[1] = way_b;

  assign evt_hit_o = lru_upd_o[0] || lru_upd_o[1];
  assign evt_miss_cycle_o = h_valid && !h_byp && !ans_cached &&
                            ((fm_a && !lkf_ready_i[0]) || (h_pair && fm_b && !lkf_ready_i[1]));

  // -----------------------------------------------------------------------------------------------
  // Misses, the wait state and the next-line prefetch
  // -----------------------------------------------------------------------------------------------
  logic                   miss_a;
  logic                   miss_b;
  logic                   lfb_a;  // part A is (now) in a fill buffer
  logic                   lfb_b;
  logic                   wait_d;
  cl_addr_t               nl_cl;  // the line after part A's
  logic                   nl_present;  // it hits in the other set bank's tags
  logic     [        1:0] ways_ok;
  logic     [   IdxW-1:0] nl_set;
  logic     [IC_WAYS-1:0] nl_perr;  // a valid line of the next set whose tag parity fails
  logic     [IC_WAYS-1:0] nl_inv;  // ... cleared: the next-line prefetch is decided

  assign miss_a       = h_look && !fm_a && !arr_a;
  assign miss_b       = h_look && h_pair && !fm_b && !arr_b;
  assign alloc_o      = (miss_a || miss_b) && alloc_ok_i && !kill_i;
  assign alloc_line_o = miss_a ? h_a : h_b;
  assign lfb_a        = fm_a || (alloc_o && miss_a);
  assign lfb_b        = fm_b || (alloc_o && !miss_a && miss_b);

  always_comb begin
    wait_d = wait_q;
    if (kill_i || pop) begin
      wait_d = 1'b0;
    end else if (wait_q && !(fm_a && (!h_pair || fm_b))) begin
      // an invalidation took the buffer away (it no longer answers lookups): look up again
      wait_d = 1'b0;
    end else if (h_look) begin
      wait_d = lfb_a && (!h_pair || lfb_b);
    end
  end

  assign nl_cl   = h_a[31:5] + 27'd1;
  assign nl_set  = la_set({nl_cl, 2'b00});
  assign ways_ok = ctl_i.alloc & ~ctl_i.lock;

  always_comb begin
    nl_present = 1'b0;
    for (int unsigned w = 0; w < IC_WAYS; w++) begin
      nl_perr[w] = ctl_i.pchk && valid_i[w][nl_set] && tag_nxt_perr_i[w];
      nl_present |= valid_i[w][nl_set] && !nl_perr[w] && (tag_nxt_i[w] == la_tag({nl_cl, 2'b00}));
    end
  end

  // The prefetch is decided in the miss's L2 cycle or never. Only a miss in part A's line has the
  // next line's tags in its lookup. No busy fill buffer: the demand miss takes one and a second
  // is free, and no buffer holds the next line. No prefetch pending or in flight (PFBUSY): an
  // odicpf keeps its claim on the second buffer. Every term but the tag compare and alloc_o is a
  // register or a compare of registers.
  assign pf_load_o = ctl_i.pfen && alloc_o && (alloc_line_o[31:5] == h_a[31:5]) && !nl_present &&
                     (h_a[11:5] != '1) && !is_byp(
      {nl_cl, 2'b00}
  ) && (ways_ok != '0) && !pf_busy_i && !fill_busy_i;
  assign pf_cl_o = nl_cl;

  // A line of the next set whose tag fails its parity counts as missing; when the prefetch is
  // decided it is cleared with its event, as a lookup clears one, so the prefetched line is never
  // valid in two ways (the victim is chosen at the fill write, after the clear).
  assign nl_inv = pf_load_o ? nl_perr : '0;

  // -----------------------------------------------------------------------------------------------
  // Parity invalidation and the events: one per line (way and set) with an error. Port 0 is part
  // A's set (part B too when the pair stays in the line), port 1 the next set (part B of a pair
  // that crosses, and the next-line test). The probe's lines (od_icache_state clears them) come
  // in a cycle without a head lookup: the probe took the lookup's slot.
  // -----------------------------------------------------------------------------------------------
  logic [IC_WAYS-1:0] pa;  // part A's lines with an error
  logic [IC_WAYS-1:0] pb;  // part B's
  logic [IC_WAYS-1:0] lines0;  // events in port 0's set, or the probe's
  logic [IC_WAYS-1:0] lines1;  // events in the next set

  assign pa            = h_look ? perr_a : '0;
  assign pb            = (h_look && h_pair) ? perr_b : '0;
  assign perr_inv_o[0] = h_cross ? pa : (pa | pb);
  assign perr_inv_o[1] = h_cross ? (pb | nl_inv) : nl_inv;
  assign perr_set_o[0] = set_a;
  assign perr_set_o[1] = nl_set;
  assign lines0        = perr_inv_o[0] | pf_perr_i;
  assign lines1        = perr_inv_o[1];
  assign perr_o        = (lines0 != '0) || (lines1 != '0);
  assign perr_n_o      = 3'(lines0[0]) + 3'(lines0[1]) + 3'(lines1[0]) + 3'(lines1[1]);

  // One pulse per event: the first event of a cycle pulses in it, the others in the next cycles
  localparam int unsigned OwedW = 4;
  logic [OwedW-1:0] owed_q;  // pulses still owed
  logic [OwedW-1:0] owed_d;

  assign perr_pulse_o = perr_o || (owed_q != '0);
  assign owed_d       = owed_q + OwedW'(perr_n_o) - OwedW'(perr_pulse_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_d;
    end
  end

  // The record: part A's event before part B's, then the next line's, way 0 before way 1 (the
  // probe's events come alone)
  always_comb begin
    if (pf_perr_i != '0) begin
      perr_way_o = !pf_perr_i[0];
      perr_tag_o = 1'b1;
      perr_cl_o  = {tag_cur_i[perr_way_o], pf_perr_set_i};
    end else if (pa != '0) begin
      perr_way_o = !pa[0];
      perr_tag_o = tag_cur_perr_i[perr_way_o];
      perr_cl_o  = {tag_cur_i[perr_way_o], set_a};
    end else if (pb != '0) begin
      perr_way_o = !pb[0];
      perr_tag_o = h_cross ? tag_nxt_perr_i[perr_way_o] : tag_cur_perr_i[perr_way_o];
      perr_cl_o  = h_cross ? {tag_nxt_i[perr_way_o], set_b} : {tag_cur_i[perr_way_o], set_b};
    end else begin
      perr_way_o = !nl_inv[0];
      perr_tag_o = 1'b1;
      perr_cl_o  = {tag_nxt_i[perr_way_o], nl_set};
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Lookup slot: the head when it needs a lookup, else the entry or request that becomes the
  // head next cycle when the head answers now (a head in LOOK is assumed to hit)
  // -----------------------------------------------------------------------------------------------
  logic       h_live;  // the queue is kept this cycle
  logic       exp_ans;  // the head is expected to answer this cycle
  logic       cand_head;
  logic       cand_next;
  logic       cand_new;
  logic       lookup;
  /* verilator lint_off UNUSEDSIGNAL */
  line_addr_t lk_line;  // the arrays take its set and fetch line
  /* verilator lint_on UNUSEDSIGNAL */

  assign h_live = h_valid && !kill_i;
  assign exp_ans   = h_byp ? (byp_beat_i.valid && (!h_pair || bb_q)) :
                     (h_look || (fm_a && lkf_ready_i[0] && (!h_pair || (fm_b && lkf_ready_i[1]))));
  assign cand_head = h_live && !h_byp && !exp_ans && !wait_q;
  assign cand_next = h_live && exp_ans && ((CntW + 1)'(cnt_q) >= (CntW + 1)'(2)) && !q_byp_q[h1];
  assign cand_new = req_i.valid && (!h_live || (exp_ans && (cnt_q == CntW'(1))));
  assign lookup = !p1_req_i && (cand_head || cand_next || cand_new);

  assign slot_free_o = !(cand_head || cand_next || cand_new);
  assign lk_rd_o = lookup;
  assign lk_line = cand_head ? h_a : (cand_next ? q_addr_q[h1] : req_i.addr);
  assign lk_sp_o = lk_line[IdxW+4:3];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_q <= 1'b0;
      wait_q <= 1'b0;
    end else begin
      look_q <= lookup;
      wait_q <= wait_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup) begin
      look_idx_q <= cand_head ? head_q : (cand_next ? h1 : tail);
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Bypass reads: in request order while every older entry is bypass. A read not yet taken is
  // withdrawn in a kill cycle (its entry is discarded; the line-request interface allows it), so
  // only reads taken before the kill are answered by the BIU and dropped.
  // -----------------------------------------------------------------------------------------------
  logic [CntW-1:0] iss_cnt_q;  // leading entries whose reads were all taken
  logic            ipart_q;  // the first read of the next entry (a pair) was taken
  logic [PtrW-1:0] ie;  // the entry to issue
  logic            ie_exists;
  logic            ie_done;  // its last read is taken this cycle
  logic            pop_issued;

  assign ie          = wrap_add(head_q, iss_cnt_q);
  assign ie_exists   = iss_cnt_q < cnt_q;
  assign byp_valid_o = ie_exists && q_byp_q[ie] && !kill_i;
  assign byp_line_o  = ipart_q ? (q_addr_q[ie] + 29'd1) : q_addr_q[ie];
  assign ie_done     = byp_taken_i && (!q_pair_q[ie] || ipart_q);
  assign pop_issued  = pop && h_byp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iss_cnt_q <= '0;
      ipart_q   <= 1'b0;
    end else if (kill_i) begin
      iss_cnt_q <= '0;
      ipart_q   <= 1'b0;
    end else begin
      iss_cnt_q <= iss_cnt_q + CntW'(ie_done) - CntW'(pop_issued);
      if (byp_taken_i) begin
        ipart_q <= !ie_done;
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !kill_i |-> ((cnt_q + CntW'(push) - CntW'(pop)) <= CntW'(Depth)))
  else $error("od_icache_ctrl: more requests than the queue holds");

  a_one_way_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) h_look |-> !(good_a[0] && good_a[1]))
  else $error("od_icache_ctrl: both ways hit part A");

  a_one_way_b :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (h_look && h_pair) |-> !(good_b[0] && good_b[1]))
  else $error("od_icache_ctrl: both ways hit part B");

  a_rsp_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_o.valid |-> h_valid)
  else $error("od_icache_ctrl: a response without a queued request");

  a_byp_beat_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (byp_beat_i.valid && !kill_i) |-> (h_valid && h_byp && ((iss_cnt_q != '0) || ipart_q)))
  else $error("od_icache_ctrl: a bypass beat that is not the head's");

  a_iss_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) iss_cnt_q <= cnt_q)
  else $error("od_icache_ctrl: more issued entries than queued");

  a_owed_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (OwedW + 1)'(owed_q) + (OwedW + 1)'(perr_n_o) <= (OwedW + 1)'({OwedW{1'b1}}))
  else $error("od_icache_ctrl: more parity pulses owed than the counter holds");

  a_probe_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pf_perr_i != '0) |-> !h_look)
  else $error("od_icache_ctrl: the probe's parity events in a cycle of a head lookup");

  a_alloc_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_o |-> !(fm_a && miss_a))
  else $error("od_icache_ctrl: a miss for a line a fill buffer holds");
`endif

endmodule
