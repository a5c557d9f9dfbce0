// od_cdc_handshake: two-phase (toggle) request/acknowledge crossing of one word of type T from
// the source clock domain to the destination clock domain.
// Handshakes: valid/ready on both sides. A source handshake captures src_data_i into a source
// register and toggles the request; the toggle reaches the destination through od_sync, which
// raises dst_valid_o with the held word. A destination handshake toggles the acknowledge, which
// returns through od_sync and sets src_ready_o again. One word is in flight at a time.
// Latency: SyncStages destination cycles from the source handshake to dst_valid_o, and
// SyncStages source cycles plus one from the destination handshake to src_ready_o; a transfer
// takes about SyncStages + 1 cycles of each clock.
// Timing: only the request and acknowledge toggles pass through synchronizers. The word crosses
// from src_data_q straight to dst_data_o; it is held for the whole transfer and is only used by
// the destination after the request has been synchronized, so the SDC constrains the path from
// src_data_q with a max delay below one destination period instead of a timed path.
// Reset: both domains must be reset together (each released through its own od_rst_sync); a
// reset of one side alone can lose or repeat a word.
module od_cdc_handshake #(
    parameter type         T          = logic [31:0],  // word carried across
    parameter int unsigned SyncStages = 2              // synchronizer flops per direction
) (
    // Source clock domain
    input  logic clk_src_i,    // source clock
    input  logic rst_src_ni,   // source reset, asynchronous, active low
    input  logic src_valid_i,  // src_data_i is valid
    output logic src_ready_o,  // the crossing takes src_data_i
    input  T     src_data_i,   // word to send
    // Destination clock domain
    input  logic clk_dst_i,    // destination clock
    input  logic rst_dst_ni,   // destination reset, asynchronous, active low
    output logic dst_valid_o,  // dst_data_o is valid
    input  logic dst_ready_i,  // the destination takes dst_data_o
    output T     dst_data_o    // word received
);

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (SyncStages < 2) begin : g_check_stages
    $error("od_cdc_handshake: SyncStages must be at least 2");
  end

  // -----------------------------------------------------------------------------------------------
  // Source side: request toggle and held word
  // -----------------------------------------------------------------------------------------------
  logic src_req_q;  // toggles once per accepted word
  logic src_ack_sync;  // destination acknowledge toggle, synchronized to the source clock
  logic src_accept;  // source handshake
  T     src_data_q;  // word held while it crosses

  assign src_ready_o = (src_req_q == src_ack_sync);
  assign src_accept  = src_valid_i & src_ready_o;

  always_ff @(posedge clk_src_i or negedge rst_src_ni) begin
    if (!rst_src_ni) begin
      src_req_q <= 1'b0;
    end else if (src_accept) begin
      src_req_q <= ~src_req_q;
    end
  end

  always_ff @(posedge clk_src_i) begin
    if (src_accept) begin
      src_data_q <= src_data_i;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Destination side: synchronized request and acknowledge toggle
  // -----------------------------------------------------------------------------------------------
  logic dst_req_sync;  // source request toggle, synchronized to the destination clock
  logic dst_ack_q;  // toggles once per word taken by the destination
  logic dst_accept;  // destination handshake

  od_sync #(
      .Stages    (SyncStages),
      .Width     (1),
      .ResetValue(1'b0)
  ) u_sync_req (
      .clk_i (clk_dst_i),
      .rst_ni(rst_dst_ni),
      .d_i   (src_req_q),
      .q_o   (dst_req_sync)
  );

  assign dst_valid_o = (dst_req_sync != dst_ack_q);
  assign dst_accept  = dst_valid_o & dst_ready_i;
  assign dst_data_o  = src_data_q;

  always_ff @(posedge clk_dst_i or negedge rst_dst_ni) begin
    if (!rst_dst_ni) begin
      dst_ack_q <= 1'b0;
    end else if (dst_accept) begin
      dst_ack_q <= ~dst_ack_q;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Acknowledge back to the source
  // -----------------------------------------------------------------------------------------------
  od_sync #(
      .Stages    (SyncStages),
      .Width     (1),
      .ResetValue(1'b0)
  ) u_sync_ack (
      .clk_i (clk_src_i),
      .rst_ni(rst_src_ni),
      .d_i   (dst_ack_q),
      .q_o   (src_ack_sync)
  );

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous resets for the assertions only; no logic is built from
  // them.
  /* verilator lint_off SYNCASYNCNET */
  // Source protocol: a presented word stays presented, unchanged, until it is taken.
  a_cdc_src_hold :
  assert property (
    @(posedge clk_src_i) disable iff (!rst_src_ni)
    src_valid_i && !src_ready_o |=> src_valid_i && $stable(
      src_data_i
  ))
  else $error("od_cdc_handshake: source word withdrawn or changed before it was taken");

  // The held word does not change while it crosses.
  a_cdc_src_data_stable :
  assert property (@(posedge clk_src_i) disable iff (!rst_src_ni) !src_ready_o |=> $stable(
      src_data_q
  ))
  else $error("od_cdc_handshake: held word changed during the crossing");

  // Destination: a presented word stays presented, unchanged, until it is taken.
  a_cdc_dst_hold :
  assert property (
    @(posedge clk_dst_i) disable iff (!rst_dst_ni)
    dst_valid_o && !dst_ready_i |=> dst_valid_o && $stable(
      dst_data_o
  ))
  else $error("od_cdc_handshake: destination word withdrawn or changed before it was taken");

  // Each word is delivered once: after a destination handshake the valid drops until the next
  // request toggle has been synchronized (at least SyncStages cycles of the destination clock).
  a_cdc_dst_once :
  assert property (@(posedge clk_dst_i) disable iff (!rst_dst_ni) dst_accept |=> !dst_valid_o)
  else $error("od_cdc_handshake: word delivered twice");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
