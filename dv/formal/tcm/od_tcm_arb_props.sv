// od_tcm_arb_props: properties of the TCM bank arbiter (od_tcm_arb) with its two banks, written
// from doc/tcm.rst (Requests and responses, Requesters and priority, Starvation counters and
// forced slot). Bound into every od_tcm_arb by od_tcm_arb_bind.sv: with FORMAL defined the
// expressions are immediate assertions and the environment rules are assumptions (SymbiYosys,
// od_tcm_arb.sby, with two od_tcm_bank behind the arbiter); otherwise both are concurrent
// assertions (Verilator, top-level bench), so every requester of the design is checked against
// the rules that the proof assumes.
// Requests are taken as plain vectors of ReqW bits: valid, we, addr, be, wdata (MSB first).
// Model: per bank, the requester granted at the bank; per requester with a starvation guarantee
// (the slave port of each bank, debug) the cycles its present request has waited; per bank
// whether the limit was written while a candidate of the bank waited (stale), until the bank has
// no candidate waiting. The bound applies to requests at banks that are not stale: a request
// that waits across a limit write is counted against neither limit, and a request behind it at
// its bank (presented after the write) inherits the delay; a proof without this excuse fails
// (L written 16, 0, 4 while the slave waits: the debug request presented after the last write
// is granted in its sixth cycle).
// Properties: per bank at most one of core, fetch, drain, slave and debug is granted, and only a
// present request; core_gnt_o and the fetch grant follow their formulas of registered state, so
// a forced cycle refuses both; with a limit L != 0 a slave request, partial writes included,
// is granted at the latest in cycle max(L, NeedMax) after it was presented (within L + 1 cycles
// for L >= NeedMax = 4, within 5 cycles below), a debug request, which the arbiter takes into
// the arbitration from a register in the cycle after its presentation, at the latest in cycle
// max(L, NeedMax + 1) (within L + 1 cycles for L >= 5, within 6 cycles below).
// Lemmas (asserted with the bound, the invariants its k-induction needs): the arbiter's wait
// counters equal the waits counted here, saturated at the limit, at a bank that is not stale
// (the debug counter one less: it counts from the request's first cycle in the arbitration); a
// wait above 0 follows a waiting cycle; wait plus the arbiter's need of the request stays within
// its bound, one more in a forced cycle; the arbiter's debug register holds the request exactly
// from the cycle after its presentation.
// Environment: slave, drain and debug requests held unchanged until granted, inside the TCM,
// a slave request on its own bank, the drain writes only; core requests read only, inside the
// TCM, on a DTCM per bank on that bank and only with core_gnt_o, on the ITCM held until granted;
// no fetch on a DTCM, a pair's second line the next line; force_i set whenever starve_o is.
module od_tcm_arb_props #(
    parameter int unsigned ReqW    = 55,    // bits of one request
    parameter int unsigned BeW     = 4,     // byte enables of a request
    parameter int unsigned CoreN   = 2,     // core requests: 1 (bank by address) or NB
    parameter int unsigned BankBit = 2,     // bank-select bit of the offset
    parameter int unsigned Bytes   = 4096,  // TCM size
    parameter bit          IsItcm  = 1'b0,
    parameter int unsigned LineW   = 29,    // bits of a fetch line address
    parameter int unsigned LimW    = 8,     // bits of the limit
    parameter int unsigned NB      = 2
) (
    // Clock and reset
    input logic                       clk_i,
    input logic                       rst_ni,
    // Requesters
    input logic [CoreN-1:0][ReqW-1:0] core_req_i,
    input logic                       core_gnt_o,
    input logic                       fetch_req,
    input logic [LineW-1:0]           fetch_addr,
    input logic                       fetch_pair,
    input logic [LineW-1:0]           fetch_addr2,
    input logic                       fetch_gnt,
    input logic [ ReqW-1:0]           drain_req_i,
    input logic                       drain_first_i,
    input logic                       drain_gnt_o,
    input logic [   NB-1:0][ReqW-1:0] slv_req_i,
    input logic [   NB-1:0]           slv_gnt_o,
    input logic [ ReqW-1:0]           dbg_req_i,
    input logic                       dbg_gnt_o,
    // Forced slot and limit
    input logic                       starve_o,
    input logic                       force_i,
    input logic                       force_o,
    input logic                       limit_we,
    input logic [ LimW-1:0]           limit_o,
    input logic                       hold_i,  // initialization: the arbiter grants nothing
    // Arbiter state read by the lemmas (the bound's induction invariants)
    input logic [   NB-1:0][LimW-1:0] arb_wait_q,   // slave wait counters
    input logic [ LimW-1:0]           arb_dwait_q,  // debug wait counter
    input logic [   NB-1:0][     2:0] arb_s_need,   // forced cycles the slave request needs
    input logic [   NB-1:0][     2:0] arb_g_need,   // the same for debug at bank b
    input logic [ ReqW-1:0]           arb_dbg_q     // the debug request in the arbitration
);

  localparam int unsigned AddrW = 17;  // od_tcm_pkg::TCM_AW
  localparam int unsigned NeedMax = 4;  // doc/tcm.rst: bank cycles a candidate may need
  localparam int unsigned WaitW = LimW + 1;

  typedef logic [WaitW-1:0] wait_t;

  // -----------------------------------------------------------------------------------------------
  // Request fields
  // -----------------------------------------------------------------------------------------------
  function automatic logic f_valid(logic [ReqW-1:0] r);
    return r[ReqW-1];
  endfunction

  function automatic logic f_we(logic [ReqW-1:0] r);
    return r[ReqW-2];
  endfunction

  function automatic logic [AddrW-1:0] f_addr(logic [ReqW-1:0] r);
    return r[ReqW-3-:AddrW];
  endfunction

  function automatic logic f_bank(logic [ReqW-1:0] r);
    return r[ReqW-2-AddrW+BankBit];
  endfunction

  function automatic logic f_inside(logic [ReqW-1:0] r);
    return (32'(f_addr(r)) < Bytes);
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Grants per bank
  // -----------------------------------------------------------------------------------------------
  logic [NB-1:0] core_at;  // the core requests bank b
  logic [NB-1:0] g_core;
  logic [NB-1:0] g_fetch;
  logic [NB-1:0] g_drain;
  logic [NB-1:0] g_dbg;
  logic          drain_urgent;

  assign drain_urgent = drain_first_i & f_valid(drain_req_i);

  for (genvar b = 0; b < NB; b++) begin : g_bank
    if (CoreN == 1) begin : g_core1
      assign core_at[b] = f_valid(core_req_i[0]) && (f_bank(core_req_i[0]) == 1'(b));
    end else begin : g_coren
      assign core_at[b] = f_valid(core_req_i[b]);
    end
    assign g_core[b]  = core_at[b] & core_gnt_o;
    assign g_fetch[b] = fetch_req & fetch_gnt & (fetch_pair | (fetch_addr[0] == 1'(b)));
    assign g_drain[b] = drain_gnt_o & (f_bank(drain_req_i) == 1'(b));
    assign g_dbg[b]   = dbg_gnt_o & (f_bank(dbg_req_i) == 1'(b));
  end

  // -----------------------------------------------------------------------------------------------
  // Wait counters of the requesters with a guarantee
  // -----------------------------------------------------------------------------------------------
  wait_t [NB-1:0] s_wait_q;
  wait_t          g_wait_q;
  logic  [NB-1:0] stale_q;  // the limit was written while a candidate of the bank waited
  logic  [NB-1:0] s_req;
  logic           g_req;
  logic  [NB-1:0] cand;  // a candidate of the bank requests

  for (genvar b = 0; b < NB; b++) begin : g_sreq
    assign s_req[b] = f_valid(slv_req_i[b]);
  end
  assign g_req = f_valid(dbg_req_i);

  for (genvar b = 0; b < NB; b++) begin : g_cand
    assign cand[b] = s_req[b] | (g_req & (f_bank(dbg_req_i) == 1'(b)));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_wait_q <= '0;
      g_wait_q <= '0;
      stale_q  <= '0;
    end else if (hold_i) begin
      // the arbiter restarts its wait counters after an initialization (doc/tcm.rst, ECC)
      s_wait_q <= '0;
      g_wait_q <= '0;
      stale_q  <= '0;
    end else begin
      for (int unsigned b = 0; b < NB; b++) begin
        if (!s_req[b] || slv_gnt_o[b]) begin
          s_wait_q[b] <= '0;
        end else begin
          s_wait_q[b] <= (s_wait_q[b] == '1) ? s_wait_q[b] : s_wait_q[b] + 1'b1;
        end
        stale_q[b] <= cand[b] & (stale_q[b] | limit_we);
      end
      if (!g_req || dbg_gnt_o) begin
        g_wait_q <= '0;
      end else begin
        g_wait_q <= (g_wait_q == '1) ? g_wait_q : g_wait_q + 1'b1;
      end
    end
  end

  // The last cycle (counted from 0 at presentation) in which a request may still be granted:
  // bound for a slave request, g_bound for a debug request
  wait_t bound;
  wait_t g_bound;

  assign bound   = (32'(limit_o) >= NeedMax) ? wait_t'(limit_o) : wait_t'(NeedMax);
  assign g_bound = (32'(limit_o) >= NeedMax + 1) ? wait_t'(limit_o) : wait_t'(NeedMax + 1);

  // -----------------------------------------------------------------------------------------------
  // Previous-cycle requests for the hold rules
  // -----------------------------------------------------------------------------------------------
  logic                      past_q;
  logic [  NB-1:0][ReqW-1:0] s_prev_q;
  logic [  NB-1:0]           s_wait_prev_q;
  logic [ReqW-1:0]           d_prev_q;
  logic                      d_wait_prev_q;
  logic [ReqW-1:0]           g_prev_q;
  logic                      g_wait_prev_q;
  logic [ReqW-1:0]           c_prev_q;
  logic                      c_wait_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_q        <= 1'b0;
      s_wait_prev_q <= '0;
      d_wait_prev_q <= 1'b0;
      g_wait_prev_q <= 1'b0;
      c_wait_prev_q <= 1'b0;
    end else if (hold_i) begin
      past_q        <= 1'b0;
      s_wait_prev_q <= '0;
      d_wait_prev_q <= 1'b0;
      g_wait_prev_q <= 1'b0;
      c_wait_prev_q <= 1'b0;
    end else begin
      past_q        <= 1'b1;
      s_wait_prev_q <= s_req & ~slv_gnt_o;
      d_wait_prev_q <= f_valid(drain_req_i) & ~drain_gnt_o;
      g_wait_prev_q <= g_req & ~dbg_gnt_o;
      c_wait_prev_q <= f_valid(core_req_i[0]) & ~core_gnt_o;
    end
  end

  always_ff @(posedge clk_i) begin
    s_prev_q <= slv_req_i;
    d_prev_q <= drain_req_i;
    g_prev_q <= dbg_req_i;
    c_prev_q <= core_req_i[0];
  end

  // -----------------------------------------------------------------------------------------------
  // Property expressions (each holds in every cycle out of reset)
  // -----------------------------------------------------------------------------------------------
  logic [NB-1:0] p_excl;
  logic [NB-1:0] p_slv_req;
  logic          p_dbg_req;
  logic          p_drain_req;
  logic          p_core_gnt;
  logic          p_fetch_gnt;
  logic          p_force;
  logic [NB-1:0] p_slv_bound;
  logic          p_dbg_bound;
  logic [NB-1:0] e_slv;
  logic          e_drain;
  logic          e_dbg;
  logic [NB-1:0] e_core;
  logic          e_fetch;
  logic          e_force;

  for (genvar b = 0; b < NB; b++) begin : g_prop
    logic [4:0] g;
    assign g = {g_core[b], g_fetch[b], g_drain[b], slv_gnt_o[b], g_dbg[b]};
    assign p_excl[b] = ((g & (g - 5'd1)) == '0);
    assign p_slv_req[b] = !slv_gnt_o[b] || s_req[b];
    assign p_slv_bound[b] = !s_req[b] || (limit_o == '0) || stale_q[b] || limit_we ||
                            (s_wait_q[b] <= bound);
    assign e_slv[b] = (!s_req[b] || ((f_bank(
        slv_req_i[b]
    ) == 1'(b)) && f_inside(
        slv_req_i[b]
    ))) && (!(past_q && s_wait_prev_q[b]) || (slv_req_i[b] == s_prev_q[b]));
    if (CoreN == 1) begin : g_ecore1
      assign e_core[b] = (b != 0) || !f_valid(
          core_req_i[0]
      ) || (!f_we(
          core_req_i[0]
      ) && f_inside(
          core_req_i[0]
      ) && (!(past_q && c_wait_prev_q) || (core_req_i[0] == c_prev_q)));
    end else begin : g_ecoren
      assign e_core[b] = !f_valid(
          core_req_i[b]
      ) || (core_gnt_o && !f_we(
          core_req_i[b]
      ) && f_inside(
          core_req_i[b]
      ) && (f_bank(
          core_req_i[b]
      ) == 1'(b)));
    end
  end

  assign p_dbg_req = !dbg_gnt_o || g_req;
  assign p_drain_req = !drain_gnt_o || f_valid(drain_req_i);
  assign p_core_gnt = (core_gnt_o == (!force_o && !drain_urgent));
  assign p_fetch_gnt = !IsItcm ? !fetch_gnt : (fetch_gnt == (!force_o && !f_valid(
      core_req_i[0]
  ) && !drain_urgent));
  assign p_force = !force_o || (!core_gnt_o && !fetch_gnt);
  assign p_dbg_bound = !g_req || (limit_o == '0) || stale_q[f_bank(
      dbg_req_i
  )] || limit_we || (g_wait_q <= g_bound);
  assign e_drain = (!f_valid(
      drain_req_i
  ) || (f_we(
      drain_req_i
  ) && f_inside(
      drain_req_i
  ))) && (!(past_q && d_wait_prev_q) || (drain_req_i == d_prev_q));
  assign e_dbg = (!g_req || f_inside(
      dbg_req_i
  )) && (!(past_q && g_wait_prev_q) || (dbg_req_i == g_prev_q));
  assign e_fetch     = IsItcm ? (!(fetch_req && fetch_pair) || (fetch_addr2 == fetch_addr + 1'b1))
                              : !fetch_req;
  assign e_force = !starve_o || force_i;

  // -----------------------------------------------------------------------------------------------
  // Lemmas of the bound: invariants that hold from reset and make the bound inductive
  // -----------------------------------------------------------------------------------------------
  // The arbiter's wait counters are the waits counted here, saturated at the limit, while the
  // bank is not stale; a wait above 0 follows a cycle in which the request waited. Wait plus the
  // arbiter's need (the forced cycles the request may still need, its grant included) stays
  // within the bound, one above it in a forced cycle: a request at the bound is granted by then.
  typedef logic [WaitW+1:0] sum_t;

  wait_t         lim_w;
  logic          dbank;  // bank of the debug request
  logic [NB-1:0] l_swait;
  logic [NB-1:0] l_sprev;
  logic [NB-1:0] l_sbound;
  logic          l_gwait;
  logic          l_gprev;
  logic          l_gbound;
  logic          l_greg;
  wait_t         g_wait_arb;  // the debug wait counted from the first cycle in the arbitration

  assign lim_w = wait_t'(limit_o);
  assign dbank = f_bank(dbg_req_i);

  for (genvar b = 0; b < NB; b++) begin : g_lemma
    assign l_swait[b] = stale_q[b] ||
        (wait_t'(arb_wait_q[b]) == ((s_wait_q[b] > lim_w) ? lim_w : s_wait_q[b]));
    assign l_sprev[b] = ((s_wait_q[b] != '0) == s_wait_prev_q[b]) &&
        (!s_wait_prev_q[b] || past_q) && ((arb_wait_q[b] == '0) || s_wait_prev_q[b]);
    assign l_sbound[b] = !s_req[b] || (limit_o == '0) || stale_q[b] ||
        (sum_t'(s_wait_q[b]) + sum_t'(arb_s_need[b]) <= sum_t'(bound) + sum_t'(force_o));
  end

  assign g_wait_arb = (g_wait_q == '0) ? '0 : g_wait_q - 1'b1;
  assign l_gwait = !g_req || stale_q[dbank] ||
      (wait_t'(arb_dwait_q) == ((g_wait_arb > lim_w) ? lim_w : g_wait_arb));
  assign l_gprev = ((g_wait_q != '0) == g_wait_prev_q) && (!g_wait_prev_q || past_q) &&
      ((arb_dwait_q == '0) || g_wait_prev_q);
  assign l_gbound = !g_req || (limit_o == '0) || stale_q[dbank] ||
      (sum_t'(g_wait_q) + sum_t'(arb_g_need[dbank]) <= sum_t'(g_bound) + sum_t'(force_o));
  assign l_greg = (f_valid(arb_dbg_q) == (g_req && (g_wait_q != '0))) &&
      (!f_valid(arb_dbg_q) || (arb_dbg_q == dbg_req_i));

`ifdef FORMAL
  // -----------------------------------------------------------------------------------------------
  // Formal: immediate assertions and assumptions; the first cycle is in reset
  // -----------------------------------------------------------------------------------------------
  // OD_FORMAL_GROUP selects the assertions of one task: 1 the grants, 2 the starvation bound;
  // 0 or undefined both
`ifdef OD_FORMAL_GROUP
  localparam int unsigned Group = `OD_FORMAL_GROUP;
`else
  localparam int unsigned Group = 0;
`endif
  logic init_q = 1'b0;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b1;
  end

  always_comb begin
    if (!init_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      assume (&e_slv);
      assume (e_drain);
      assume (e_dbg);
      assume (&e_core);
      assume (e_fetch);
      assume (e_force);
      if (Group == 0 || Group == 1) f_excl : assert (&p_excl);
      if (Group == 0 || Group == 1) f_slv_req : assert (&p_slv_req);
      if (Group == 0 || Group == 1) f_dbg_req : assert (p_dbg_req);
      if (Group == 0 || Group == 1) f_drain_req : assert (p_drain_req);
      if (Group == 0 || Group == 1) f_core_gnt : assert (p_core_gnt);
      if (Group == 0 || Group == 1) f_fetch_gnt : assert (p_fetch_gnt);
      if (Group == 0 || Group == 1) f_force : assert (p_force);
      if (Group == 0 || Group == 2) f_slv_bound : assert (&p_slv_bound);
      if (Group == 0 || Group == 2) f_dbg_bound : assert (p_dbg_bound);
      if (Group == 0 || Group == 2) f_l_swait : assert (&l_swait);
      if (Group == 0 || Group == 2) f_l_sprev : assert (&l_sprev);
      if (Group == 0 || Group == 2) f_l_sbound : assert (&l_sbound);
      if (Group == 0 || Group == 2) f_l_gwait : assert (l_gwait);
      if (Group == 0 || Group == 2) f_l_gprev : assert (l_gprev);
      if (Group == 0 || Group == 2) f_l_gbound : assert (l_gbound);
      if (Group == 0 || Group == 2) f_l_greg : assert (l_greg);
    end
  end
`else
  // -----------------------------------------------------------------------------------------------
  // Simulation: the same expressions as concurrent assertions
  // -----------------------------------------------------------------------------------------------
  // disable iff samples the asynchronous reset for the assertions only.
  /* verilator lint_off SYNCASYNCNET */
  a_excl :
  assert property (@(posedge clk_i) disable iff (!rst_ni || hold_i) &p_excl)
  else $error("od_tcm_arb_props: two requesters granted at one bank");
  a_slv_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni || hold_i) &p_slv_req)
  else $error("od_tcm_arb_props: slave grant without a request");
  a_dbg_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni || hold_i) p_dbg_req)
  else $error("od_tcm_arb_props: debug grant without a request");
  a_drain_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni || hold_i) p_drain_req)
  else $error("od_tcm_arb_props: drain grant without a request");
  a_core_gnt :
  assert property (@(posedge clk_i) disable iff (!rst_ni || hold_i) p_core_gnt)
  else $error("od_tcm_arb_props: core grant %0d against force %0d", core_gnt_o, force_o);
  a_fetch_gnt :
  assert property (@(posedge clk_i) disable iff (!rst_ni || hold_i) p_fetch_gnt)
  else $error("od_tcm_arb_props: fetch grant %0d against force %0d", fetch_gnt, force_o);
  a_force :
  assert property (@(posedge clk_i) disable iff (!rst_ni || hold_i) p_force)
  else $error("od_tcm_arb_props: core or fetch granted in a forced cycle");
  a_slv_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || hold_i) &p_slv_bound)
  else
    $error(
        "od_tcm_arb_props: slave request waits %0d/%0d cycles, limit %0d",
        s_wait_q[0],
        s_wait_q[1],
        limit_o
    );
  a_dbg_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || hold_i) p_dbg_bound)
  else $error("od_tcm_arb_props: debug request waits %0d cycles, limit %0d", g_wait_q, limit_o);
  a_l_swait :
  assert property (@(posedge clk_i) disable iff (!rst_ni || hold_i) &l_swait)
  else $error("od_tcm_arb_props: slave wait counter differs from the wait seen");
  a_l_sprev :
  assert property (@(posedge clk_i) disable iff (!rst_ni || hold_i) &l_sprev)
  else $error("od_tcm_arb_props: slave wait above 0 without a waiting cycle");
  a_l_sbound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || hold_i) &l_sbound)
  else $error("od_tcm_arb_props: slave wait plus need above the bound");
  a_l_gwait :
  assert property (@(posedge clk_i) disable iff (!rst_ni || hold_i) l_gwait)
  else $error("od_tcm_arb_props: debug wait counter differs from the wait seen");
  a_l_gprev :
  assert property (@(posedge clk_i) disable iff (!rst_ni || hold_i) l_gprev)
  else $error("od_tcm_arb_props: debug wait above 0 without a waiting cycle");
  a_l_gbound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || hold_i) l_gbound)
  else $error("od_tcm_arb_props: debug wait plus need above the bound");
  a_l_greg :
  assert property (@(posedge clk_i) disable iff (!rst_ni || hold_i) l_greg)
  else $error("od_tcm_arb_props: debug register differs from the request waiting at the port");
  a_env_slv :
  assert property (@(posedge clk_i) disable iff (!rst_ni || hold_i) &e_slv)
  else $error("od_tcm_arb_props: slave request off its bank, outside the TCM or not held");
  a_env_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni || hold_i) e_drain)
  else $error("od_tcm_arb_props: drain request not a write, outside the TCM or not held");
  a_env_dbg :
  assert property (@(posedge clk_i) disable iff (!rst_ni || hold_i) e_dbg)
  else $error("od_tcm_arb_props: debug request outside the TCM or not held");
  a_env_core :
  assert property (@(posedge clk_i) disable iff (!rst_ni || hold_i) &e_core)
  else $error("od_tcm_arb_props: core request breaks the core-port rules");
  a_env_fetch :
  assert property (@(posedge clk_i) disable iff (!rst_ni || hold_i) e_fetch)
  else $error("od_tcm_arb_props: fetch request breaks the fetch-port rules");
  a_env_force :
  assert property (@(posedge clk_i) disable iff (!rst_ni || hold_i) e_force)
  else $error("od_tcm_arb_props: starve_o set without force_i");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
