// equiv_rdc_handshake_top: miter of two versions of od_rdc_handshake (od_rdc_handshake_gold, the
// original, and od_rdc_handshake_gate, the faulty copy; equiv_rdc_handshake.sh renames them) in
// the environment that the design gives the cell, as the formal harness of the cell builds it
// (dv/formal/common/od_rdc_handshake_formal_top.sv): both resets free (asserted in any cycle,
// released at an edge; async2sync applies an assertion within its cycle), both asserted for the
// first three cycles (power-on), the combined reset is od_rst_both of the two, the responder's
// view of the requester reset is a flag cleared by it through a two-flop od_sync reset by the
// combined reset; starts only while idle with the responder seen live, answers only while busy;
// words, readiness and answer timing free. Both versions get the same inputs.
// Assertion: every output is the same in both, in every cycle after power-on; the two words that
// have no reset are compared where they are defined (the request word with a take or while the
// taken request is answered, the answer with an end that carries it).
module equiv_rdc_handshake_top #(
    parameter int unsigned ReqW = 2,
    parameter int unsigned RspW = 2
) (
    input logic            clk_i,
    input logic            rst_src_ni,
    input logic            rst_dst_ni,
    input logic            src_start_i,
    input logic [ReqW-1:0] src_req_i,
    input logic            dst_ready_i,
    input logic            dst_done_i,
    input logic [RspW-1:0] dst_rsp_i
);

  logic rst_both_n;
  logic src_live;

  od_rdc_handshake_env u_env (
      .clk_i      (clk_i),
      .rst_src_ni (rst_src_ni),
      .rst_dst_ni (rst_dst_ni),
      .rst_both_no(rst_both_n),
      .src_live_o (src_live)
  );

  // Outputs of the two versions: index 0 gold, 1 gate
  logic [1:0]           idle;
  logic [1:0]           busy;
  logic [1:0]           src_end;
  logic [1:0]           ok;
  logic [1:0][RspW-1:0] rsp;
  logic [1:0]           dst_live;
  logic [1:0]           take;
  logic [1:0][ReqW-1:0] req;
  logic [1:0]           dst_busy;

  od_rdc_handshake_gold #(
      .ReqW  (ReqW),
      .RspW  (RspW),
      .Stages(2)
  ) u_gold (
      .clk_i         (clk_i),
      .rst_src_ni    (rst_src_ni),
      .rst_dst_ni    (rst_dst_ni),
      .rst_both_ni   (rst_both_n),
      .src_idle_o    (idle[0]),
      .src_start_i   (src_start_i),
      .src_req_i     (src_req_i),
      .src_busy_o    (busy[0]),
      .src_end_o     (src_end[0]),
      .src_ok_o      (ok[0]),
      .src_rsp_o     (rsp[0]),
      .src_dst_live_o(dst_live[0]),
      .dst_src_live_i(src_live),
      .dst_ready_i   (dst_ready_i),
      .dst_take_o    (take[0]),
      .dst_req_o     (req[0]),
      .dst_busy_o    (dst_busy[0]),
      .dst_done_i    (dst_done_i),
      .dst_rsp_i     (dst_rsp_i)
  );

  od_rdc_handshake_gate #(
      .ReqW  (ReqW),
      .RspW  (RspW),
      .Stages(2)
  ) u_gate (
      .clk_i         (clk_i),
      .rst_src_ni    (rst_src_ni),
      .rst_dst_ni    (rst_dst_ni),
      .rst_both_ni   (rst_both_n),
      .src_idle_o    (idle[1]),
      .src_start_i   (src_start_i),
      .src_req_i     (src_req_i),
      .src_busy_o    (busy[1]),
      .src_end_o     (src_end[1]),
      .src_ok_o      (ok[1]),
      .src_rsp_o     (rsp[1]),
      .src_dst_live_o(dst_live[1]),
      .dst_src_live_i(src_live),
      .dst_ready_i   (dst_ready_i),
      .dst_take_o    (take[1]),
      .dst_req_o     (req[1]),
      .dst_busy_o    (dst_busy[1]),
      .dst_done_i    (dst_done_i),
      .dst_rsp_i     (dst_rsp_i)
  );

  // -----------------------------------------------------------------------------------------------
  // Environment and assertions
  // -----------------------------------------------------------------------------------------------
  logic [1:0] init_q = '0;
  logic       same_ctrl;
  logic       same_req;
  logic       same_rsp;

  always_ff @(posedge clk_i) begin
    if (init_q != 2'd3) begin
      init_q <= init_q + 2'd1;
    end
  end

  assign same_ctrl = (idle[0] == idle[1]) && (busy[0] == busy[1]) &&
      (src_end[0] == src_end[1]) && (ok[0] == ok[1]) && (dst_live[0] == dst_live[1]) &&
      (take[0] == take[1]) && (dst_busy[0] == dst_busy[1]);
  assign same_req = !(take[0] || dst_busy[0]) || (req[0] == req[1]);
  assign same_rsp = !ok[0] || (rsp[0] == rsp[1]);

  always_comb begin
    // power-on: both resets asserted for the first cycles (od_rst_both needs Stages + 1)
    if (init_q != 2'd3) begin
      assume (!rst_src_ni);
      assume (!rst_dst_ni);
    end
    assume (!src_start_i || (idle[0] && dst_live[0]));
    assume (!dst_done_i || dst_busy[0]);
    if (init_q == 2'd3) begin
      f_same_ctrl : assert (same_ctrl);
      f_same_req : assert (same_req);
      f_same_rsp : assert (same_rsp);
    end
  end

endmodule
