// od_tcm_ref: reference of one TCM (od_tcm_arb with its two od_tcm_bank) written from the TCM
// page: per-bank priority, grants, the starvation counters of the slave and debug requesters
// with their order, need, near and contest rules, the debug request register (the debug request
// is a candidate from the cycle after its presentation, and its wait counts that cycle), the
// forced slots, bank busy state of
// partial writes, read responses one cycle after the grant, and the reference memory. A write
// is visible to every read granted after it (the memory is updated at the grant; a partial
// write merges into the word as it is at its grant). eval() computes the outputs of the current
// cycle from the inputs and the registered state; commit() applies the rising edge.
// Reset keeps the RAM; a merged partial-write word not yet written when reset comes (in the
// merge or the write-back buffer) may be lost, so that word becomes "old or new" until a read
// or a full write settles it.
class od_tcm_ref;
  typedef enum int {
    SelNone,
    SelCore,
    SelFetch,
    SelDrain,
    SelSlv,
    SelDbg
  } sel_e;

  // Write-back buffer of the bank controller (TCM page, Full and partial writes)
  localparam int unsigned HoldN = 2;

  // Response ports
  typedef enum int {
    PortCore,
    PortFetch,
    PortSlv0,
    PortSlv1,
    PortDbg
  } port_e;
  localparam int unsigned NumPorts = 5;

  typedef struct {
    bit          valid;
    int unsigned bank;
    int unsigned idx;
    word_t       data;
  } rsp_exp_t;

  // Inputs of a cycle
  req_t                          core;
  od_pkg::od_itcm_fetch_req_t    fetch;
  req_t                          drain;
  bit                            drain_first;
  req_t                          slv[NB];
  req_t                          dbg;
  od_tcm_pkg::od_tcm_limit_wr_t  limit_wr;
  bit                            ext_force;

  // Registered state
  int unsigned                   limit_q;
  int unsigned                   wait_q[NB];
  int unsigned                   dwait_q;  // cycles the debug request waited in the arbitration
  req_t                          dbg_q;  // the debug request in the arbitration (the register)
  bit                            gprio_q[NB];
  bit                            fill_q[NB];
  bit                            force_q;
  bit                            mrg_v[NB];  // a partial write merges this cycle
  int unsigned                   mrg_idx[NB];
  bit                            hv[NB][HoldN];  // buffer slots: valid and word index
  int unsigned                   hidx[NB][HoldN];
  word_t                         ram_old[NB][int unsigned];  // RAM word of a pending index
  bit                            ram_amb[NB][int unsigned];  // ... which may be another one
  rsp_exp_t                      rsp[NumPorts];

  // Reference memory; alt: second candidate of a word after a reset; unknown: any value
  word_t                         mem[NB][Words];
  word_t                         alt[NB][int unsigned];
  bit                            unknown[NB][int unsigned];

  // Outputs of the current cycle (eval)
  bit                            o_core_gnt;
  bit                            o_fetch_gnt;
  bit                            o_core_granted;
  bit                            o_fetch_granted;
  bit                            o_drain_gnt;
  bit                            o_slv_gnt[NB];
  bit                            o_dbg_gnt;
  bit                            o_starve;
  bit                            o_force_i;
  bit                            o_conflict;
  sel_e                          o_sel[NB];
  bit                            s_urg[NB];  // the slave request needs the next cycle forced
  bit                            g_urg[NB];  // the debug request, at its bank

  function new();
    reset_regs();
  endfunction

  function void reset_regs();
    limit_q = 32'(od_tcm_pkg::STARVE_LIMIT_RST);
    force_q = 1'b0;
    dwait_q = 0;
    dbg_q   = '0;
    for (int b = 0; b < NB; b++) begin
      wait_q[b]  = 0;
      gprio_q[b] = 1'b0;
      fill_q[b]  = 1'b0;
      mrg_v[b]   = 1'b0;
      for (int k = 0; k < HoldN; k++) hv[b][k] = 1'b0;
      ram_old[b].delete();
      ram_amb[b].delete();
    end
    for (int p = 0; p < NumPorts; p++) begin
      rsp[p].valid = 1'b0;
    end
  endfunction

  // Words held back from the RAM: the merge and the buffer slots
  function int unsigned occupancy(int b);
    int unsigned n;
    n = mrg_v[b];
    for (int k = 0; k < HoldN; k++) n += hv[b][k];
    return n;
  endfunction

  // busy_o: a merged word is not yet in the RAM
  function bit busy(int b);
    return occupancy(b) != 0;
  endfunction

  function bit pending(int b);
    return occupancy(b) != 0;
  endfunction

  // The arbiter's view of a full buffer: a partial write taken while busy, no free cycle since
  function bit full(int b);
    return busy(b) && fill_q[b];
  endfunction

  function int hold_slot(int b, int unsigned i);
    for (int k = 0; k < HoldN; k++) if (hv[b][k] && hidx[b][k] == i) return k;
    return -1;
  endfunction

  // Reset asserted: control state to reset values; the pending merged words may be lost
  function void reset();
    for (int b = 0; b < NB; b++) begin
      foreach (ram_old[b][i]) begin
        // a read through the bypass may have settled the word while the RAM word under it was
        // still ambiguous from an earlier reset: then the RAM word is not known
        if (alt[b].exists(i) || unknown[b].exists(i) || ram_amb[b].exists(i)) begin
          unknown[b][i] = 1'b1;
          alt[b].delete(i);
        end else if (ram_old[b][i] !== mem[b][i]) begin
          alt[b][i] = ram_old[b][i];
        end
      end
    end
    reset_regs();
  endfunction

  static function bit part(req_t r);
    return r.valid && r.we && r.be != '1;
  endfunction

  function void eval();
    bit          dfirst;
    bit          c;
    bit          f;
    bit          d;
    bit          s;
    bit          g;
    bit          lim_on;
    bit          s_near;
    bit          g_near;
    bit          s_starv;
    bit          g_starv;
    bit          s_first;
    bit          g_first;
    bit          f_part;
    bit          sec_part;
    int unsigned n_first;
    int unsigned n_second;
    int unsigned s_need;
    int unsigned g_need;
    bit          fw_s;
    bit          fw_g;
    bit          sw_s;
    bit          sw_g;
    bit          d_ok;
    bit          s_ok;
    bit          g_ok;
    int unsigned fb;
    dfirst          = drain_first && drain.valid;
    o_core_gnt      = !force_q && !dfirst;
    o_fetch_gnt     = IsItcm && !force_q && !core.valid && !dfirst;
    o_core_granted  = core.valid && o_core_gnt;
    o_fetch_granted = fetch.req && o_fetch_gnt;
    fb              = bank_of(fetch_offset(fetch.addr));
    lim_on          = limit_q != 0;
    for (int b = 0; b < NB; b++) begin
      c       = o_core_granted && bank_of(core.addr) == b;
      f       = o_fetch_granted && fb == b;
      d       = drain.valid && bank_of(drain.addr) == b;
      s       = slv[b].valid;
      g       = dbg_q.valid && bank_of(dbg_q.addr) == b;
      // order: the candidate that has waited longer in the arbitration first; a tie by the
      // contest bit
      s_first = s && (!g || wait_q[b] > dwait_q || (wait_q[b] == dwait_q && !gprio_q[b]));
      g_first = g && !s_first;
      // need: forced bank cycles before the candidate is granted, its grant included
      f_part   = s_first ? part(slv[b]) : part(dbg_q);
      sec_part = s_first ? part(dbg_q) : part(slv[b]);
      n_first  = 1 + ((full(b) && f_part) ? 1 : 0);
      n_second = n_first + 1 + ((sec_part && (full(b) || (busy(b) && f_part))) ? 1 : 0);
      s_need   = s_first ? n_first : n_second;
      g_need   = g_first ? n_first : n_second;
      s_urg[b] = s && lim_on && wait_q[b] + s_need >= limit_q;
      // the debug request's wait: its cycles in the arbitration and its presentation cycle
      g_urg[b] = g && lim_on && dwait_q + 1 + g_need >= limit_q;
      s_near   = s && lim_on && wait_q[b] + s_need + 1 >= limit_q;
      g_near   = g && lim_on && dwait_q + 1 + g_need + 1 >= limit_q;
      s_starv  = s && lim_on && wait_q[b] >= limit_q;
      g_starv  = g && lim_on && dwait_q + 1 >= limit_q;
      // no partial write that adds to the need of a near candidate: the drain's, or the second
      // candidate's while the first is near
      d_ok     = d && !(part(drain) && (s_near || g_near));
      s_ok     = s && !(part(slv[b]) && g_first && g_near);
      g_ok     = g && !(part(dbg_q) && s_first && s_near);
      // forced cycle: the first candidate, unless the buffer is full and it is a partial write
      fw_s     = s_first && (!full(b) || !part(slv[b]));
      fw_g     = g_first && (!full(b) || !part(dbg_q));
      sw_s     = s_starv && (s_first || !g_starv);
      sw_g     = g_starv && !sw_s;
      if (c) o_sel[b] = SelCore;
      else if (f) o_sel[b] = SelFetch;
      else if (force_q && fw_s) o_sel[b] = SelSlv;
      else if (force_q && fw_g) o_sel[b] = SelDbg;
      else if (busy(b)) o_sel[b] = SelNone;
      else if (drain_first && d_ok) o_sel[b] = SelDrain;
      else if (sw_s) o_sel[b] = SelSlv;
      else if (sw_g) o_sel[b] = SelDbg;
      else if (d_ok) o_sel[b] = SelDrain;
      else if (s_ok) o_sel[b] = SelSlv;
      else if (g_ok) o_sel[b] = SelDbg;
      else o_sel[b] = SelNone;
    end
    o_drain_gnt = drain.valid && o_sel[bank_of(drain.addr)] == SelDrain;
    o_dbg_gnt   = dbg_q.valid && o_sel[bank_of(dbg_q.addr)] == SelDbg;
    o_starve    = (g_urg[0] || g_urg[1]) && !o_dbg_gnt;
    o_conflict  = (core.valid && !o_core_granted) || (fetch.req && !o_fetch_granted) ||
                  (drain.valid && !o_drain_gnt) || (dbg_q.valid && !o_dbg_gnt);
    for (int b = 0; b < NB; b++) begin
      o_slv_gnt[b] = o_sel[b] == SelSlv;
      if (s_urg[b] && !o_slv_gnt[b]) o_starve = 1'b1;
      if (slv[b].valid && !o_slv_gnt[b]) o_conflict = 1'b1;
    end
    o_force_i = o_starve || ext_force;
  endfunction

  // The request granted at bank b
  function req_t sel_req(int b);
    req_t r;
    r = '0;
    case (o_sel[b])
      SelCore:  r = core;
      SelFetch: begin
        r.valid = 1'b1;
        r.we    = 1'b0;
        r.addr  = fetch_offset(fetch.addr);
      end
      SelDrain: r = drain;
      SelSlv:   r = slv[b];
      SelDbg:   r = dbg_q;
      default:  r = '0;
    endcase
    return r;
  endfunction

  function port_e port_of(int b);
    case (o_sel[b])
      SelCore:  return PortCore;
      SelFetch: return PortFetch;
      SelSlv:   return (b == 0) ? PortSlv0 : PortSlv1;
      default:  return PortDbg;
    endcase
  endfunction

  function void commit();
    req_t        r;
    int unsigned i;
    bit          force_d;
    for (int p = 0; p < NumPorts; p++) begin
      rsp[p].valid = 1'b0;
    end
    for (int b = 0; b < NB; b++) begin
      r = sel_req(b);
      i = idx_of(r.addr);
      // a loop-buffer hit of the fetch is a read for the bank as well (no merge or write-back
      // in its cycle); only the RAM is not read, so it has no response
      fill_q[b] = r.valid && (fill_q[b] || (busy(b) && part(r)));
      bank_step(b, r, i);
      if (o_sel[b] == SelNone) continue;
      if (o_sel[b] == SelFetch && fetch.lb_hit) continue;
      if (!r.we) begin
        rsp[port_of(b)] = '{valid: 1'b1, bank: b, idx: i, data: mem[b][i]};
      end else if (r.be == '1) begin
        mem[b][i] = r.wdata;
        alt[b].delete(i);
        unknown[b].delete(i);
      end else begin
        if (!ram_old[b].exists(i)) begin
          ram_old[b][i] = mem[b][i];
          if (alt[b].exists(i) || unknown[b].exists(i)) ram_amb[b][i] = 1'b1;
        end
        mem[b][i] = merge(mem[b][i], r.be, r.wdata);
        if (alt[b].exists(i)) alt[b][i] = merge(alt[b][i], r.be, r.wdata);
      end
    end
    force_d = o_force_i && limit_q != 0;
    force_q = force_d;
    for (int b = 0; b < NB; b++) begin
      bit g;
      g = dbg_q.valid && bank_of(dbg_q.addr) == b;
      if (slv[b].valid && g && o_slv_gnt[b]) gprio_q[b] = 1'b1;
      else if (slv[b].valid && g && o_dbg_gnt) gprio_q[b] = 1'b0;
      if (!slv[b].valid || o_slv_gnt[b]) begin
        wait_q[b] = 0;
      end else begin
        wait_q[b] = (wait_q[b] + 1 > limit_q) ? limit_q : wait_q[b] + 1;
      end
    end
    if (!dbg_q.valid || o_dbg_gnt) begin
      dwait_q = 0;
    end else begin
      dwait_q = (dwait_q + 1 > limit_q) ? limit_q : dwait_q + 1;
    end
    // the register takes a new request from the port; a granted one leaves it
    if (dbg_q.valid) begin
      if (o_dbg_gnt) dbg_q = '0;
    end else begin
      dbg_q = dbg;
    end
    if (limit_wr.we) limit_q = 32'(limit_wr.limit);
  endfunction

  // Bank controller of bank b for one cycle with request r (valid or none) at word i: where the
  // merging word goes, which buffer word is written back, which are replaced by a full write.
  // Indices that are no longer pending hold their latest value in the RAM.
  function void bank_step(int b, req_t r, int unsigned i);
    int k;
    int f;
    if (mrg_v[b]) begin
      k = hold_slot(b, mrg_idx[b]);
      if (r.valid && r.we && r.be == '1 && i == mrg_idx[b]) begin
        if (k >= 0) hv[b][k] = 1'b0;  // replaced by the full write
      end else if (!r.valid) begin
        if (k >= 0) hv[b][k] = 1'b0;  // merged word written now
      end else if (k < 0) begin
        f = -1;
        for (int j = HoldN - 1; j >= 0; j--) if (!hv[b][j]) f = j;
        hv[b][f]   = 1'b1;
        hidx[b][f] = mrg_idx[b];
      end
      mrg_v[b] = 1'b0;
    end else if (!r.valid) begin
      for (int j = 0; j < HoldN; j++) begin
        if (hv[b][j]) begin
          hv[b][j] = 1'b0;  // written back
          break;
        end
      end
    end
    if (r.valid && r.we && r.be == '1) begin
      k = hold_slot(b, i);
      if (k >= 0) hv[b][k] = 1'b0;
    end
    if (r.valid && r.we && r.be != '1) begin
      mrg_v[b]   = 1'b1;
      mrg_idx[b] = i;
    end
    foreach (ram_old[b][j]) begin
      if (!(mrg_v[b] && mrg_idx[b] == j) && hold_slot(b, j) < 0) begin
        ram_old[b].delete(j);
        ram_amb[b].delete(j);
      end
    end
  endfunction

  // Is v a legal content of word i of bank b? Settles an ambiguous word to v when it is.
  function bit settle(int unsigned b, int unsigned i, word_t v);
    if (unknown[b].exists(i)) begin
      unknown[b].delete(i);
      mem[b][i] = v;
      return 1'b1;
    end
    if (v === mem[b][i]) begin
      alt[b].delete(i);
      return 1'b1;
    end
    if (alt[b].exists(i) && v === alt[b][i]) begin
      mem[b][i] = v;
      alt[b].delete(i);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function string candidates(int unsigned b, int unsigned i);
    if (unknown[b].exists(i)) return "any";
    if (alt[b].exists(i)) return $sformatf("%0h or %0h", mem[b][i], alt[b][i]);
    return $sformatf("%0h", mem[b][i]);
  endfunction
endclass
