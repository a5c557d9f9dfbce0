// od_rdc_handshake_formal_top: formal harness of od_rdc_handshake. Every input is free: both
// resets (each asserted in any cycle, for one cycle or more, released at a clock edge, as an
// od_rst_sync output is; the solver's async2sync model applies an assertion within its cycle),
// the starts and words of the requester, the responder's ready, answers and their timing. The
// combined reset is od_rst_both of the two resets, and the responder's view of the requester
// reset is a flag cleared by it through a two-flop od_sync reset by the combined reset, as in
// the debug unit (doc/debug.rst, Resets). The skew tasks read od_sync_skew.sv instead of the
// RTL synchronizer, so every synchronized bit may arrive one cycle late. The properties are in
// od_rdc_handshake_props, bound into the cell below.
module od_rdc_handshake_formal_top #(
    parameter int unsigned ReqW = 3,
    parameter int unsigned RspW = 3
) (
    input  logic            clk_i,
    input  logic            rst_src_ni,
    input  logic            rst_dst_ni,
    input  logic            src_start_i,
    input  logic [ReqW-1:0] src_req_i,
    input  logic            dst_ready_i,
    input  logic            dst_done_i,
    input  logic [RspW-1:0] dst_rsp_i,
    output logic            src_idle_o,
    output logic            src_busy_o,
    output logic            src_end_o,
    output logic            src_ok_o,
    output logic [RspW-1:0] src_rsp_o,
    output logic            src_dst_live_o,
    output logic            dst_take_o,
    output logic [ReqW-1:0] dst_req_o,
    output logic            dst_busy_o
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

  od_rdc_handshake #(
      .ReqW  (ReqW),
      .RspW  (RspW),
      .Stages(2)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_src_ni    (rst_src_ni),
      .rst_dst_ni    (rst_dst_ni),
      .rst_both_ni   (rst_both_n),
      .src_idle_o    (src_idle_o),
      .src_start_i   (src_start_i),
      .src_req_i     (src_req_i),
      .src_busy_o    (src_busy_o),
      .src_end_o     (src_end_o),
      .src_ok_o      (src_ok_o),
      .src_rsp_o     (src_rsp_o),
      .src_dst_live_o(src_dst_live_o),
      .dst_src_live_i(src_live),
      .dst_ready_i   (dst_ready_i),
      .dst_take_o    (dst_take_o),
      .dst_req_o     (dst_req_o),
      .dst_busy_o    (dst_busy_o),
      .dst_done_i    (dst_done_i),
      .dst_rsp_i     (dst_rsp_i)
  );

endmodule

bind od_rdc_handshake od_rdc_handshake_props #(
    .ReqW(ReqW),
    .RspW(RspW)
) u_props (
    .clk_i         (clk_i),
    .rst_src_ni    (rst_src_ni),
    .rst_dst_ni    (rst_dst_ni),
    .rst_both_ni   (rst_both_ni),
    .src_start_i   (src_start_i),
    .src_req_i     (src_req_i),
    .src_idle_o    (src_idle_o),
    .src_busy_q    (src_busy_q),
    .src_tag_q     (src_tag_q),
    .src_ok_o      (src_ok_o),
    .src_end_o     (src_end_o),
    .src_dst_live_o(src_dst_live_o),
    .src_rsp_o     (src_rsp_o),
    .dst_src_live_i(dst_src_live_i),
    .dst_take      (dst_take),
    .tag_s         (tag_s),
    .dst_tag_seen_q(dst_tag_seen_q),
    .dst_busy_q    (dst_busy_q),
    .dst_done_q    (dst_done_q),
    .dst_done_tag_q(dst_done_tag_q),
    .dst_ready_i   (dst_ready_i),
    .dst_done_i    (dst_done_i),
    .dst_rsp_i     (dst_rsp_i),
    .dst_req_o     (dst_req_o)
);
