// od_icache_port_props: properties of the BIU fetch-port sharer (od_icache_port), written from
// doc/icache.rst (Integration in od_dsp_top). Bound into every od_icache_port by
// od_icache_port_bind.sv: with FORMAL defined the expressions are immediate assertions and the
// environment rules are assumptions (SymbiYosys); otherwise both are concurrent assertions
// (Verilator, top-level bench), so the BIU and both requesters are checked against the rules that
// the proof assumes.
// Model: a reference beat count (+4 for a burst, +1 for a single read the BIU takes, -1 for a beat
// that returns, 8 bits so that a wrap of the design's count shows), the reference owner (the
// requester of the last read taken) and one tracked read: the solver picks a read the BIU takes;
// the beats ahead of it count down with every beat, then its own beats must each go to its
// requester.
// Properties: at most one requester taken; the BIU takes a request exactly when a requester's is
// taken, with that requester's address and burst; no request taken while the other requester's
// beats are outstanding; the design's count and owner equal the reference; the count within
// 4 x axim_rd_outstanding; every beat delivered to exactly one requester with the BIU's data, and
// the tracked read's beats to its requester.
// Environment: fetch's reads are single beats; a beat only while one is outstanding; the BIU takes
// a read only with room for a burst (its credit rule: one read per credit, a fill holds its credit
// until its last beat, the response one cycle after the R beat).
module od_icache_port_props #(
    parameter od_pkg::od_cfg_t Cfg   = od_pkg::OD_CFG_NPU_CONTROL,
    parameter int unsigned     AddrW = 29,  // bits of a line address
    parameter int unsigned     RspW  = 66,  // bits of a response (valid, data, error)
    parameter int unsigned     BeatW = 5    // bits of the design's beat count
) (
    // Clock and reset
    input logic             clk_i,
    input logic             rst_ni,
    // Fetch's uncached reads
    input logic             unc_valid_i,
    input logic [AddrW-1:0] unc_addr_i,
    input logic             unc_burst_i,
    input logic             unc_ready_o,
    input logic [ RspW-1:0] unc_rsp_o,
    // The cache's fill port
    input logic             fill_valid_i,
    input logic [AddrW-1:0] fill_addr_i,
    input logic             fill_burst_i,
    input logic             fill_ready_o,
    input logic [ RspW-1:0] fill_rsp_o,
    // BIU fetch port
    input logic             biu_valid_o,
    input logic [AddrW-1:0] biu_addr_o,
    input logic             biu_burst_o,
    input logic             biu_ready_i,
    input logic [ RspW-1:0] biu_rsp_i,
    // Internal state: owner and beat count
    input logic             own_fill_q,
    input logic [BeatW-1:0] beats_q,
    // Tracked read in simulation (the proof leaves it free in every cycle)
    input logic             pick_i
);

  localparam int unsigned BurstBeats = 4;
  localparam int unsigned MaxBeats = BurstBeats * Cfg.axim_rd_outstanding;
  localparam int unsigned RefW = 8;

  // -----------------------------------------------------------------------------------------------
  // Reference model
  // -----------------------------------------------------------------------------------------------
  logic            fill_take;  // the cache's request is taken
  logic            unc_take;  // fetch's request is taken
  logic            biu_take;  // the BIU takes a request
  logic            rsp_valid;  // a beat returns
  logic [RefW-1:0] ref_beats_q;
  logic [RefW-1:0] ref_beats_d;
  logic [RefW-1:0] ref_after;  // beats outstanding after this cycle's beat
  logic            ref_own_q;  // the last read taken is the cache's
  logic            trk_q;  // a read is tracked
  logic [RefW-1:0] trk_ahead_q;  // beats of older reads still to come
  logic [     2:0] trk_left_q;  // its own beats still to come
  logic            trk_fill_q;  // it is the cache's
  logic            trk_new;
  logic            trk_beat;  // this cycle's beat is the tracked read's
  logic            pick;

`ifdef FORMAL
  // A free bit, read once into a register (the front end gives each read of an undriven net a
  // value of its own): the choice of this cycle is the free value of the cycle before
  (* anyseq *)logic f_pick;
  logic pick_w;
  logic unused_pick;
  always_ff @(posedge clk_i) begin
    pick_w <= f_pick;
  end
  assign unused_pick = pick_i;
  assign pick        = pick_w;
`else
  assign pick = pick_i;
`endif

  assign fill_take   = fill_valid_i && fill_ready_o;
  assign unc_take    = unc_valid_i && unc_ready_o;
  assign biu_take    = biu_valid_o && biu_ready_i;
  assign rsp_valid   = biu_rsp_i[RspW-1];
  assign ref_after   = ref_beats_q - RefW'(rsp_valid);
  assign ref_beats_d = ref_after + (biu_take ? (biu_burst_o ? RefW'(BurstBeats) : RefW'(1)) : '0);
  assign trk_new     = !trk_q && biu_take && pick;
  assign trk_beat    = trk_q && rsp_valid && (trk_ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_beats_q <= '0;
      ref_own_q   <= 1'b0;
      trk_q       <= 1'b0;
      trk_ahead_q <= '0;
      trk_left_q  <= '0;
      trk_fill_q  <= 1'b0;
    end else begin
      ref_beats_q <= ref_beats_d;
      if (fill_take) begin
        ref_own_q <= 1'b1;
      end else if (unc_take) begin
        ref_own_q <= 1'b0;
      end
      if (trk_new) begin
        trk_q       <= 1'b1;
        trk_ahead_q <= ref_after;
        trk_left_q  <= biu_burst_o ? 3'(BurstBeats) : 3'd1;
        trk_fill_q  <= fill_take;
      end else if (trk_beat) begin
        trk_left_q <= trk_left_q - 3'd1;
        if (trk_left_q == 3'd1) begin
          trk_q <= 1'b0;
        end
      end else if (trk_q && rsp_valid) begin
        trk_ahead_q <= trk_ahead_q - RefW'(1);
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Property expressions (each holds in every cycle out of reset)
  // -----------------------------------------------------------------------------------------------
  logic p_one;
  logic p_pass;
  logic p_fill_req;
  logic p_unc_req;
  logic p_excl;
  logic p_count;
  logic p_owner;
  logic p_range;
  logic p_rsp_one;
  logic p_rsp_data;
  logic p_trk;
  logic e_unc_single;
  logic e_beat;
  logic e_credit;

  assign p_one = !(fill_take && unc_take);
  assign p_pass = (biu_take == (fill_take || unc_take));
  assign p_fill_req = !fill_take || ((biu_addr_o == fill_addr_i) && (biu_burst_o == fill_burst_i));
  assign p_unc_req = !unc_take || ((biu_addr_o == unc_addr_i) && (biu_burst_o == unc_burst_i));
  assign p_excl = (ref_beats_q == '0) || !((fill_take && !ref_own_q) || (unc_take && ref_own_q));
  assign p_count = (RefW'(beats_q) == ref_beats_q);
  assign p_owner = (own_fill_q == ref_own_q);
  assign p_range = (ref_beats_q <= RefW'(MaxBeats));
  assign p_rsp_one = ((fill_rsp_o[RspW-1] + unc_rsp_o[RspW-1]) == 2'(rsp_valid));
  assign p_rsp_data = (fill_rsp_o[RspW-2:0] == biu_rsp_i[RspW-2:0]) &&
      (unc_rsp_o[RspW-2:0] == biu_rsp_i[RspW-2:0]);
  assign p_trk = !trk_beat || ((fill_rsp_o[RspW-1] == trk_fill_q) &&
                               (unc_rsp_o[RspW-1] == !trk_fill_q));
  assign e_unc_single = !unc_valid_i || !unc_burst_i;
  assign e_beat = !rsp_valid || (ref_beats_q != '0);
  assign e_credit = !biu_ready_i || (ref_after <= RefW'(MaxBeats - BurstBeats));

`ifdef FORMAL
  // -----------------------------------------------------------------------------------------------
  // Formal: immediate assertions and assumptions; the first cycle is in reset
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
      assume (e_unc_single);
      assume (e_beat);
      assume (e_credit);
      f_one : assert (p_one);
      f_pass : assert (p_pass);
      f_fill_req : assert (p_fill_req);
      f_unc_req : assert (p_unc_req);
      f_excl : assert (p_excl);
      f_count : assert (p_count);
      f_owner : assert (p_owner);
      f_range : assert (p_range);
      f_rsp_one : assert (p_rsp_one);
      f_rsp_data : assert (p_rsp_data);
      f_trk : assert (p_trk);
    end
  end
`else
  // -----------------------------------------------------------------------------------------------
  // Simulation: the same expressions as concurrent assertions
  // -----------------------------------------------------------------------------------------------
  // disable iff samples the asynchronous reset for the assertions only.
  /* verilator lint_off SYNCASYNCNET */
  a_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_one)
  else $error("od_icache_port_props: both requesters taken in one cycle");
  a_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_pass)
  else
    $error(
        "od_icache_port_props: BIU take %0d, fill take %0d, fetch take %0d",
        biu_take,
        fill_take,
        unc_take
    );
  a_fill_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_fill_req)
  else $error("od_icache_port_props: the BIU took another request than the cache's");
  a_unc_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_unc_req)
  else $error("od_icache_port_props: the BIU took another request than fetch's");
  a_excl :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_excl)
  else
    $error(
        "od_icache_port_props: a request taken with %0d beats of the other requester outstanding",
        ref_beats_q
    );
  a_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_count)
  else $error("od_icache_port_props: beat count %0d, reference %0d", beats_q, ref_beats_q);
  a_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_owner)
  else $error("od_icache_port_props: owner %0d, reference %0d", own_fill_q, ref_own_q);
  a_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_range)
  else $error("od_icache_port_props: %0d beats outstanding", ref_beats_q);
  a_rsp_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_rsp_one)
  else $error("od_icache_port_props: a beat not delivered to exactly one requester");
  a_rsp_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_rsp_data)
  else $error("od_icache_port_props: a beat delivered with other data than the BIU's");
  a_trk :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_trk)
  else $error("od_icache_port_props: a beat of the tracked read went to the other requester");
  a_env_unc_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) e_unc_single)
  else $error("od_icache_port_props: fetch requested a burst");
  a_env_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) e_beat)
  else $error("od_icache_port_props: a beat without an outstanding read");
  a_env_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) e_credit)
  else $error("od_icache_port_props: the BIU ready with %0d beats outstanding", ref_after);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
