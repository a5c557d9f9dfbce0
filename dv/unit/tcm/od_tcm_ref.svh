// od_tcm_ref: reference of one TCM (od_tcm_arb with its two od_tcm_bank) written from the TCM
// page: per-bank priority, grants, the starvation counters of the slave and debug requesters
// with their near, lost and contest rules, the forced slot, bank busy state of
// partial writes, read responses one cycle after the grant, and the reference memory. A write
// is visible to every read granted after it (the memory is updated at the grant; a partial
// write merges into the word as it is at its grant). eval() computes the outputs of the current
// cycle from the inputs and the registered state; commit() applies the rising edge.
// Reset keeps the RAM; a merged partial-write word not yet written when reset comes may be lost,
// so that word becomes "old or new" until a read or a full write settles it.
class od_tcm_ref;
  typedef enum int {
    SelNone,
    SelCore,
    SelFetch,
    SelDrain,
    SelSlv,
    SelDbg
  } sel_e;

  typedef enum int {
    BankIdle,
    BankMerge,
    BankHold
  } bank_e;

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
  int unsigned                   dwait_q;
  bit                            slost_q[NB];
  bit                            dlost_q;
  bit                            gprio_q[NB];
  int unsigned                   gap_q;
  bit                            force_q;
  bank_e                         bstate[NB];
  int unsigned                   bidx[NB];
  word_t                         bold[NB];   // word before the pending partial write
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

  function new();
    reset_regs();
  endfunction

  function void reset_regs();
    limit_q = 32'(od_tcm_pkg::STARVE_LIMIT_RST);
    gap_q   = 255;
    force_q = 1'b0;
    dwait_q = 0;
    dlost_q = 1'b0;
    for (int b = 0; b < NB; b++) begin
      wait_q[b]  = 0;
      slost_q[b] = 1'b0;
      gprio_q[b] = 1'b0;
      bstate[b]  = BankIdle;
    end
    for (int p = 0; p < NumPorts; p++) begin
      rsp[p].valid = 1'b0;
    end
  endfunction

  function bit busy(int b);
    return bstate[b] != BankIdle;
  endfunction

  // Reset asserted: control state to reset values; a pending merged word may be lost
  function void reset();
    int unsigned i;
    for (int b = 0; b < NB; b++) begin
      if (bstate[b] != BankIdle) begin
        i = bidx[b];
        if (alt[b].exists(i) || unknown[b].exists(i)) begin
          unknown[b][i] = 1'b1;
          alt[b].delete(i);
        end else if (bold[b] !== mem[b][i]) begin
          alt[b][i] = bold[b];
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
    bit          all_rd;
    bit          s_elig;
    bit          g_elig;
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
      g       = dbg.valid && bank_of(dbg.addr) == b;
      // near: one refusal from the limit, or refused in a forced cycle before
      s_near  = s && lim_on && (wait_q[b] + 1 >= limit_q || slost_q[b]);
      g_near  = g && lim_on && (dwait_q + 1 >= limit_q || dlost_q);
      s_starv = s && lim_on && wait_q[b] >= limit_q;
      g_starv = g && lim_on && dwait_q >= limit_q;
      // no partial write of another requester while a candidate is near
      d_ok    = d && !(part(drain) && (s_near || g_near));
      s_ok    = s && !(part(slv[b]) && g_near);
      g_ok    = g && !(part(dbg) && s_near);
      // forced cycle: a busy bank serves its candidates only when all of them read
      all_rd  = !(s && slv[b].we) && !(g && dbg.we);
      s_elig  = s && (!busy(b) || all_rd);
      g_elig  = g && (!busy(b) || all_rd);
      fw_s    = s_elig && !(g_elig && gprio_q[b]);
      fw_g    = g_elig && !fw_s;
      sw_s    = s_starv && !(g_starv && gprio_q[b]);
      sw_g    = g_starv && !sw_s;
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
    o_dbg_gnt   = dbg.valid && o_sel[bank_of(dbg.addr)] == SelDbg;
    o_starve    = lim_on && dbg.valid && !o_dbg_gnt && dwait_q + 1 >= limit_q;
    o_conflict  = (core.valid && !o_core_granted) || (fetch.req && !o_fetch_granted) ||
                  (drain.valid && !o_drain_gnt) || (dbg.valid && !o_dbg_gnt);
    for (int b = 0; b < NB; b++) begin
      o_slv_gnt[b] = o_sel[b] == SelSlv;
      if (lim_on && slv[b].valid && !o_slv_gnt[b] && wait_q[b] + 1 >= limit_q) begin
        o_starve = 1'b1;
      end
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
      SelDbg:   r = dbg;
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
    bit          force_q_prev;  // force_q of the cycle being committed
    for (int p = 0; p < NumPorts; p++) begin
      rsp[p].valid = 1'b0;
    end
    for (int b = 0; b < NB; b++) begin
      r = sel_req(b);
      i = idx_of(r.addr);
      // Bank state: a busy bank writes its merged word in the first cycle without a read
      if (busy(b)) begin
        bstate[b] = (o_sel[b] != SelNone) ? BankHold : BankIdle;  // only reads while busy
      end
      if (o_sel[b] == SelNone) continue;
      if (!r.we) begin
        rsp[port_of(b)] = '{valid: 1'b1, bank: b, idx: i, data: mem[b][i]};
      end else if (r.be == '1) begin
        mem[b][i] = r.wdata;
        alt[b].delete(i);
        unknown[b].delete(i);
      end else begin
        bold[b]   = mem[b][i];
        mem[b][i] = merge(mem[b][i], r.be, r.wdata);
        if (alt[b].exists(i)) alt[b][i] = merge(alt[b][i], r.be, r.wdata);
        bstate[b] = BankMerge;
        bidx[b]   = i;
      end
    end
    force_d      = o_force_i && !force_q && limit_q != 0 && gap_q + 1 >= limit_q;
    gap_q        = force_q ? 0 : ((gap_q + 1 > 255) ? 255 : gap_q + 1);
    force_q_prev = force_q;
    force_q      = force_d;
    for (int b = 0; b < NB; b++) begin
      bit g;
      g = dbg.valid && bank_of(dbg.addr) == b;
      if (slv[b].valid && g && o_slv_gnt[b]) gprio_q[b] = 1'b1;
      else if (slv[b].valid && g && o_dbg_gnt) gprio_q[b] = 1'b0;
      slost_q[b] = slv[b].valid && !o_slv_gnt[b] && (slost_q[b] || force_q_prev);
      if (!slv[b].valid || o_slv_gnt[b]) begin
        wait_q[b] = 0;
      end else begin
        wait_q[b] = (wait_q[b] + 1 > limit_q) ? limit_q : wait_q[b] + 1;
      end
    end
    dlost_q = dbg.valid && !o_dbg_gnt && (dlost_q || force_q_prev);
    if (!dbg.valid || o_dbg_gnt) begin
      dwait_q = 0;
    end else begin
      dwait_q = (dwait_q + 1 > limit_q) ? limit_q : dwait_q + 1;
    end
    if (limit_wr.we) limit_q = 32'(limit_wr.limit);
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
