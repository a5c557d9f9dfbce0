// od_arb_props: properties of od_arb_fixed and od_arb_rr observed at their ports, written from
// the arbiter sections of doc/common.rst. Instantiated beside the arbiter by the formal tops
// (FORMAL defined: immediate assertions, which SymbiYosys takes) and by the unit testbench
// (concurrent SVA for Verilator); both forms check the same expressions.
// Properties: the grant is one-hot or zero, a grant implies its request, any request gets a grant,
// idx_o names the granted requester. Fixed priority (RoundRobin = 0): no lower-indexed request is
// passed over. Round robin (RoundRobin = 1): a requester whose request stays set sees at most N-1
// accepted grants to others before its own; per requester a counter of accepted grants to others
// since its request was first seen, and at N-1 the requester must hold the grant.
module od_arb_props #(
    parameter  int unsigned N          = 4,
    parameter  bit          RoundRobin = 1'b1,
    localparam int unsigned IdxW       = (N > 1) ? unsigned'($clog2(N)) : 32'd1,
    localparam int unsigned WaitW      = unsigned'($clog2(N + 1))
) (
    // Clock and reset of the arbiter (the fixed arbiter has none; the checker samples on clk_i)
    input logic            clk_i,
    input logic            rst_ni,
    // Arbiter ports
    input logic [   N-1:0] req_i,
    input logic            ready_i,  // accepted grant (round robin)
    input logic [   N-1:0] gnt_o,
    input logic [IdxW-1:0] idx_o
);

  localparam logic [WaitW-1:0] WaitMax = WaitW'(N - 1);

  // -----------------------------------------------------------------------------------------------
  // Property expressions
  // -----------------------------------------------------------------------------------------------
  logic         p_onehot;
  logic         p_req;
  logic         p_work;
  logic         p_idx;
  logic         p_prio;
  logic [N-1:0] p_fair;
  logic [N-1:0] p_wait_bound;
  logic [N-1:0] lower_req;  // bit i: some request below i

  always_comb begin
    lower_req = '0;
    for (int unsigned i = 1; i < N; i++) begin
      lower_req[i] = lower_req[i-1] | req_i[i-1];
    end
  end

  assign p_onehot = ((gnt_o & (gnt_o - 1'b1)) == '0);
  assign p_req    = ((gnt_o & ~req_i) == '0);
  assign p_work   = (req_i == '0) || (gnt_o != '0);
  assign p_idx    = (gnt_o == '0) || (gnt_o == (N'(1) << idx_o));
  assign p_prio   = !RoundRobin ? ((gnt_o & lower_req) == '0) : 1'b1;

  // -----------------------------------------------------------------------------------------------
  // Round-robin wait counters
  // -----------------------------------------------------------------------------------------------
  logic [N-1:0][WaitW-1:0] wait_q;
  logic                    accept;

  assign accept = ready_i & (gnt_o != '0);

  for (genvar i = 0; i < N; i++) begin : g_wait
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q[i] <= '0;
      end else if (!req_i[i] || (accept && gnt_o[i])) begin
        wait_q[i] <= '0;
      end else if (accept && (wait_q[i] != '1)) begin
        wait_q[i] <= wait_q[i] + 1'b1;
      end
    end

    assign p_fair[i]       = !RoundRobin || !(req_i[i] && (wait_q[i] == WaitMax)) || gnt_o[i];
    assign p_wait_bound[i] = !RoundRobin || (wait_q[i] <= WaitMax);
  end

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
      f_onehot : assert (p_onehot);
      f_req : assert (p_req);
      f_work : assert (p_work);
      f_idx : assert (p_idx);
      f_prio : assert (p_prio);
      f_fair : assert (&p_fair);
      f_wait_bound : assert (&p_wait_bound);
    end
  end
`else
  // -----------------------------------------------------------------------------------------------
  // Simulation: the same expressions as concurrent assertions
  // -----------------------------------------------------------------------------------------------
  // disable iff samples the asynchronous reset for the assertions only.
  /* verilator lint_off SYNCASYNCNET */
  a_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_onehot)
  else $error("od_arb_props: grant %b not one-hot", gnt_o);
  a_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_req)
  else $error("od_arb_props: grant %b without request %b", gnt_o, req_i);
  a_work :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_work)
  else $error("od_arb_props: requests %b but no grant", req_i);
  a_idx :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_idx)
  else $error("od_arb_props: idx %0d does not match grant %b", idx_o, gnt_o);
  a_prio :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_prio)
  else $error("od_arb_props: grant %b passes over a lower request in %b", gnt_o, req_i);
  a_fair :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &p_fair)
  else $error("od_arb_props: requester waited for N-1 grants and is passed over again");
  a_wait_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &p_wait_bound)
  else $error("od_arb_props: wait counter beyond N-1");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
