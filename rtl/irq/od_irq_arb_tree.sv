// od_irq_arb_tree: pipelined arbitration of the interrupt sources (doc/irq.rst, Pipeline).
// Function: finds the requesting source with the highest effective priority, the lowest ID on a
// tie. Stage A: groups of IRQ_GROUP consecutive IDs; per group the maximum priority (OR of
// thermometer codes) and the lowest index at that priority (od_arb_fixed); register RA holds the
// group winner. Stage B: each group winner is revalidated against the current state of its source
// (request, drop, effective priority; an IRQ_GROUP:1 multiplexer on the registered index), and
// the best of the revalidated winners is chosen the same way; register RB is the candidate.
// Latency: IRQ_CAND_LATENCY (2) cycles: the candidate of cycle t is the best, by the state of
// cycle t-1, of the group winners of cycle t-2 that still request and are not dropped in t-1.
// Handshakes: none; outputs are registers.
module od_irq_arb_tree
  import od_pkg::*;
  import od_irq_pkg::*;
#(
    parameter  od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_NPU_CONTROL,
    localparam int unsigned     N   = irq_num_src(Cfg),
    localparam int unsigned     IdW = $clog2(N)
) (
    // Clock and reset
    input  logic                clk_i,         // clock
    input  logic                rst_ni,        // asynchronous reset, active low
    // Source state of this cycle
    input  logic      [  N-1:0] req_i,         // the source requests
    input  irq_prio_t [  N-1:0] prio_i,        // its effective priority
    input  logic      [  N-1:0] drop_i,        // its state is lowered at the end of the cycle
    // Candidate
    output logic                cand_valid_o,  // a candidate is presented
    output logic      [IdW-1:0] cand_id_o,     // its ID
    output irq_prio_t           cand_prio_o    // its effective priority
);

  localparam int unsigned NG = (N + IRQ_GROUP - 1) / IRQ_GROUP;  // groups of stage A
  localparam int unsigned NPad = NG * IRQ_GROUP;
  localparam int unsigned GIdxW = (NG > 1) ? unsigned'($clog2(NG)) : 32'd1;
  localparam int unsigned IdFullW = GIdxW + IRQ_GROUP_W;

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_irq_arb_tree: illegal configuration");
  end
  if ((1 << IRQ_GROUP_W) != IRQ_GROUP) begin : g_check_group
    $error("od_irq_arb_tree: IRQ_GROUP must be 2**IRQ_GROUP_W");
  end
  if ((IdFullW < IdW) || (N < 2)) begin : g_check_id
    $error("od_irq_arb_tree: group and index bits do not cover the IDs");
  end

  // -----------------------------------------------------------------------------------------------
  // Maximum of a set: thermometer codes. Bit p of therm() is set when the entry requests with a
  // priority of at least p; the OR over a set has its top bit at the set's maximum priority.
  // -----------------------------------------------------------------------------------------------
  typedef logic [IRQ_LEVELS-1:0] therm_t;

  function automatic therm_t therm(logic r, irq_prio_t p);
    therm_t t;
    for (int unsigned k = 0; k < IRQ_LEVELS; k++) begin
      t[k] = r & (p >= IRQ_PRIO_W'(k));
    end
    return t;
  endfunction

  // Index of the top set bit of a thermometer code (0 when empty)
  function automatic irq_prio_t therm_max(therm_t t);
    therm_t    top;
    irq_prio_t m;
    top = t & ~(t >> 1);
    m   = '0;
    for (int unsigned k = 0; k < IRQ_LEVELS; k++) begin
      m = m | (top[k] ? IRQ_PRIO_W'(k) : '0);
    end
    return m;
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Stage A: per group of IRQ_GROUP sources
  // -----------------------------------------------------------------------------------------------
  logic      [NPad-1:0]                  req_pad;
  irq_prio_t [NPad-1:0]                  prio_pad;
  logic      [  NG-1:0]                  ga_valid_d;
  logic      [  NG-1:0][IRQ_GROUP_W-1:0] ga_idx_d;

  for (genvar i = 0; i < NPad; i++) begin : g_pad
    if (i < N) begin : g_src
      assign req_pad[i]  = req_i[i];
      assign prio_pad[i] = prio_i[i];
    end else begin : g_none
      assign req_pad[i]  = 1'b0;
      assign prio_pad[i] = '0;
    end
  end

  for (genvar g = 0; g < NG; g++) begin : g_grp
    logic      [  IRQ_GROUP-1:0] grp_req;
    irq_prio_t [  IRQ_GROUP-1:0] grp_prio;
    therm_t                      grp_therm;
    irq_prio_t                   grp_max;
    logic      [  IRQ_GROUP-1:0] grp_hit;
    logic      [  IRQ_GROUP-1:0] grp_gnt_unused;  // the index is used instead
    logic      [IRQ_GROUP_W-1:0] grp_idx;
    logic                        grp_any;

    assign grp_req  = req_pad[g*IRQ_GROUP+:IRQ_GROUP];
    assign grp_prio = prio_pad[g*IRQ_GROUP+:IRQ_GROUP];

    always_comb begin
      grp_therm = '0;
      for (int unsigned i = 0; i < IRQ_GROUP; i++) begin
        grp_therm = grp_therm | therm(grp_req[i], grp_prio[i]);
      end
    end

    assign grp_max = therm_max(grp_therm);

    always_comb begin
      for (int unsigned i = 0; i < IRQ_GROUP; i++) begin
        grp_hit[i] = grp_req[i] & (grp_prio[i] == grp_max);
      end
    end

    od_arb_fixed #(
        .N(IRQ_GROUP)
    ) u_first (
        .req_i(grp_hit),
        .gnt_o(grp_gnt_unused),
        .idx_o(grp_idx),
        .any_o(grp_any)
    );

    assign ga_valid_d[g] = grp_any;
    assign ga_idx_d[g]   = grp_idx;
  end

  // Register RA: valid bits are control state; the index loads with its valid bit.
  logic [NG-1:0]                  ga_valid_q;
  logic [NG-1:0][IRQ_GROUP_W-1:0] ga_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ga_valid_q <= '0;
    end else begin
      ga_valid_q <= ga_valid_d;
    end
  end

  for (genvar g = 0; g < NG; g++) begin : g_ra
    always_ff @(posedge clk_i) begin
      if (ga_valid_d[g]) begin
        ga_idx_q[g] <= ga_idx_d[g];
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Stage B: revalidation of each group winner, then the best of the revalidated winners
  // -----------------------------------------------------------------------------------------------
  logic      [NPad-1:0] drop_pad;
  logic      [  NG-1:0] rv_valid;  // the group winner still requests and is not dropped
  irq_prio_t [  NG-1:0] rv_prio;  // its current effective priority

  for (genvar i = 0; i < NPad; i++) begin : g_drop_pad
    if (i < N) begin : g_src
      assign drop_pad[i] = drop_i[i];
    end else begin : g_none
      assign drop_pad[i] = 1'b0;
    end
  end

  for (genvar g = 0; g < NG; g++) begin : g_rv
    logic      [IRQ_GROUP-1:0] grp_req;
    logic      [IRQ_GROUP-1:0] grp_drop;
    irq_prio_t [IRQ_GROUP-1:0] grp_prio;

    assign grp_req     = req_pad[g*IRQ_GROUP+:IRQ_GROUP];
    assign grp_drop    = drop_pad[g*IRQ_GROUP+:IRQ_GROUP];
    assign grp_prio    = prio_pad[g*IRQ_GROUP+:IRQ_GROUP];
    assign rv_valid[g] = ga_valid_q[g] & grp_req[ga_idx_q[g]] & ~grp_drop[ga_idx_q[g]];
    assign rv_prio[g]  = grp_prio[ga_idx_q[g]];
  end

  therm_t                      b_therm;
  irq_prio_t                   b_max;
  logic      [         NG-1:0] b_hit;
  logic      [         NG-1:0] b_gnt;
  logic      [      GIdxW-1:0] b_gidx;
  logic                        b_any;
  logic      [IRQ_GROUP_W-1:0] b_lidx;
  logic      [    IdFullW-1:0] b_id_full;

  always_comb begin
    b_therm = '0;
    for (int unsigned g = 0; g < NG; g++) begin
      b_therm = b_therm | therm(rv_valid[g], rv_prio[g]);
    end
  end

  assign b_max = therm_max(b_therm);

  always_comb begin
    for (int unsigned g = 0; g < NG; g++) begin
      b_hit[g] = rv_valid[g] & (rv_prio[g] == b_max);
    end
  end

  od_arb_fixed #(
      .N(NG)
  ) u_group (
      .req_i(b_hit),
      .gnt_o(b_gnt),
      .idx_o(b_gidx),
      .any_o(b_any)
  );

  // Index within the winning group: AND-OR on the one-hot group grant
  always_comb begin
    b_lidx = '0;
    for (int unsigned g = 0; g < NG; g++) begin
      b_lidx = b_lidx | (b_gnt[g] ? ga_idx_q[g] : '0);
    end
  end

  // IRQ_GROUP is a power of two: the ID is the concatenation of group and index (below N, so
  // the top bits that are cut are zero).
  assign b_id_full = {b_gidx, b_lidx};

  // Register RB: the candidate. ID and priority are reset so that the trap unit sees known values
  // out of reset; they load with a valid candidate and hold otherwise.
  logic                rb_valid_q;
  logic      [IdW-1:0] rb_id_q;
  irq_prio_t           rb_prio_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rb_valid_q <= 1'b0;
    end else begin
      rb_valid_q <= b_any;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rb_id_q   <= '0;
      rb_prio_q <= '0;
    end else if (b_any) begin
      rb_id_q   <= b_id_full[IdW-1:0];
      rb_prio_q <= b_max;
    end
  end

  assign cand_valid_o = rb_valid_q;
  assign cand_id_o    = rb_id_q;
  assign cand_prio_o  = rb_prio_q;

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  // Reference of the two steps by plain searches: the group winners of a cycle, and in the next
  // cycle the best of them by the state of that cycle.
  logic      [ NG-1:0]          sva_gw_valid;
  logic      [ NG-1:0][IdW-1:0] sva_gw_id;
  logic      [ NG-1:0]          sva_gw_valid_q;
  logic      [ NG-1:0][IdW-1:0] sva_gw_id_q;
  logic                         sva_best_valid;
  logic      [IdW-1:0]          sva_best_id;
  logic                         sva_best_valid_q;
  logic      [IdW-1:0]          sva_best_id_q;
  irq_prio_t                    sva_best_prio_q;
  logic      [  N-1:0]          sva_req_q;
  logic      [    1:0]          sva_live_q;  // cycles out of reset, saturating

  always_comb begin
    for (int unsigned g = 0; g < NG; g++) begin
      sva_gw_valid[g] = 1'b0;
      sva_gw_id[g]    = '0;
      for (int unsigned i = g * IRQ_GROUP; (i < (g + 1) * IRQ_GROUP) && (i < N); i++) begin
        if (req_i[i] && (!sva_gw_valid[g] || (prio_i[i] > prio_i[sva_gw_id[g]]))) begin
          sva_gw_valid[g] = 1'b1;
          sva_gw_id[g]    = IdW'(i);
        end
      end
    end
  end

  always_comb begin
    sva_best_valid = 1'b0;
    sva_best_id    = '0;
    for (int unsigned g = 0; g < NG; g++) begin
      if (sva_gw_valid_q[g] && req_i[sva_gw_id_q[g]] && !drop_i[sva_gw_id_q[g]] &&
          (!sva_best_valid || (prio_i[sva_gw_id_q[g]] > prio_i[sva_best_id]))) begin
        sva_best_valid = 1'b1;
        sva_best_id    = sva_gw_id_q[g];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sva_gw_valid_q   <= '0;
      sva_gw_id_q      <= '0;
      sva_best_valid_q <= 1'b0;
      sva_best_id_q    <= '0;
      sva_best_prio_q  <= '0;
      sva_req_q        <= '0;
      sva_live_q       <= '0;
    end else begin
      sva_gw_valid_q   <= sva_gw_valid;
      sva_gw_id_q      <= sva_gw_id;
      sva_best_valid_q <= sva_best_valid;
      sva_best_id_q    <= sva_best_id;
      sva_best_prio_q  <= prio_i[sva_best_id];
      sva_req_q        <= req_i;
      sva_live_q       <= (sva_live_q == 2'd3) ? sva_live_q : (sva_live_q + 2'd1);
    end
  end

  a_tree_cand_ref :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (sva_live_q >= 2'd2) |-> (cand_valid_o == sva_best_valid_q) &&
                             (!cand_valid_o || ((cand_id_o == sva_best_id_q) &&
                                                (cand_prio_o == sva_best_prio_q))))
  else $error("od_irq_arb_tree: candidate differs from the two-step reference");

  a_tree_cand_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cand_valid_o |-> (32'(cand_id_o) < N))
  else $error("od_irq_arb_tree: candidate ID out of range");

  a_tree_cand_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (sva_live_q != 2'd0) && cand_valid_o |-> sva_req_q[cand_id_o])
  else $error("od_irq_arb_tree: candidate did not request in the previous cycle");

  logic sva_gnt_ok;
  assign sva_gnt_ok = $onehot0(b_gnt) && (b_any == (b_gnt != '0));

  a_tree_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sva_gnt_ok)
  else $error("od_irq_arb_tree: group grant not one-hot");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
