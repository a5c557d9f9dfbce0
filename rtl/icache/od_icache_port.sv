// od_icache_port: the BIU's fetch port shared by fetch's uncached line reads and the instruction
// cache's fill port (doc/icache.rst, Integration in od_dsp_top).
// Function: own_q names the requester whose reads are outstanding and beats_q counts their R
// beats still to come (a single read 1, a burst 4). With no beat outstanding the port is free:
// the cache's fill request goes first, else fetch's uncached request; otherwise only the owner's
// requests pass. A waiting fill request holds fetch's uncached requests, so the cache gets the
// port once the outstanding reads have returned. Every response goes to the owner.
// Latency: none (a multiplexer with registered selects on the request, a demultiplexer with a
// registered select on the response). With the cache idle, fetch's reads see the BIU directly.
// Handshakes: both requests valid/ready; the fill request is held until taken, fetch's may
// change while not taken; responses valid only, in issue order (one per beat).
module od_icache_port #(
    parameter od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_NPU_CONTROL
) (
    // Clock and reset
    input  logic                 clk_i,         // core clock
    input  logic                 rst_ni,        // asynchronous reset, active low
    // Fetch's uncached line reads (single beats)
    input  od_pkg::od_line_req_t unc_req_i,     // F1 request (burst is 0)
    output logic                 unc_ready_o,   // taken
    output od_pkg::od_line_rsp_t unc_rsp_o,     // in request order
    // The cache's fill port
    input  od_pkg::od_line_req_t fill_req_i,    // burst or single read, held until taken
    output logic                 fill_ready_o,  // taken
    output od_pkg::od_line_rsp_t fill_rsp_o,    // one per beat
    // BIU fetch port
    output od_pkg::od_line_req_t biu_req_o,     // request
    input  logic                 biu_ready_i,   // the BIU takes it (registered state)
    input  od_pkg::od_line_rsp_t biu_rsp_i      // one per beat, in issue order
);

  localparam int unsigned BurstBeats = 4;
  localparam int unsigned MaxBeats = BurstBeats * Cfg.axim_rd_outstanding;
  localparam int unsigned BeatW = $clog2(MaxBeats + 1);

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_pkg::od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_icache_port: illegal configuration");
  end

  // -----------------------------------------------------------------------------------------------
  // Selects (registers only)
  // -----------------------------------------------------------------------------------------------
  logic             own_fill_q;  // the outstanding reads are the cache's
  logic [BeatW-1:0] beats_q;  // R beats still to come
  logic             port_free;
  logic             fill_sel;  // the fill request is passed to the BIU
  logic             unc_sel;  // fetch's uncached request is passed to the BIU
  logic             fill_take;
  logic             unc_take;

  assign port_free = (beats_q == '0);
  assign fill_sel  = fill_req_i.valid && (own_fill_q || port_free);
  assign unc_sel   = !fill_req_i.valid && (!own_fill_q || port_free);
  assign fill_take = fill_sel && biu_ready_i;
  assign unc_take  = unc_sel && unc_req_i.valid && biu_ready_i;

  always_comb begin : p_req
    biu_req_o       = '0;
    biu_req_o.valid = fill_sel || (unc_sel && unc_req_i.valid);
    biu_req_o.addr  = fill_sel ? fill_req_i.addr : unc_req_i.addr;
    biu_req_o.burst = fill_sel ? fill_req_i.burst : unc_req_i.burst;
  end

  assign fill_ready_o = fill_take;
  assign unc_ready_o  = unc_sel && biu_ready_i;

  // Responses: every beat outstanding is the owner's (the owner changes only on a free port)
  always_comb begin : p_rsp
    unc_rsp_o        = biu_rsp_i;
    unc_rsp_o.valid  = biu_rsp_i.valid && !own_fill_q;
    fill_rsp_o       = biu_rsp_i;
    fill_rsp_o.valid = biu_rsp_i.valid && own_fill_q;
  end

  // -----------------------------------------------------------------------------------------------
  // Owner and beat count
  // -----------------------------------------------------------------------------------------------
  logic [BeatW-1:0] beats_add;
  logic [BeatW-1:0] beats_d;
  logic             own_fill_d;

  always_comb begin : p_beats_next
    beats_add = '0;
    if (fill_take) begin
      beats_add = fill_req_i.burst ? BeatW'(BurstBeats) : BeatW'(1);
    end else if (unc_take) begin
      beats_add = BeatW'(1);
    end
    beats_d = beats_q + beats_add - BeatW'(biu_rsp_i.valid);
  end

  always_comb begin : p_own_next
    own_fill_d = own_fill_q;
    if (fill_take) begin
      own_fill_d = 1'b1;
    end else if (unc_take) begin
      own_fill_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_regs
    if (!rst_ni) begin
      own_fill_q <= 1'b0;
      beats_q    <= '0;
    end else begin
      own_fill_q <= own_fill_d;
      beats_q    <= beats_d;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  a_one_taker :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(fill_take && unc_take))
  else $error("od_icache_port: two requests taken in one cycle");

  a_beat_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) biu_rsp_i.valid |-> (beats_q != '0))
  else $error("od_icache_port: a beat without an outstanding read");

  a_beats_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beats_q <= BeatW'(MaxBeats))
  else $error("od_icache_port: more beats outstanding than the read credits allow");

  a_owner_on_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (own_fill_d != own_fill_q) |-> port_free)
  else $error("od_icache_port: the owner changed with beats outstanding");

  a_unc_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) unc_req_i.valid |-> !unc_req_i.burst)
  else $error("od_icache_port: fetch requested a burst");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
