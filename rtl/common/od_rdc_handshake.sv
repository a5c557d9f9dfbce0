// od_rdc_handshake: one request at a time from a requester to a responder that share clk_i but
// have independent resets (doc/common.rst, Reset-domain handshake).
// Function: src_start_i loads the request register and presents a level start with a tag that
// alternates per request; start and tag reach the responder through u_sync_req (Gray order, tag
// changed only with the start low). The responder takes the request (dst_take_o) from the
// settled synchronized state, answers with dst_done_i, and the cell holds the answer with a done
// flag and the request's tag, which reach the requester through u_sync_rsp with the responder's
// out-of-reset flag. The request ends (src_end_o) with the answer (src_ok_o) or, when the
// responder is or was reset, without it.
// Latency: take 2 cycles after the start is presented, end 2 cycles after the answer (one more
// per synchronized bit in silicon); one tag cycle after each end.
// Handshakes: src_start_i only with src_idle_o; dst_done_i only with dst_busy_o. The request word
// is held while presented, the answer while its done flag may be seen.
// Resets: rst_src_ni (requester), rst_dst_ni (responder), rst_both_ni (od_rst_both: tag registers
// and synchronizers). A reset of one side never changes a flop of the other between clock edges;
// the request register loads only with the requester's idle flop and the answer register only
// with the responder's busy flop, which a reset can only clear.
module od_rdc_handshake #(
    parameter int unsigned ReqW   = 1,  // request word bits
    parameter int unsigned RspW   = 1,  // answer bits
    parameter int unsigned Stages = 2   // synchronizer flops per direction, at least 2
) (
    // Clock and resets
    input  logic            clk_i,           // clock of both sides
    input  logic            rst_src_ni,      // requester reset
    input  logic            rst_dst_ni,      // responder reset
    input  logic            rst_both_ni,     // asserted only while both resets are
    // Requester side (rst_src_ni)
    output logic            src_idle_o,      // register: a request may be started
    input  logic            src_start_i,     // start a request with src_req_i
    input  logic [ReqW-1:0] src_req_i,       // the request word
    output logic            src_busy_o,      // register: the request is presented
    output logic            src_end_o,       // the request ends in this cycle
    output logic            src_ok_o,        // ... with the answer (else the responder was reset)
    output logic [RspW-1:0] src_rsp_o,       // the answer
    output logic            src_dst_live_o,  // the responder is out of reset (synchronized)
    // Responder side (rst_dst_ni)
    input  logic            dst_src_live_i,  // 0: requester reset (synchronized, clock edges)
    input  logic            dst_ready_i,     // the responder can take a request
    output logic            dst_take_o,      // the request is taken in this cycle
    output logic [ReqW-1:0] dst_req_o,       // the request word
    output logic            dst_busy_o,      // register: the taken request is being answered
    input  logic            dst_done_i,      // the answer is given in this cycle
    input  logic [RspW-1:0] dst_rsp_i        // the answer
);

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (ReqW < 1) begin : g_check_req
    $error("od_rdc_handshake: ReqW must be at least 1");
  end
  if (RspW < 1) begin : g_check_rsp
    $error("od_rdc_handshake: RspW must be at least 1");
  end
  if (Stages < 2) begin : g_check_stages
    $error("od_rdc_handshake: Stages must be at least 2");
  end

  localparam int unsigned ReqSyncW = 2;  // {start, tag}
  localparam int unsigned RspSyncW = 3;  // {live, done, done tag}
  localparam logic [RspSyncW-1:0] RspSyncReset = 3'b100;  // live 1: no responder taken for reset
  // Cycles from a requester reset release to its first start (WaitN): a done flag of a request
  // of the same tag that the responder answered before it saw the requester reset
  // (dst_src_live_i, Stages + 1 cycles at most) is cleared and has left u_sync_rsp by then.
  // Cycles from a responder reset release until it may arm (DstWaitN): a start that the
  // requester raised before it saw the responder reset (and then ends without the answer) has
  // reached u_sync_req's output by then and is not taken, while a start raised after the
  // requester saw the responder out of reset arrives later (proved, dv/formal).
  localparam int unsigned WaitN = 2 * Stages + 3;
  localparam int unsigned DstWaitN = 2 * Stages + 1;
  localparam int unsigned WaitW = $clog2(WaitN + 1);

  // -----------------------------------------------------------------------------------------------
  // Signals
  // -----------------------------------------------------------------------------------------------
  // Requester
  logic             src_busy_q;  // the request is presented (the start)
  logic             src_end_q;  // the start fell at the last edge: the tag toggles now
  logic             src_idle_q;  // idle; low in reset and while a request is presented
  logic             src_low_q;  // the synchronized done flag was low since the start
  logic             src_tag_q;  // tag of the request presented or of the next one
  logic [WaitW-1:0] src_wait_q;  // cycles since the requester reset release, up to WaitN
  logic [ ReqW-1:0] req_q;  // the request word
  logic             src_take;  // a request is started in this cycle
  logic             src_result;  // the answer of this request is held
  logic             dst_live_s;  // synchronized: the responder's live flag
  logic             done_s;  // synchronized: the done flag
  logic             done_tag_s;  // synchronized: its tag
  // Responder
  logic             start_s;  // synchronized start
  logic             tag_s;  // synchronized tag
  logic             dst_live_q;  // out of reset since the last edge
  logic             dst_armed_q;  // start_s was low since DstWaitN cycles after the last reset
  logic [WaitW-1:0] dst_wait_q;  // cycles since the responder reset release, up to DstWaitN
  logic             dst_tag_seen_q;  // tag_s of the last cycle
  logic             dst_busy_q;  // a taken request is being answered
  logic             dst_orphan_q;  // the request being answered outlived a requester reset
  logic             dst_done_q;  // an answer is held
  logic             dst_cur_tag_q;  // tag of the request taken
  logic             dst_done_tag_q;  // tag of the answer held
  logic [ RspW-1:0] rsp_q;  // the answer
  logic             dst_take;  // the request is taken in this cycle
  logic             dst_load;  // the answer is loaded in this cycle

  // -----------------------------------------------------------------------------------------------
  // Requester: start, end, tag and request word
  // -----------------------------------------------------------------------------------------------
  // The request word loads only with the idle flop, which is low while a request is presented
  // and which a requester reset can only clear: a start that pulses while the reset asserts
  // cannot change the word that the responder may still take (its start is seen for two or three
  // more cycles). src_start_i outside idle is ignored.
  assign src_take   = src_start_i && src_idle_q;

  // The synchronized done flag must have been low since the start: the take of this request
  // clears it for at least one cycle, while a flag of an earlier request with the same tag (after
  // a requester reset, which keeps the tag) may still be in the synchronizer when the next request
  // starts; it is not taken for this request's answer.
  assign src_result = src_low_q && done_s && (done_tag_s == src_tag_q);
  assign src_end_o  = src_busy_q && (src_result || !dst_live_s);
  assign src_ok_o   = src_busy_q && src_result;

  always_ff @(posedge clk_i or negedge rst_src_ni) begin : p_src_busy
    if (!rst_src_ni) begin
      src_busy_q <= 1'b0;
    end else if (src_take) begin
      src_busy_q <= 1'b1;
    end else if (src_end_o) begin
      src_busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_src_ni) begin : p_src_end
    if (!rst_src_ni) begin
      src_end_q <= 1'b0;
    end else begin
      src_end_q <= src_end_o;
    end
  end

  always_ff @(posedge clk_i or negedge rst_src_ni) begin : p_src_wait
    if (!rst_src_ni) begin
      src_wait_q <= '0;
    end else if (32'(src_wait_q) < WaitN) begin
      src_wait_q <= src_wait_q + 1'b1;
    end
  end

  // Idle from the cycle after the tag cycle, and WaitN cycles after a reset release
  always_ff @(posedge clk_i or negedge rst_src_ni) begin : p_src_idle
    if (!rst_src_ni) begin
      src_idle_q <= 1'b0;
    end else begin
      src_idle_q <= (32'(src_wait_q) == WaitN) && !src_take && !(src_busy_q && !src_end_o) &&
          !src_end_o;
    end
  end

  always_ff @(posedge clk_i or negedge rst_src_ni) begin : p_src_low
    if (!rst_src_ni) begin
      src_low_q <= 1'b0;
    end else if (src_take) begin
      src_low_q <= 1'b0;
    end else if (src_busy_q && !done_s) begin
      src_low_q <= 1'b1;
    end
  end

  // The tag toggles one cycle after the start fell (end flop) and is held while the start is up:
  // start and tag never change at one edge (Gray order through u_sync_req). It is reset only
  // with both resets, and its enable is one requester flop, which a requester reset can only
  // clear, so that reset never changes the tag between edges.
  always_ff @(posedge clk_i or negedge rst_both_ni) begin : p_src_tag
    if (!rst_both_ni) begin
      src_tag_q <= 1'b0;
    end else if (src_end_q) begin
      src_tag_q <= !src_tag_q;
    end
  end

  always_ff @(posedge clk_i) begin : p_req
    if (src_take) begin
      req_q <= src_req_i;
    end
  end

  assign src_idle_o     = src_idle_q;
  assign src_busy_o     = src_busy_q;
  assign src_rsp_o      = rsp_q;
  assign src_dst_live_o = dst_live_s;

  // -----------------------------------------------------------------------------------------------
  // Reset-domain synchronizers. The start and tag (requester flops) into the responder, reset
  // only with both resets; the live flag, done flag and its tag (responder flops) into the
  // requester, reset by the requester reset. Bits are synchronized independently: the protocol
  // keeps each pair in Gray order or lets a skew only delay an event.
  // -----------------------------------------------------------------------------------------------
  od_sync #(
      .Stages    (Stages),
      .Width     (ReqSyncW),
      .ResetValue(ReqSyncW'(0))
  ) u_sync_req (
      .clk_i (clk_i),
      .rst_ni(rst_both_ni),
      .d_i   ({src_busy_q, src_tag_q}),
      .q_o   ({start_s, tag_s})
  );

  od_sync #(
      .Stages    (Stages),
      .Width     (RspSyncW),
      .ResetValue(RspSyncReset)
  ) u_sync_rsp (
      .clk_i (clk_i),
      .rst_ni(rst_src_ni),
      .d_i   ({dst_live_q, dst_done_q, dst_done_tag_q}),
      .q_o   ({dst_live_s, done_s, done_tag_s})
  );

  // -----------------------------------------------------------------------------------------------
  // Responder: take, busy, done flag and answer
  // -----------------------------------------------------------------------------------------------
  // Taken from the settled synchronized state only: start set, a tag that has been the same for a
  // cycle (a start seen in the cycle its tag arrives waits a cycle, so no request is taken with
  // the tag of the one before, whichever way each synchronized bit resolves), the start seen low
  // DstWaitN cycles or more after the last responder reset (a request presented across it, or
  // raised before the requester saw it and then ended without the answer, is not taken), no
  // request being answered and no answer held with this tag. The take may pulse while the
  // responder reset asserts (its flops clear at slightly different times): it drives only flops
  // that the same reset holds and dst_cur_tag_q, which is read only after a take loads it.
  assign dst_take = dst_live_q && dst_armed_q && start_s && (tag_s == dst_tag_seen_q) &&
      dst_src_live_i && dst_ready_i && !dst_busy_q && !(dst_done_q && (dst_done_tag_q == tag_s));

  // The answer and its tag load only with the busy flop, which is low whenever an answer is held
  // (it falls as the answer loads) and which a responder reset can only clear: no responder
  // reset loads them while their done flag may be in the synchronizer. A load at the edge at
  // which the reset asserts belongs to a done flag that the same reset clears before the next
  // edge samples it.
  assign dst_load = dst_busy_q && dst_done_i;

  always_ff @(posedge clk_i or negedge rst_dst_ni) begin : p_dst_live
    if (!rst_dst_ni) begin
      dst_live_q <= 1'b0;
    end else begin
      dst_live_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_dst_ni) begin : p_dst_wait
    if (!rst_dst_ni) begin
      dst_wait_q <= '0;
    end else if (32'(dst_wait_q) < DstWaitN) begin
      dst_wait_q <= dst_wait_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_dst_ni) begin : p_dst_armed
    if (!rst_dst_ni) begin
      dst_armed_q <= 1'b0;
    end else if (!start_s && (32'(dst_wait_q) == DstWaitN)) begin
      dst_armed_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_dst_ni) begin : p_dst_tag_seen
    if (!rst_dst_ni) begin
      dst_tag_seen_q <= 1'b0;
    end else begin
      dst_tag_seen_q <= tag_s;
    end
  end

  always_ff @(posedge clk_i or negedge rst_dst_ni) begin : p_dst_busy
    if (!rst_dst_ni) begin
      dst_busy_q <= 1'b0;
    end else if (dst_take) begin
      dst_busy_q <= 1'b1;
    end else if (dst_load) begin
      dst_busy_q <= 1'b0;
    end
  end

  // A request still being answered when the requester reset shows (dst_src_live_i low) is an
  // orphan: it runs to its end, and its answer sets no done flag that a later request of the
  // same tag could take.
  always_ff @(posedge clk_i or negedge rst_dst_ni) begin : p_dst_orphan
    if (!rst_dst_ni) begin
      dst_orphan_q <= 1'b0;
    end else if (dst_take || dst_load) begin
      dst_orphan_q <= 1'b0;
    end else if (dst_busy_q && !dst_src_live_i) begin
      dst_orphan_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_dst_ni) begin : p_dst_done
    if (!rst_dst_ni) begin
      dst_done_q <= 1'b0;
    end else if (dst_take || !dst_src_live_i) begin
      dst_done_q <= 1'b0;
    end else if (dst_load && !dst_orphan_q) begin
      dst_done_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin : p_dst_cur_tag
    if (dst_take) begin
      dst_cur_tag_q <= tag_s;
    end
  end

  // The done flag and its tag reach the requester through one od_sync; they change together only
  // when the flag rises, and the requester waits for one tag value, so a skew between the two
  // bits delays the end and never makes one. Reset only with both resets: a responder reset
  // clears the flag and keeps the tag.
  always_ff @(posedge clk_i or negedge rst_both_ni) begin : p_dst_done_tag
    if (!rst_both_ni) begin
      dst_done_tag_q <= 1'b0;
    end else if (dst_load) begin
      dst_done_tag_q <= dst_cur_tag_q;
    end
  end

  always_ff @(posedge clk_i) begin : p_rsp
    if (dst_load) begin
      rsp_q <= dst_rsp_i;
    end
  end

  assign dst_take_o = dst_take;
  assign dst_req_o  = req_q;
  assign dst_busy_o = dst_busy_q;

  // -----------------------------------------------------------------------------------------------
  // Assertions (the expressions that dv/formal/common/od_rdc_handshake.sby proves)
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous resets for the assertions only; no logic is built from
  // them.
  /* verilator lint_off SYNCASYNCNET */
  // Requester rules of the user
  a_rdc_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_src_ni) src_start_i |-> src_idle_q)
  else $error("od_rdc_handshake: request started while not idle");

  // A request is started only while the responder is seen out of reset (a start that the
  // responder reset could meet is answered without the answer and must not be repeated).
  a_rdc_start_live :
  assert property (@(posedge clk_i) disable iff (!rst_src_ni) src_start_i |-> dst_live_s)
  else $error("od_rdc_handshake: request started while the responder is seen in reset");

  // Gray order: the tag is stable while the start is up, as it falls and as it rises.
  a_rdc_tag_up :
  assert property (@(posedge clk_i) disable iff (!rst_src_ni || !rst_both_ni)
    src_busy_q |=> $stable(
      src_tag_q
  ))
  else $error("od_rdc_handshake: tag changed while or as the start fell");

  a_rdc_tag_rise :
  assert property (@(posedge clk_i) disable iff (!rst_src_ni || !rst_both_ni) $rose(
      src_busy_q
  ) |-> $stable(
      src_tag_q
  ))
  else $error("od_rdc_handshake: tag changed as the start rose");

  // The request word is stable while presented and in the cycle after (the responder may see
  // the start for two more cycles; a new start loads it only after the tag cycle).
  a_rdc_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_src_ni) src_busy_q |=> $stable(req_q))
  else $error("od_rdc_handshake: request word changed while presented");

  // Responder rules of the user
  a_rdc_done_busy :
  assert property (@(posedge clk_i) disable iff (!rst_dst_ni) dst_done_i |-> dst_busy_q)
  else $error("od_rdc_handshake: answer given with no request taken");

  // A take only with a settled tag, not while busy, not with the held answer's tag.
  a_rdc_take :
  assert property (@(posedge clk_i) disable iff (!rst_dst_ni)
    dst_take |-> (tag_s == dst_tag_seen_q) && !dst_busy_q &&
    !(dst_done_q && (dst_done_tag_q == tag_s)))
  else $error("od_rdc_handshake: request taken from an unsettled or answered state");

  // The answer and the done flag's tag do not change while no request is being answered.
  a_rdc_rsp_held :
  assert property (@(posedge clk_i) disable iff (!rst_dst_ni || !rst_both_ni)
    !dst_busy_q |=> $stable(
      {rsp_q, dst_done_tag_q}
  ))
  else $error("od_rdc_handshake: answer changed while no request was being answered");

  // No done flag while the synchronized requester reset shows, none from an orphan.
  a_rdc_done_live :
  assert property (@(posedge clk_i) disable iff (!rst_dst_ni) !dst_src_live_i |=> !dst_done_q)
  else $error("od_rdc_handshake: done flag set during the requester reset");

  a_rdc_orphan :
  assert property (@(posedge clk_i) disable iff (!rst_dst_ni) dst_orphan_q && dst_load |=>
    !dst_done_q)
  else $error("od_rdc_handshake: a request that outlived a requester reset gave a done flag");

  // An end with the answer only for a presented request, after the synchronized done flag was
  // low during it, with the request's tag.
  a_rdc_end_ok :
  assert property (@(posedge clk_i) disable iff (!rst_src_ni)
    src_ok_o |-> src_end_o && src_low_q && done_s && (done_tag_s == src_tag_q))
  else $error("od_rdc_handshake: request ended with an answer it did not wait for");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
