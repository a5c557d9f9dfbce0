// od_arb_rr: round-robin arbiter with a priority mask that moves only on an accepted grant.
// Function: requests at or above the priority pointer form the high group; the lowest-indexed
// request of the high group wins, else the lowest-indexed request overall. When ready_i is set in
// a cycle with a grant, the grant is accepted and the pointer moves to the index above the winner,
// so a request that stays set is granted before any other requester is granted twice (at most
// N-1 accepted grants to others in between).
// Latency: gnt_o and idx_o are combinational from req_i and the registered mask; ready_i only
// updates the mask (no path from ready_i to gnt_o). With req_i held and ready_i low, the grant
// is stable.
// Structure: two fixed-priority arbiters (masked and unmasked requests) in parallel and a 2:1
// select, each log-depth in N.
module od_arb_rr #(
    parameter  int unsigned N    = 4,                                      // requesters, at least 1
    localparam int unsigned IdxW = (N > 1) ? unsigned'($clog2(N)) : 32'd1
) (
    // Clock and reset
    input  logic            clk_i,    // clock
    input  logic            rst_ni,   // asynchronous reset, active low
    // Requests and grant
    input  logic [   N-1:0] req_i,    // request per requester
    input  logic            ready_i,  // the granted request is accepted this cycle
    output logic [   N-1:0] gnt_o,    // one-hot grant, zero when no request
    output logic [IdxW-1:0] idx_o     // index of the granted requester (valid with a grant)
);

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (N < 1) begin : g_check_n
    $error("od_arb_rr: N must be at least 1");
  end

  // -----------------------------------------------------------------------------------------------
  // Priority mask: bit i set means request i is in the high group. Reset: all requests high,
  // so index 0 wins first.
  // -----------------------------------------------------------------------------------------------
  logic [   N-1:0] prio_q;
  logic [   N-1:0] prio_d;
  logic            prio_en;

  // -----------------------------------------------------------------------------------------------
  // Arbitration of the high group and of all requests
  // -----------------------------------------------------------------------------------------------
  logic [   N-1:0] high_req;
  logic [   N-1:0] high_gnt;
  logic [IdxW-1:0] high_idx;
  logic            high_any;
  logic [   N-1:0] all_gnt;
  logic [IdxW-1:0] all_idx;
  logic            all_any;

  assign high_req = req_i & prio_q;

  od_arb_fixed #(
      .N(N)
  ) u_arb_high (
      .req_i(high_req),
      .gnt_o(high_gnt),
      .idx_o(high_idx),
      .any_o(high_any)
  );

  od_arb_fixed #(
      .N(N)
  ) u_arb_all (
      .req_i(req_i),
      .gnt_o(all_gnt),
      .idx_o(all_idx),
      .any_o(all_any)
  );

  assign gnt_o   = high_any ? high_gnt : all_gnt;
  assign idx_o   = high_any ? high_idx : all_idx;

  // -----------------------------------------------------------------------------------------------
  // Mask update: after an accepted grant to index k, the high group is k+1 .. N-1 (empty after
  // N-1, which makes the next round start at index 0).
  // -----------------------------------------------------------------------------------------------
  assign prio_en = ready_i & all_any;

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      prio_d[i] = (i > 32'(idx_o));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prio_q <= '1;
    end else if (prio_en) begin
      prio_q <= prio_d;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  a_arb_rr_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt_o))
  else $error("od_arb_rr: grant not one-hot");

  a_arb_rr_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & ~req_i) == '0)
  else $error("od_arb_rr: grant without request");

  a_arb_rr_work :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (req_i != '0) |-> (gnt_o != '0))
  else $error("od_arb_rr: request present but no grant");

  a_arb_rr_idx :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o != '0) |-> gnt_o[idx_o])
  else $error("od_arb_rr: idx_o does not match the grant");

  // Without an accepted grant the state does not move: held requests keep their grant.
  a_arb_rr_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ready_i ##1 $stable(
      req_i
  ) |-> $stable(
      gnt_o
  ))
  else $error("od_arb_rr: grant changed without an accepted grant");

  // The priority mask is a contiguous upper range (thermometer code).
  a_arb_rr_mask :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (N'({prio_q, 1'b0}) & ~prio_q) == '0)
  else $error("od_arb_rr: priority mask not a thermometer code");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
