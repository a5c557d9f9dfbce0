// od_irq_arb_tree_props: properties of the interrupt arbitration tree (od_irq_arb_tree), written
// from doc/irq.rst (Pipeline). Bound into every od_irq_arb_tree by od_irq_arb_tree_bind.sv: with
// FORMAL defined the expressions are immediate assertions (SymbiYosys), otherwise concurrent
// assertions (Verilator, top-level bench).
// Model: stage A, per group of IRQ_GROUP consecutive IDs, the requesting source with the highest
// effective priority, the lowest ID on a tie (a plain search), registered; stage B, of those
// group winners, the ones that still request and are not dropped in the next cycle, the highest
// priority of that cycle, the lowest ID on a tie, registered with its priority.
// Properties: the stage-A register equals the model's group winners (valid bit, index); two
// cycles out of reset the candidate equals the model's (valid, ID, priority); a candidate ID is
// below the number of sources.
module od_irq_arb_tree_props
  import od_irq_pkg::*;
#(
    parameter  od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_NPU_CONTROL,
    localparam int unsigned     N   = irq_num_src(Cfg),
    localparam int unsigned     IdW = $clog2(N),
    localparam int unsigned     NG  = (N + IRQ_GROUP - 1) / IRQ_GROUP
) (
    // Clock and reset
    input logic                                 clk_i,
    input logic                                 rst_ni,
    // Source state and candidate of od_irq_arb_tree
    input logic      [  N-1:0]                  req_i,
    input irq_prio_t [  N-1:0]                  prio_i,
    input logic      [  N-1:0]                  drop_i,
    input logic                                 cand_valid_o,
    input logic      [IdW-1:0]                  cand_id_o,
    input irq_prio_t                            cand_prio_o,
    // Stage-A register of od_irq_arb_tree
    input logic      [ NG-1:0]                  ga_valid_q,
    input logic      [ NG-1:0][IRQ_GROUP_W-1:0] ga_idx_q
);

  // -----------------------------------------------------------------------------------------------
  // Model
  // -----------------------------------------------------------------------------------------------
  logic      [ NG-1:0]                  gw_valid;  // group winners of this cycle
  logic      [ NG-1:0][IRQ_GROUP_W-1:0] gw_idx;
  logic      [ NG-1:0]                  gw_valid_q;
  logic      [ NG-1:0][IRQ_GROUP_W-1:0] gw_idx_q;
  logic                                 best_valid;  // candidate of the next cycle
  logic      [IdW-1:0]                  best_id;
  irq_prio_t                            best_prio;
  logic                                 best_valid_q;
  logic      [IdW-1:0]                  best_id_q;
  irq_prio_t                            best_prio_q;
  logic      [    1:0]                  live_q;  // cycles out of reset, saturating at 2

  always_comb begin
    for (int unsigned g = 0; g < NG; g++) begin
      gw_valid[g] = 1'b0;
      gw_idx[g]   = '0;
      for (int unsigned k = 0; k < IRQ_GROUP; k++) begin
        if ((g * IRQ_GROUP + k < N) && req_i[g*IRQ_GROUP+k] &&
            (!gw_valid[g] || (prio_i[g*IRQ_GROUP+k] > prio_i[g*IRQ_GROUP+32'(gw_idx[g])]))) begin
          gw_valid[g] = 1'b1;
          gw_idx[g]   = IRQ_GROUP_W'(k);
        end
      end
    end
  end

  always_comb begin
    int unsigned id;
    best_valid = 1'b0;
    best_id    = '0;
    best_prio  = '0;
    for (int unsigned g = 0; g < NG; g++) begin
      id = g * IRQ_GROUP + 32'(gw_idx_q[g]);
      if (gw_valid_q[g] && (id < N) && req_i[id] && !drop_i[id] &&
          (!best_valid || (prio_i[id] > best_prio))) begin
        best_valid = 1'b1;
        best_id    = IdW'(id);
        best_prio  = prio_i[id];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gw_valid_q   <= '0;
      best_valid_q <= 1'b0;
      live_q       <= '0;
    end else begin
      gw_valid_q   <= gw_valid;
      best_valid_q <= best_valid;
      live_q       <= (live_q == 2'd2) ? live_q : live_q + 2'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    gw_idx_q    <= gw_idx;
    best_id_q   <= best_id;
    best_prio_q <= best_prio;
  end

  // -----------------------------------------------------------------------------------------------
  // Property expressions
  // -----------------------------------------------------------------------------------------------
  logic p_stage_a;
  logic p_cand;
  logic p_cand_range;

  always_comb begin
    p_stage_a = (ga_valid_q == gw_valid_q);
    for (int unsigned g = 0; g < NG; g++) begin
      if (gw_valid_q[g] && (ga_idx_q[g] != gw_idx_q[g])) begin
        p_stage_a = 1'b0;
      end
    end
  end

  assign p_cand       = (live_q != 2'd2) ||
                        ((cand_valid_o == best_valid_q) &&
                         (!cand_valid_o || ((cand_id_o == best_id_q) &&
                                            (cand_prio_o == best_prio_q))));
  assign p_cand_range = !cand_valid_o || (32'(cand_id_o) < N);

`ifdef FORMAL
  // -----------------------------------------------------------------------------------------------
  // Formal: immediate assertions; the first cycle is in reset
  // -----------------------------------------------------------------------------------------------
  logic init_q = 1'b0;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b1;
  end

  always_comb begin
    if (!init_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      f_stage_a : assert (p_stage_a);
      f_cand : assert (p_cand);
      f_cand_range : assert (p_cand_range);
    end
  end
`else
  // -----------------------------------------------------------------------------------------------
  // Simulation: the same expressions as concurrent assertions
  // -----------------------------------------------------------------------------------------------
  /* verilator lint_off SYNCASYNCNET */
  a_stage_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_stage_a)
  else $error("od_irq_arb_tree_props: stage-A register differs from the group winners");
  a_cand :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_cand)
  else
    $error(
        "od_irq_arb_tree_props: candidate %0d/%0d (valid %0d), expected %0d/%0d (%0d)",
        cand_id_o,
        cand_prio_o,
        cand_valid_o,
        best_id_q,
        best_prio_q,
        best_valid_q
    );
  a_cand_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_cand_range)
  else $error("od_irq_arb_tree_props: candidate ID %0d out of range", cand_id_o);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
