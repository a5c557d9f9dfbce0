// od_axi_slave: AXI4 slave (64-bit data) into the ITCM, X DTCM and Y DTCM.
// Function: independent read (od_axi_slave_rd) and write (od_axi_slave_wr) paths, each with up
// to Cfg.axis_outstanding bursts in flight; INCR (1 to 256 beats), WRAP and FIXED bursts, narrow
// and unaligned transfers, write strobes (a partial word becomes a read-modify-write in the
// bank). Each beat is split into bank-lane words queued per bank lane, so each lane uses every
// cycle its bank is free; od_axi_slave_port presents the read and write lane heads at the slave
// ports of the three od_tcm_arb. Out-of-range addresses (outside the three TCMs, including the
// core-local region) and illegal bursts get SLVERR on every beat and touch no bank. Exclusive
// accesses are normal accesses answered OKAY. ECC (doc/tcm.rst): a beat with an uncorrectable
// word answers SLVERR; a burst whose partial word met one answers SLVERR on B. Responses are in
// request order per direction (hence in order per ID). The slave never waits for the core
// pipeline or the AXI master port.
// Handshakes: AXI4 valid/ready; aw_ready, w_ready, ar_ready, b_valid and r_valid come from
// registers. Bank ports per doc/tcm.rst: held until granted, read data one cycle after the grant.
// Latency (banks free): AW (with its W data) to the first bank write 3 cycles, grant of the last
// word to B 1 cycle; AR to the first bank read 3 cycles, to the first R beat 5 cycles. One beat
// per cycle per direction; reads and writes into one TCM share its banks, one grant each.
module od_axi_slave
  import od_tcm_pkg::*;
  import od_axi_slave_pkg::*;
#(
    parameter  od_pkg::od_cfg_t Cfg        = od_pkg::OD_CFG_NPU_CONTROL,
    parameter  type             axi_req_t  = od_axi_pkg::slv_req_t,
    parameter  type             axi_rsp_t  = od_axi_pkg::slv_rsp_t,
    parameter  type             itcm_req_t = od_tcm_pkg::od_itcm_req_t,
    parameter  type             itcm_rsp_t = od_tcm_pkg::od_itcm_rsp_t,
    parameter  type             dtcm_req_t = od_tcm_pkg::od_dtcm_req_t,
    parameter  type             dtcm_rsp_t = od_tcm_pkg::od_dtcm_rsp_t,
    localparam int unsigned     NB         = od_tcm_pkg::TCM_NUM_BANKS
) (
    // Clock and reset
    input  logic               clk_i,        // clock (core and AXI)
    input  logic               rst_ni,       // asynchronous reset, active low
    // AXI4 slave
    input  axi_req_t           axi_req_i,    // AW, W, AR, b_ready, r_ready
    output axi_rsp_t           axi_rsp_o,    // aw_ready, w_ready, B, ar_ready, R
    // ITCM arbiter slave ports (od_tcm_arb slv_req_i, slv_gnt_o, slv_rsp_o)
    output itcm_req_t [NB-1:0] itcm_req_o,   // request of bank b
    input  logic      [NB-1:0] itcm_gnt_i,   // accepted
    input  itcm_rsp_t [NB-1:0] itcm_rsp_i,   // read data, the cycle after the grant
    // X DTCM arbiter slave ports
    output dtcm_req_t [NB-1:0] xdtcm_req_o,  // request of bank b
    input  logic      [NB-1:0] xdtcm_gnt_i,  // accepted
    input  dtcm_rsp_t [NB-1:0] xdtcm_rsp_i,  // read data, the cycle after the grant
    // Y DTCM arbiter slave ports
    output dtcm_req_t [NB-1:0] ydtcm_req_o,  // request of bank b
    input  logic      [NB-1:0] ydtcm_gnt_i,  // accepted
    input  dtcm_rsp_t [NB-1:0] ydtcm_rsp_i   // read data, the cycle after the grant
);

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_pkg::od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_axi_slave: illegal configuration");
  end
  if ((Cfg.axis_outstanding < 1) || (Cfg.axis_outstanding > 8)) begin : g_check_out
    $error("od_axi_slave: axis_outstanding must be 1 to 8");
  end
  if (($bits(axi_req_i.w.data) != BEAT_W) || ($bits(axi_req_i.aw.addr) != 32)) begin : g_check_axi
    $error("od_axi_slave: the AXI port must have 64-bit data and 32-bit addresses");
  end
  if (NB != 2) begin : g_check_nb
    $error("od_axi_slave: two banks per TCM");
  end

  // -----------------------------------------------------------------------------------------------
  // Reset release: rst_ni is the synchronized core reset, released cycles after the system reset
  // that the AXI master follows, and a master may present a request in the first cycle after its
  // own reset. run_q holds the ready outputs low and hides the valid inputs from the paths until
  // the first cycle after this release, so no handshake completes while the slave is in reset.
  // -----------------------------------------------------------------------------------------------
  logic     run_q;
  axi_req_t axi_req;  // the request with its valids masked before run_q

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_run
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  always_comb begin
    axi_req          = axi_req_i;
    axi_req.aw_valid = axi_req_i.aw_valid & run_q;
    axi_req.w_valid  = axi_req_i.w_valid & run_q;
    axi_req.ar_valid = axi_req_i.ar_valid & run_q;
  end

  // -----------------------------------------------------------------------------------------------
  // Read and write paths
  // -----------------------------------------------------------------------------------------------
  axi_rsp_t            rd_rsp;
  axi_rsp_t            wr_rsp;
  logic       [NB-1:0] rd_lane_valid;
  rd_word_t   [NB-1:0] rd_lane_word;
  logic       [NB-1:0] rd_lane_pop;
  logic       [NB-1:0] rd_lane_rvalid;
  beat_data_t [NB-1:0] rd_lane_rdata;
  logic       [NB-1:0] wr_lane_valid;
  wr_word_t   [NB-1:0] wr_lane_word;
  logic       [NB-1:0] wr_lane_pop;
  logic       [NB-1:0] wr_lane_err;  // the partial word granted last cycle was dropped (ECC)
  logic       [NB-1:0] rd_lane_rerr;  // the lane's read data has an uncorrectable ECC word

  od_axi_slave_rd #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_rd (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .axi_req_i    (axi_req),
      .axi_rsp_o    (rd_rsp),
      .lane_valid_o (rd_lane_valid),
      .lane_word_o  (rd_lane_word),
      .lane_pop_i   (rd_lane_pop),
      .lane_rvalid_i(rd_lane_rvalid),
      .lane_rdata_i (rd_lane_rdata),
      .lane_rerr_i  (rd_lane_rerr)
  );

  od_axi_slave_wr #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_wr (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .axi_req_i   (axi_req),
      .axi_rsp_o   (wr_rsp),
      .lane_valid_o(wr_lane_valid),
      .lane_word_o (wr_lane_word),
      .lane_pop_i  (wr_lane_pop),
      .lane_err_i  (wr_lane_err)
  );

  always_comb begin
    axi_rsp_o          = '0;
    axi_rsp_o.aw_ready = wr_rsp.aw_ready & run_q;
    axi_rsp_o.w_ready  = wr_rsp.w_ready & run_q;
    axi_rsp_o.b_valid  = wr_rsp.b_valid;
    axi_rsp_o.b        = wr_rsp.b;
    axi_rsp_o.ar_ready = rd_rsp.ar_ready & run_q;
    axi_rsp_o.r_valid  = rd_rsp.r_valid;
    axi_rsp_o.r        = rd_rsp.r;
  end

  // Each path drives only its own channels of its response struct
  logic unused_rsp;
  assign unused_rsp = ^{rd_rsp.aw_ready, rd_rsp.w_ready, rd_rsp.b_valid, rd_rsp.b,
                        wr_rsp.ar_ready, wr_rsp.r_valid, wr_rsp.r};

  // -----------------------------------------------------------------------------------------------
  // Bank ports of the three TCMs
  // -----------------------------------------------------------------------------------------------
  logic       [NB-1:0] i_rd_pop;
  logic       [NB-1:0] x_rd_pop;
  logic       [NB-1:0] y_rd_pop;
  logic       [NB-1:0] i_rerr;
  logic       [NB-1:0] x_rerr;
  logic       [NB-1:0] y_rerr;
  logic       [NB-1:0] i_wr_err;
  logic       [NB-1:0] x_wr_err;
  logic       [NB-1:0] y_wr_err;
  logic       [NB-1:0] i_wr_pop;
  logic       [NB-1:0] x_wr_pop;
  logic       [NB-1:0] y_wr_pop;
  logic       [NB-1:0] i_rvalid;
  logic       [NB-1:0] x_rvalid;
  logic       [NB-1:0] y_rvalid;
  beat_data_t [NB-1:0] i_rdata;
  beat_data_t [NB-1:0] x_rdata;
  beat_data_t [NB-1:0] y_rdata;

  od_axi_slave_port #(
      .Cfg  (Cfg),
      .Tcm  (TCM_ITCM),
      .req_t(itcm_req_t),
      .rsp_t(itcm_rsp_t)
  ) u_itcm_port (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rd_valid_i (rd_lane_valid),
      .rd_word_i  (rd_lane_word),
      .rd_pop_o   (i_rd_pop),
      .rd_rvalid_o(i_rvalid),
      .rd_rdata_o (i_rdata),
      .rd_rerr_o  (i_rerr),
      .wr_valid_i (wr_lane_valid),
      .wr_word_i  (wr_lane_word),
      .wr_pop_o   (i_wr_pop),
      .wr_err_o   (i_wr_err),
      .req_o      (itcm_req_o),
      .gnt_i      (itcm_gnt_i),
      .rsp_i      (itcm_rsp_i)
  );

  od_axi_slave_port #(
      .Cfg  (Cfg),
      .Tcm  (TCM_XDTCM),
      .req_t(dtcm_req_t),
      .rsp_t(dtcm_rsp_t)
  ) u_xdtcm_port (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rd_valid_i (rd_lane_valid),
      .rd_word_i  (rd_lane_word),
      .rd_pop_o   (x_rd_pop),
      .rd_rvalid_o(x_rvalid),
      .rd_rdata_o (x_rdata),
      .rd_rerr_o  (x_rerr),
      .wr_valid_i (wr_lane_valid),
      .wr_word_i  (wr_lane_word),
      .wr_pop_o   (x_wr_pop),
      .wr_err_o   (x_wr_err),
      .req_o      (xdtcm_req_o),
      .gnt_i      (xdtcm_gnt_i),
      .rsp_i      (xdtcm_rsp_i)
  );

  od_axi_slave_port #(
      .Cfg  (Cfg),
      .Tcm  (TCM_YDTCM),
      .req_t(dtcm_req_t),
      .rsp_t(dtcm_rsp_t)
  ) u_ydtcm_port (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rd_valid_i (rd_lane_valid),
      .rd_word_i  (rd_lane_word),
      .rd_pop_o   (y_rd_pop),
      .rd_rvalid_o(y_rvalid),
      .rd_rdata_o (y_rdata),
      .rd_rerr_o  (y_rerr),
      .wr_valid_i (wr_lane_valid),
      .wr_word_i  (wr_lane_word),
      .wr_pop_o   (y_wr_pop),
      .wr_err_o   (y_wr_err),
      .req_o      (ydtcm_req_o),
      .gnt_i      (ydtcm_gnt_i),
      .rsp_i      (ydtcm_rsp_i)
  );

  // A lane head addresses one TCM, so at most one port pops it; a lane has one read granted at
  // a time, so at most one TCM returns its data in a cycle (the ports zero data without rvalid).
  assign rd_lane_pop    = i_rd_pop | x_rd_pop | y_rd_pop;
  assign wr_lane_pop    = i_wr_pop | x_wr_pop | y_wr_pop;
  assign rd_lane_rvalid = i_rvalid | x_rvalid | y_rvalid;
  assign rd_lane_rerr   = i_rerr | x_rerr | y_rerr;
  assign wr_lane_err    = i_wr_err | x_wr_err | y_wr_err;

  always_comb begin
    for (int unsigned b = 0; b < NB; b++) begin
      rd_lane_rdata[b] = i_rdata[b] | x_rdata[b] | y_rdata[b];
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions: the master's side of the AXI4 handshakes, and the lane exclusivity above
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only
  /* verilator lint_off SYNCASYNCNET */
  a_aw_hold :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    axi_req_i.aw_valid && !axi_rsp_o.aw_ready |=> axi_req_i.aw_valid && $stable(
      axi_req_i.aw
  ))
  else $error("od_axi_slave: AW withdrawn or changed before it was taken");

  a_w_hold :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    axi_req_i.w_valid && !axi_rsp_o.w_ready |=> axi_req_i.w_valid && $stable(
      axi_req_i.w
  ))
  else $error("od_axi_slave: W withdrawn or changed before it was taken");

  a_ar_hold :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    axi_req_i.ar_valid && !axi_rsp_o.ar_ready |=> axi_req_i.ar_valid && $stable(
      axi_req_i.ar
  ))
  else $error("od_axi_slave: AR withdrawn or changed before it was taken");

  for (genvar b = 0; b < NB; b++) begin : g_sva_lane
    a_rd_pop_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
        {i_rd_pop[b], x_rd_pop[b], y_rd_pop[b]}
    ))
    else $error("od_axi_slave: read lane %0d granted by two TCMs", b);

    a_wr_pop_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
        {i_wr_pop[b], x_wr_pop[b], y_wr_pop[b]}
    ))
    else $error("od_axi_slave: write lane %0d granted by two TCMs", b);

    a_rvalid_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
        {i_rvalid[b], x_rvalid[b], y_rvalid[b]}
    ))
    else $error("od_axi_slave: read lane %0d data from two TCMs", b);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
