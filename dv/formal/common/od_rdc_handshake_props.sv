// od_rdc_handshake_props: properties of od_rdc_handshake, written from the Reset-domain
// handshake section of doc/common.rst, bound into the cell by the formal harness
// (od_rdc_handshake_formal_top.sv) and proved as immediate assertions (FORMAL). The cell holds
// the structural ones again as concurrent SVA for Verilator.
// Model: per tag value, the word of the last request started with it and whether it was started;
// per tag value, whether the responder took the request presented with it since that start; for
// the current request, whether the responder answered it after taking it, and the answer.
// Properties: Gray order (the tag stable while the start is up and as it rises); the request word
// stable while presented; a take only from the settled state (tag as in the cycle before, not
// busy, not the held answer's tag), of a started request, with that request's word, at most once
// per start, never of a request that ended without its answer; the answer and its tag stable
// while no request is being answered; no done flag
// while the requester reset shows; an end with the answer only for the current request, after
// the responder answered it, with that answer.
module od_rdc_handshake_props #(
    parameter int unsigned ReqW = 4,
    parameter int unsigned RspW = 4
) (
    input logic            clk_i,
    input logic            rst_src_ni,
    input logic            rst_dst_ni,
    input logic            rst_both_ni,
    input logic            src_start_i,
    input logic [ReqW-1:0] src_req_i,
    input logic            src_idle_o,
    input logic            src_busy_q,
    input logic            src_tag_q,
    input logic            src_ok_o,
    input logic            src_end_o,
    input logic            src_dst_live_o,
    input logic [RspW-1:0] src_rsp_o,
    input logic            dst_src_live_i,
    input logic            dst_take,
    input logic            tag_s,
    input logic            dst_tag_seen_q,
    input logic            dst_busy_q,
    input logic            dst_done_q,
    input logic            dst_done_tag_q,
    input logic            dst_ready_i,
    input logic            dst_done_i,
    input logic [RspW-1:0] dst_rsp_i,
    input logic [ReqW-1:0] dst_req_o
);

`ifdef FORMAL
  // -----------------------------------------------------------------------------------------------
  // Model (initial values: formal only; the harness starts with both resets asserted)
  // -----------------------------------------------------------------------------------------------
  logic            src_take;
  logic            dst_load;
  logic [ReqW-1:0] word_q        [2];
  logic [     1:0] started_q = '0;
  logic [     1:0] taken_q = '0;
  logic [     1:0] dropped_q = '0;  // the request of this tag ended without the answer
  logic            taken_cur_q = 1'b0;  // the responder took the current request
  logic            answered_q = 1'b0;  // ... and answered it
  logic [RspW-1:0] ans_q;
  logic            busy_past_q = 1'b0;
  logic            tag_past_q = 1'b0;
  logic [ReqW-1:0] req_past_q;
  logic            dbusy_past_q = 1'b1;
  logic [RspW-1:0] rsp_past_q;
  logic            dtag_past_q = 1'b0;
  logic            live_past_q = 1'b1;
  logic            both_past_q = 1'b0;

  assign src_take = src_start_i && src_idle_o;
  assign dst_load = dst_busy_q && dst_done_i;

  always_ff @(posedge clk_i) begin
    if (src_take) begin
      word_q[src_tag_q]    <= src_req_i;
      started_q[src_tag_q] <= 1'b1;
    end
    // a take of the request presented with this tag; a start clears it for the new request
    for (int t = 0; t < 2; t++) begin
      if (src_take && (src_tag_q == t[0])) begin
        dropped_q[t] <= 1'b0;
      end else if (src_end_o && !src_ok_o && (src_tag_q == t[0])) begin
        dropped_q[t] <= 1'b1;
      end
      if (src_take && (src_tag_q == t[0])) begin
        taken_q[t] <= 1'b0;
      end else if (dst_take && (tag_s == t[0])) begin
        taken_q[t] <= 1'b1;
      end
    end
    if (src_take) begin
      taken_cur_q <= 1'b0;
      answered_q  <= 1'b0;
    end else begin
      if (dst_take) begin
        taken_cur_q <= 1'b1;
      end else if (dst_load) begin
        taken_cur_q <= 1'b0;
      end
      if (dst_load && taken_cur_q) begin
        answered_q <= 1'b1;
        ans_q      <= dst_rsp_i;
      end
    end
    busy_past_q  <= src_busy_q;
    tag_past_q   <= src_tag_q;
    req_past_q   <= dst_req_o;
    dbusy_past_q <= dst_busy_q;
    rsp_past_q   <= src_rsp_o;
    dtag_past_q  <= dst_done_tag_q;
    live_past_q  <= dst_src_live_i;
    both_past_q  <= rst_both_ni;
  end

  // -----------------------------------------------------------------------------------------------
  // Property expressions
  // -----------------------------------------------------------------------------------------------
  logic p_tag_gray;
  logic p_req_held;
  logic p_take_settled;
  logic p_take_started;
  logic p_take_word;
  logic p_take_once;
  logic p_take_live;
  logic p_rsp_held;
  logic p_done_live;
  logic p_end_answer;

  assign p_tag_gray     = !(rst_both_ni && both_past_q) || !(busy_past_q || src_busy_q) ||
                          (src_tag_q == tag_past_q);
  assign p_req_held     = !busy_past_q || (dst_req_o == req_past_q);
  assign p_take_settled = !dst_take || ((tag_s == dst_tag_seen_q) && !dst_busy_q &&
                                        !(dst_done_q && (dst_done_tag_q == tag_s)));
  assign p_take_started = !dst_take || started_q[tag_s];
  assign p_take_word    = !dst_take || (dst_req_o == word_q[tag_s]);
  assign p_take_once    = !dst_take || !taken_q[tag_s];
  assign p_take_live    = !dst_take || !dropped_q[tag_s];
  assign p_rsp_held     = !(rst_both_ni && both_past_q) || dbusy_past_q ||
                          ((src_rsp_o == rsp_past_q) && (dst_done_tag_q == dtag_past_q));
  assign p_done_live    = live_past_q || !dst_done_q;
  assign p_end_answer   = !src_ok_o || (answered_q && (src_rsp_o == ans_q));

  // -----------------------------------------------------------------------------------------------
  // Environment and assertions
  // -----------------------------------------------------------------------------------------------
  logic [1:0] init_q = '0;
  logic [4:0] wait_q = '0;  // cycles in a row with the request presented

  always_ff @(posedge clk_i) begin
    wait_q <= (src_busy_q && rst_src_ni) ? ((wait_q == 5'd31) ? wait_q : wait_q + 5'd1) : 5'd0;
  end

  always_ff @(posedge clk_i) begin
    if (init_q != 2'd3) begin
      init_q <= init_q + 2'd1;
    end
  end

  always_comb begin
    // power-on: both resets asserted for the first cycles (od_rst_both needs Stages + 1)
    if (init_q != 2'd3) begin
      assume (!rst_src_ni);
      assume (!rst_dst_ni);
    end
    assume (!src_start_i || (src_idle_o && src_dst_live_o));
    assume (!dst_done_i || dst_busy_q);
`ifdef OD_FORMAL_LIVE
    // bounded response: a responder that is always ready and answers at once
    assume (dst_ready_i);
    assume (dst_done_i == dst_busy_q);
    if (init_q == 2'd3) begin
      f_bounded : assert (wait_q < 5'd16);
    end
`endif
    if (init_q == 2'd3) begin
      f_tag_gray : assert (p_tag_gray);
      f_req_held : assert (p_req_held);
      f_take_settled : assert (p_take_settled);
      f_take_started : assert (p_take_started);
      f_take_word : assert (p_take_word);
      f_take_once : assert (p_take_once);
      f_take_live : assert (p_take_live);
      f_rsp_held : assert (p_rsp_held);
      f_done_live : assert (p_done_live);
      f_end_answer : assert (p_end_answer);
    end
  end
`endif

endmodule
