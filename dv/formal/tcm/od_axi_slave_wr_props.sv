// od_axi_slave_wr_props: properties of the AXI-slave write path (od_axi_slave_wr), written from
// doc/axi_slave.rst (Write path, Ordering). Bound into every od_axi_slave_wr by
// od_axi_slave_wr_bind.sv: with FORMAL defined the expressions are immediate assertions and the
// environment rule is an assumption (SymbiYosys, od_axi_slave_path.sby); otherwise both are
// concurrent assertions (Verilator, top-level bench).
// Model: a reference queue of the accepted AW requests (ID, length); the W beats accepted and
// not yet used by an answered burst; the beats of the burst in progress that moved into the
// lanes; per lane the words queued; and per burst whose last beat moved, from that cycle on, the
// words of each lane still to be granted (its own and all older ones; every grant of the lane
// counts it down).
// Properties: at most axis_outstanding bursts between AW and B; the W FIFO holds at most W_DEPTH
// beats; a beat moves only for an accepted burst, and the last beat of a burst (the B entry) is
// exactly its length + 1-th; each lane holds at most WR_LANE_DEPTH words and presents one exactly
// when it holds one; B is valid exactly when the oldest burst's last beat has moved and every
// word up to it has been granted (no response before its bank access), carries the oldest
// burst's ID (AW order), and comes only after all the burst's W beats were accepted.
// Environment: a lane is granted only while it presents a word.
module od_axi_slave_wr_props #(
    parameter int unsigned NOut      = 4,  // Cfg.axis_outstanding
    parameter int unsigned IdW       = 4,  // AXI ID bits
    parameter int unsigned WDepth    = 2,  // W_DEPTH
    parameter int unsigned LaneDepth = 2,  // WR_LANE_DEPTH
    parameter int unsigned NB        = 2   // bank lanes
) (
    // Clock and reset
    input logic           clk_i,
    input logic           rst_ni,
    // AW, W and B channels
    input logic           aw_valid,
    input logic           aw_ready,
    input logic [IdW-1:0] aw_id,
    input logic [    7:0] aw_len,
    input logic           w_valid,
    input logic           w_ready,
    input logic           b_valid,
    input logic           b_ready,
    input logic [IdW-1:0] b_id,
    // Beats and bank lanes
    input logic           beat_go,       // a beat and its W data move into the lanes
    input logic           b_push,        // ... and it is the last beat of its burst
    input logic [ NB-1:0] lane_push,     // words entering the lanes
    input logic [ NB-1:0] lane_valid_o,  // lane word presented
    input logic [ NB-1:0] lane_pop_i     // lane word granted
);

  localparam int unsigned MW = 5;  // model counter bits (0 to 31)
  localparam int unsigned WW = 12;  // W beat counter bits (up to NOut * 256 + WDepth)
  localparam int unsigned QD = NOut;

  typedef logic [MW-1:0] mcnt_t;
  typedef logic [WW-1:0] wcnt_t;
  typedef struct packed {
    logic [IdW-1:0] id;
    logic [7:0]     len;
  } aq_ent_t;
  typedef mcnt_t [NB-1:0] pend_t;

  // -----------------------------------------------------------------------------------------------
  // Reference model
  // -----------------------------------------------------------------------------------------------
  logic             aw_hs;
  logic             w_hs;
  logic             b_hs;
  aq_ent_t [QD-1:0] aq_q;  // accepted bursts, entry 0 the oldest
  mcnt_t            aq_n_q;
  pend_t   [QD-1:0] pq_q;  // bursts whose last beat moved: words still to be granted
  mcnt_t            pq_n_q;
  pend_t   [QD-1:0] pq_cnt;  // ... counted down by this cycle's grants
  wcnt_t            wacc_q;  // W beats accepted, not used by an answered burst
  mcnt_t            wfifo_q;  // W beats accepted, not moved
  logic    [   7:0] mv_q;  // beats moved of the burst in progress
  mcnt_t   [NB-1:0] lane_q;  // words queued per lane
  aq_ent_t          cur;  // the burst in progress (oldest whose last beat has not moved)

  assign aw_hs = aw_valid & aw_ready;
  assign w_hs  = w_valid & w_ready;
  assign b_hs  = b_valid & b_ready;

  always_comb begin
    cur = '0;
    for (int unsigned i = 0; i < QD; i++) begin
      if (32'(pq_n_q) == i) begin
        cur = aq_q[i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aq_n_q  <= '0;
      pq_n_q  <= '0;
      wacc_q  <= '0;
      wfifo_q <= '0;
      mv_q    <= '0;
      lane_q  <= '0;
    end else begin
      aq_n_q  <= aq_n_q + mcnt_t'(aw_hs) - mcnt_t'(b_hs);
      pq_n_q  <= pq_n_q + mcnt_t'(b_push) - mcnt_t'(b_hs);
      wacc_q  <= wacc_q + wcnt_t'(w_hs) - (b_hs ? wcnt_t'(aq_q[0].len) + wcnt_t'(1) : '0);
      wfifo_q <= wfifo_q + mcnt_t'(w_hs) - mcnt_t'(beat_go);
      if (b_push) begin
        mv_q <= '0;
      end else if (beat_go) begin
        mv_q <= mv_q + 8'd1;
      end
      for (int unsigned b = 0; b < NB; b++) begin
        lane_q[b] <= lane_q[b] + mcnt_t'(lane_push[b]) - mcnt_t'(lane_pop_i[b]);
      end
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < QD; i++) begin
      for (int unsigned b = 0; b < NB; b++) begin
        pq_cnt[i][b] = pq_q[i][b] - mcnt_t'(lane_pop_i[b] && (pq_q[i][b] != '0));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < QD; i++) begin
      if (b_hs) begin
        aq_q[i] <= (i + 1 < QD) ? aq_q[i+1] : aq_q[i];
      end
      if (aw_hs && (32'(aq_n_q) - 32'(b_hs) == i)) begin
        aq_q[i].id  <= aw_id;
        aq_q[i].len <= aw_len;
      end
      pq_q[i] <= (b_hs && (i + 1 < QD)) ? pq_cnt[i+1] : pq_cnt[i];
      if (b_push && (32'(pq_n_q) - 32'(b_hs) == i)) begin
        for (int unsigned b = 0; b < NB; b++) begin
          pq_q[i][b] <= lane_q[b] + mcnt_t'(lane_push[b]) - mcnt_t'(lane_pop_i[b]);
        end
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Property expressions (each holds in every cycle out of reset)
  // -----------------------------------------------------------------------------------------------
  logic          p_out;
  logic          p_w_fifo;
  logic          p_beat;
  logic          p_last;
  logic          p_b_valid;
  logic          p_b_id;
  logic          p_b_w;
  logic [NB-1:0] p_lane;
  logic [NB-1:0] p_lane_valid;
  logic [NB-1:0] e_pop;

  assign p_out     = (32'(aq_n_q) <= NOut) && (pq_n_q <= aq_n_q);
  assign p_w_fifo  = (32'(wfifo_q) <= WDepth);
  assign p_beat    = !beat_go || (pq_n_q < aq_n_q);
  assign p_last    = !beat_go || (b_push == (mv_q == cur.len));
  // B of the oldest burst: never before every word of it (and of the older bursts) has been
  // granted (no response before its bank access), and at the latest in the cycle after that, as
  // doc/axi_slave.rst allows for a burst whose last partial-strobe word is still merging (the
  // merge result decides OKAY or SLVERR, doc/tcm.rst, ECC). done_q: the same head was all
  // granted in the previous cycle and its B was not taken then.
  logic b_done;
  logic done_q;

  assign b_done = (pq_n_q != '0) && (pq_q[0] == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= b_done && !b_hs;
    end
  end

  assign p_b_valid = (!b_valid || b_done) && (!done_q || b_valid);
  assign p_b_id    = !b_valid || (b_id == aq_q[0].id);
  assign p_b_w     = !b_valid || (wacc_q > wcnt_t'(aq_q[0].len));

  for (genvar b = 0; b < NB; b++) begin : g_lane
    assign p_lane[b]       = (32'(lane_q[b]) <= LaneDepth);
    assign p_lane_valid[b] = (lane_valid_o[b] == (lane_q[b] != '0));
    assign e_pop[b]        = !lane_pop_i[b] || lane_valid_o[b];
  end

`ifdef FORMAL
  // -----------------------------------------------------------------------------------------------
  // Formal: immediate assertions and assumptions; the first cycle is in reset
  // -----------------------------------------------------------------------------------------------
  // OD_FORMAL_GROUP selects the assertions of one task: 1 the counts, credits and bank
  // accesses, 2 the order (IDs, last beats, W beats); 0 or undefined all of them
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
      if (Group == 0 || Group == 1) f_out : assert (p_out);
      if (Group == 0 || Group == 1) f_w_fifo : assert (p_w_fifo);
      if (Group == 0 || Group == 2) f_beat : assert (p_beat);
      if (Group == 0 || Group == 2) f_last : assert (p_last);
      if (Group == 0 || Group == 1) f_b_valid : assert (p_b_valid);
      if (Group == 0 || Group == 2) f_b_id : assert (p_b_id);
      if (Group == 0 || Group == 2) f_b_w : assert (p_b_w);
      if (Group == 0 || Group == 1) f_lane : assert (&p_lane);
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
  else $error("od_axi_slave_wr_props: %0d write bursts outstanding", aq_n_q);
  a_w_fifo :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_w_fifo)
  else $error("od_axi_slave_wr_props: %0d W beats waiting", wfifo_q);
  a_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_beat)
  else $error("od_axi_slave_wr_props: beat moved without an accepted burst");
  a_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_last)
  else $error("od_axi_slave_wr_props: last beat at beat %0d of len %0d", mv_q, cur.len);
  a_b_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_b_valid)
  else $error("od_axi_slave_wr_props: B valid %0d against the grants of its words", b_valid);
  a_b_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_b_id)
  else $error("od_axi_slave_wr_props: B ID %0h, oldest burst %0h", b_id, aq_q[0].id);
  a_b_w :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_b_w)
  else $error("od_axi_slave_wr_props: B before all W beats of its burst");
  a_lane :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &p_lane)
  else $error("od_axi_slave_wr_props: write lane above its depth");
  a_lane_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &p_lane_valid)
  else $error("od_axi_slave_wr_props: lane word valid does not match the queued words");
  a_env_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &e_pop)
  else $error("od_axi_slave_wr_props: grant of a lane without a word");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
