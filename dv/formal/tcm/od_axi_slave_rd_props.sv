// od_axi_slave_rd_props: properties of the AXI-slave read path (od_axi_slave_rd), written from
// doc/axi_slave.rst (Read path, Ordering). Bound into every od_axi_slave_rd by
// od_axi_slave_rd_bind.sv: with FORMAL defined the expressions are immediate assertions and the
// environment rules are assumptions (SymbiYosys, od_axi_slave_path.sby); otherwise both are
// concurrent assertions (Verilator, top-level bench).
// Model: a reference queue of the accepted AR requests (ID, length) with the beats answered of
// the oldest; the beats that moved into the R descriptors and are not yet answered; per bank
// lane the read requests queued, granted last cycle (in flight) and returned but not yet taken
// by R.
// Properties: at most axis_outstanding bursts between AR and the last R beat; R only for an
// accepted burst, in AR order (the ID of the oldest), with exactly length + 1 beats per burst and
// RLAST on the last (each beat answered once); at most RD_DEPTH beats in flight; per lane, the
// words queued, in flight and buffered never exceed the beats in flight (a bank read only with
// room for its data: no overflow of the data buffer); R takes a lane's word only after the bank
// returned it (no response before its bank access); an OKAY beat takes at least one bank word
// and none with an uncorrectable ECC code word; an SLVERR beat takes none (an illegal burst) or
// one with an uncorrectable code word (doc/axi_slave.rst, ECC: that beat only, data as read);
// the lane request is valid exactly when one is queued.
// Environment: a lane is granted only while it presents a request; read data returns exactly in
// the cycle after each grant (the bank protocol of doc/tcm.rst).
module od_axi_slave_rd_props #(
    parameter int unsigned NOut  = 4,  // Cfg.axis_outstanding
    parameter int unsigned IdW   = 4,  // AXI ID bits
    parameter int unsigned Depth = 4,  // RD_DEPTH: descriptors and data words per lane
    parameter int unsigned NB    = 2   // bank lanes
) (
    // Clock and reset
    input logic           clk_i,
    input logic           rst_ni,
    // AR and R channels
    input logic           ar_valid,
    input logic           ar_ready,
    input logic [IdW-1:0] ar_id,
    input logic [    7:0] ar_len,
    input logic           r_valid,
    input logic           r_ready,
    input logic [IdW-1:0] r_id,
    input logic [    1:0] r_resp,
    input logic           r_last,
    // Beats and bank lanes
    input logic           beat_go,        // a beat moves into a descriptor
    input logic [ NB-1:0] lane_push,      // ... and its read requests into the lanes
    input logic [ NB-1:0] lane_valid_o,   // lane request presented
    input logic [ NB-1:0] lane_pop_i,     // lane request granted
    input logic [ NB-1:0] lane_rvalid_i,  // lane read data returns
    input logic [ NB-1:0] data_pop,       // R takes the lane's buffered word
    input logic [ NB-1:0] data_err        // ... which has an uncorrectable ECC code word
);

  localparam int unsigned MW = 5;  // model counter bits (0 to 31)
  localparam int unsigned QD = NOut;  // reference queue entries
  localparam logic [1:0] RespOkay = 2'(od_axi_pkg::RESP_OKAY);

  typedef logic [MW-1:0] mcnt_t;
  typedef struct packed {
    logic [IdW-1:0] id;
    logic [7:0]     len;
  } aq_ent_t;

  // -----------------------------------------------------------------------------------------------
  // Reference model
  // -----------------------------------------------------------------------------------------------
  logic             ar_hs;
  logic             r_hs;
  logic             r_done;  // last beat of a burst taken
  aq_ent_t [QD-1:0] aq_q;  // accepted bursts, entry 0 the oldest
  mcnt_t            aq_n_q;
  logic    [   7:0] beat_q;  // beats of the oldest burst answered
  mcnt_t            desc_q;  // beats moved, not answered
  mcnt_t   [NB-1:0] req_q;  // requests queued in the lane
  logic    [NB-1:0] fly_q;  // granted last cycle
  mcnt_t   [NB-1:0] buf_q;  // returned, not taken by R

  assign ar_hs  = ar_valid & ar_ready;
  assign r_hs   = r_valid & r_ready;
  assign r_done = r_hs & r_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aq_n_q <= '0;
      beat_q <= '0;
      desc_q <= '0;
      req_q  <= '0;
      fly_q  <= '0;
      buf_q  <= '0;
    end else begin
      aq_n_q <= aq_n_q + mcnt_t'(ar_hs) - mcnt_t'(r_done);
      if (r_done) begin
        beat_q <= '0;
      end else if (r_hs) begin
        beat_q <= beat_q + 8'd1;
      end
      desc_q <= desc_q + mcnt_t'(beat_go) - mcnt_t'(r_hs);
      for (int unsigned b = 0; b < NB; b++) begin
        req_q[b] <= req_q[b] + mcnt_t'(lane_push[b]) - mcnt_t'(lane_pop_i[b]);
        buf_q[b] <= buf_q[b] + mcnt_t'(lane_rvalid_i[b]) - mcnt_t'(data_pop[b]);
      end
      fly_q <= lane_pop_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < QD; i++) begin
      if (r_done) begin
        aq_q[i] <= (i + 1 < QD) ? aq_q[i+1] : aq_q[i];
      end
      if (ar_hs && (32'(aq_n_q) - 32'(r_done) == i)) begin
        aq_q[i].id  <= ar_id;
        aq_q[i].len <= ar_len;
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Property expressions (each holds in every cycle out of reset)
  // -----------------------------------------------------------------------------------------------
  logic          p_out;
  logic          p_r_burst;
  logic          p_r_id;
  logic          p_r_last;
  logic          p_desc;
  logic          p_r_okay;
  logic [NB-1:0] p_credit;
  logic [NB-1:0] p_r_data;
  logic [NB-1:0] p_lane_valid;
  logic [NB-1:0] e_pop;
  logic [NB-1:0] e_rvalid;

  assign p_out     = (32'(aq_n_q) <= NOut);
  assign p_r_burst = !r_valid || (aq_n_q != '0);
  assign p_r_id    = !r_valid || (r_id == aq_q[0].id);
  assign p_r_last  = !r_valid || (r_last == (beat_q == aq_q[0].len));
  assign p_desc    = (32'(desc_q) <= Depth) && (!r_valid || (desc_q != '0));
  assign p_r_okay  = !r_hs || ((r_resp == RespOkay) == ((data_pop != '0) &&
                                                        ((data_pop & data_err) == '0)));

  for (genvar b = 0; b < NB; b++) begin : g_lane
    assign p_credit[b]     = (32'(req_q[b]) + 32'(fly_q[b]) + 32'(buf_q[b]) <= 32'(desc_q));
    assign p_r_data[b]     = !data_pop[b] || (buf_q[b] != '0);
    assign p_lane_valid[b] = (lane_valid_o[b] == (req_q[b] != '0));
    assign e_pop[b]        = !lane_pop_i[b] || lane_valid_o[b];
    assign e_rvalid[b]     = (lane_rvalid_i[b] == fly_q[b]);
  end

`ifdef FORMAL
  // -----------------------------------------------------------------------------------------------
  // Formal: immediate assertions and assumptions; the first cycle is in reset
  // -----------------------------------------------------------------------------------------------
  // OD_FORMAL_GROUP selects the assertions of one task: 1 the counts and bank accesses, 2 the
  // order (IDs, last beats), 3 the credits and responses; 0 or undefined all of them
`ifdef OD_FORMAL_GROUP
  localparam int unsigned Group = `OD_FORMAL_GROUP;
`else
  localparam int unsigned Group = 0;
`endif
  logic init_q = 1'b0;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b1;
  end

  always_comb begin
    if (!init_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      assume (&e_pop);
      assume (&e_rvalid);
      if (Group == 0 || Group == 1) f_out : assert (p_out);
      if (Group == 0 || Group == 3) f_r_burst : assert (p_r_burst);
      if (Group == 0 || Group == 2) f_r_id : assert (p_r_id);
      if (Group == 0 || Group == 2) f_r_last : assert (p_r_last);
      if (Group == 0 || Group == 1) f_desc : assert (p_desc);
      if (Group == 0 || Group == 3) f_r_okay : assert (p_r_okay);
      if (Group == 0 || Group == 3) f_credit : assert (&p_credit);
      if (Group == 0 || Group == 1) f_r_data : assert (&p_r_data);
      if (Group == 0 || Group == 1) f_lane_valid : assert (&p_lane_valid);
    end
  end
`else
  // -----------------------------------------------------------------------------------------------
  // Simulation: the same expressions as concurrent assertions
  // -----------------------------------------------------------------------------------------------
  // disable iff samples the asynchronous reset for the assertions only.
  /* verilator lint_off SYNCASYNCNET */
  a_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_out)
  else $error("od_axi_slave_rd_props: %0d read bursts outstanding", aq_n_q);
  a_r_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_r_burst)
  else $error("od_axi_slave_rd_props: R without an accepted burst");
  a_r_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_r_id)
  else $error("od_axi_slave_rd_props: R ID %0h, oldest burst %0h", r_id, aq_q[0].id);
  a_r_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_r_last)
  else
    $error("od_axi_slave_rd_props: RLAST %0d at beat %0d of len %0d", r_last, beat_q, aq_q[0].len);
  a_desc :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_desc)
  else $error("od_axi_slave_rd_props: %0d beats in flight", desc_q);
  a_r_okay :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_r_okay)
  else $error("od_axi_slave_rd_props: R response does not match the bank words taken");
  a_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &p_credit)
  else $error("od_axi_slave_rd_props: lane words beyond the beats in flight");
  a_r_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &p_r_data)
  else $error("od_axi_slave_rd_props: R takes a word the bank has not returned");
  a_lane_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &p_lane_valid)
  else $error("od_axi_slave_rd_props: lane request valid does not match the queued requests");
  a_env_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &e_pop)
  else $error("od_axi_slave_rd_props: grant of a lane without a request");
  a_env_rvalid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &e_rvalid)
  else $error("od_axi_slave_rd_props: read data not exactly one cycle after its grant");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
