// od_arb_fixed: fixed-priority arbiter, request 0 has the highest priority.
// Function: gnt_o is the lowest-indexed set bit of req_i (one-hot or zero), idx_o its index and
// any_o is set when any request is present. idx_o is all ones when no request is present.
// Latency: combinational, no state. The grant is req_i masked by an exclusive prefix OR computed
// in $clog2(N) doubling steps; the index comes in parallel from a trailing-zero count tree, so
// both are log-depth in N.
module od_arb_fixed #(
    parameter  int unsigned N    = 4,                                      // requesters, at least 1
    localparam int unsigned IdxW = (N > 1) ? unsigned'($clog2(N)) : 32'd1
) (
    // Requests and grant
    input  logic [   N-1:0] req_i,  // request per requester
    output logic [   N-1:0] gnt_o,  // one-hot grant, zero when no request
    output logic [IdxW-1:0] idx_o,  // index of the granted requester
    output logic            any_o   // at least one request
);

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (N < 1) begin : g_check_n
    $error("od_arb_fixed: N must be at least 1");
  end

  // -----------------------------------------------------------------------------------------------
  // Grant: a request wins when no lower-indexed request is set
  // -----------------------------------------------------------------------------------------------
  // Bit i of the result is the OR of v[i-1:0]; the doubling steps keep the depth at log2(N).
  function automatic logic [N-1:0] lower_or(logic [N-1:0] v);
    logic [N-1:0] p;
    p = v;
    for (int unsigned s = 1; s < N; s = s * 2) begin
      p = p | (p << s);
    end
    return N'({p, 1'b0});
  endfunction

  logic [N-1:0] lower_req;

  assign lower_req = lower_or(req_i);
  assign gnt_o     = req_i & ~lower_req;

  // -----------------------------------------------------------------------------------------------
  // Index and any: trailing-zero count of the requests
  // -----------------------------------------------------------------------------------------------
  logic req_empty;

  od_lzc #(
      .Width   (N),
      .Trailing(1'b1)
  ) u_idx (
      .in_i   (req_i),
      .cnt_o  (idx_o),
      .empty_o(req_empty)
  );

  assign any_o = ~req_empty;

  // -----------------------------------------------------------------------------------------------
  // Assertions (combinational cell: deferred immediate assertions on the settled values)
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  always_comb begin
    a_arb_fixed_onehot :
    assert final ($onehot0(gnt_o))
    else $error("od_arb_fixed: grant not one-hot");
    a_arb_fixed_req :
    assert final ((gnt_o & ~req_i) == '0)
    else $error("od_arb_fixed: grant without request");
    a_arb_fixed_any :
    assert final (any_o == (req_i != '0))
    else $error("od_arb_fixed: any_o wrong");
    a_arb_fixed_work :
    assert final (!any_o || (gnt_o != '0))
    else $error("od_arb_fixed: request present but no grant");
    a_arb_fixed_idx :
    assert final (!any_o || (gnt_o[idx_o] == 1'b1))
    else $error("od_arb_fixed: idx_o does not match the grant");
    a_arb_fixed_prio :
    assert final ((gnt_o & lower_req) == '0)
    else $error("od_arb_fixed: a lower-indexed request was passed over");
  end
`endif

endmodule
