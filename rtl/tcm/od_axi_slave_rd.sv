// od_axi_slave_rd: read path of the AXI4 slave (AR and R channels).
// Function: AR requests enter a queue (od_axi_slave_ax); the burst generator walks the oldest. Each
// beat needs one bank word per lane it covers (DTCM: lane 0 for the low word, lane 1 for the high
// word, only the words holding its byte lanes; ITCM: the line in lane addr[3]). A beat moves when
// each lane it needs has request-queue room and an R descriptor is free (an err beat needs only the
// descriptor). The descriptors are the read credits: a beat takes at most one word per lane and
// each lane's data buffer has a word per descriptor, so a bank read is only requested with room for
// its data, and R back-pressure never holds a bank. Read data returns per lane in request order
// (one request presented per lane at a time) into the lane's buffer; an R beat is presented when
// its descriptor is the oldest and every word it needs is buffered. R beats are in AR order; a
// beat with an uncorrectable ECC word among those it needs answers SLVERR.
// Handshakes: AXI4 valid/ready; ar_ready and r_valid come from registers. Lane requests are
// presented from the lane FIFO heads and leave on lane_pop_i (their bank's grant); lane data
// arrives on lane_rvalid_i in the cycle after the grant.
// Latency: AR in cycle t, first bank request presented at t+3, its R beat at t+5 at the earliest;
// one beat per cycle with both banks free and R ready.
module od_axi_slave_rd
  import od_tcm_pkg::*;
  import od_axi_slave_pkg::*;
#(
    parameter  od_pkg::od_cfg_t Cfg       = od_pkg::OD_CFG_NPU_CONTROL,
    parameter  type             axi_req_t = od_axi_pkg::slv_req_t,
    parameter  type             axi_rsp_t = od_axi_pkg::slv_rsp_t,
    localparam int unsigned     NB        = od_tcm_pkg::TCM_NUM_BANKS
) (
    // Clock and reset
    input  logic                clk_i,          // clock
    input  logic                rst_ni,         // asynchronous reset, active low
    // AXI4 slave: AR and r_ready are read
    input  axi_req_t            axi_req_i,      // request channels
    output axi_rsp_t            axi_rsp_o,      // ar_ready and R (the rest zero)
    // Bank-lane read requests
    output logic       [NB-1:0] lane_valid_o,   // lane b holds a request
    output rd_word_t   [NB-1:0] lane_word_o,    // the oldest request of lane b
    input  logic       [NB-1:0] lane_pop_i,     // that request was granted by its bank
    // Bank-lane read data, the cycle after the grant
    input  logic       [NB-1:0] lane_rvalid_i,  // lane b returns a word
    input  beat_data_t [NB-1:0] lane_rdata_i,   // the word (DTCM: bits 31:0)
    input  logic       [NB-1:0] lane_rerr_i     // ... has an uncorrectable ECC word
);

  // -----------------------------------------------------------------------------------------------
  // Geometry and parameter checks
  // -----------------------------------------------------------------------------------------------
  localparam int unsigned IdW = $bits(axi_req_i.ar.id);

  // Bank-select bits of the bank-word offsets (doc/tcm.rst)
  localparam int unsigned ItcmBankBit = tcm_bank_bit(TCM_ITCM);
  localparam int unsigned DtcmBankBit = tcm_bank_bit(TCM_XDTCM);

  if (!od_pkg::od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_axi_slave_rd: illegal configuration");
  end
  if (NB != 2) begin : g_check_nb
    $error("od_axi_slave_rd: two banks per TCM");
  end
  if ((ItcmBankBit != 3) || (DtcmBankBit != 2) || (NB * DTCM_W != BEAT_W) || (ITCM_W != BEAT_W))
  begin : g_check_lanes
    $error("od_axi_slave_rd: a beat is one ITCM line or one word of each DTCM bank");
  end
  if ($bits(axi_rsp_o.r.data) != BEAT_W) begin : g_check_data
    $error("od_axi_slave_rd: the AXI data bus must be 64 bits");
  end

  typedef logic [IdW-1:0] id_t;

  // One R beat in flight: its response fields and the lanes whose words it takes
  typedef struct packed {
    id_t           id;
    logic          err;
    logic          last;
    logic          itcm;  // one 64-bit line from lane need (one-hot)
    logic [NB-1:0] need;
  } desc_t;

  // -----------------------------------------------------------------------------------------------
  // AR input: taken while fewer than NOut bursts are between AR and the last R beat
  // -----------------------------------------------------------------------------------------------
  logic ar_ready;
  ax_t  ar_in;
  logic ar_head_valid;
  logic ar_head_ready;
  id_t  ar_head_id;
  ax_t  ar_head;
  logic r_take;
  logic r_last_take;

  assign ar_in.addr  = axi_req_i.ar.addr;
  assign ar_in.len   = axi_req_i.ar.len;
  assign ar_in.size  = axi_req_i.ar.size;
  assign ar_in.burst = axi_req_i.ar.burst;

  od_axi_slave_ax #(
      .Cfg (Cfg),
      .id_t(id_t)
  ) u_ar (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ax_valid_i  (axi_req_i.ar_valid),
      .ax_ready_o  (ar_ready),
      .ax_id_i     (axi_req_i.ar.id),
      .ax_i        (ar_in),
      .head_valid_o(ar_head_valid),
      .head_ready_i(ar_head_ready),
      .head_id_o   (ar_head_id),
      .head_o      (ar_head),
      .burst_done_i(r_last_take)
  );

  // -----------------------------------------------------------------------------------------------
  // Burst generator
  // -----------------------------------------------------------------------------------------------
  logic  beat_valid;
  beat_t beat;
  id_t   beat_id;
  logic  beat_go;

  od_axi_slave_burst #(
      .Cfg (Cfg),
      .id_t(id_t)
  ) u_burst (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ax_valid_i  (ar_head_valid),
      .ax_ready_o  (ar_head_ready),
      .ax_i        (ar_head),
      .ax_id_i     (ar_head_id),
      .beat_valid_o(beat_valid),
      .beat_o      (beat),
      .beat_id_o   (beat_id),
      .beat_adv_i  (beat_go)
  );

  // -----------------------------------------------------------------------------------------------
  // Split of a beat into lane requests
  // -----------------------------------------------------------------------------------------------
  logic     [NB-1:0] need;
  logic     [NB-1:0] req_room;  // lane request FIFO not full (registered)
  logic     [NB-1:0] lane_push;
  rd_word_t [NB-1:0] lane_in;
  logic     [NB-1:0] data_pop;
  logic              desc_room;
  logic              is_itcm;
  desc_t             desc_in;

  assign is_itcm = (beat.tcm == TCM_ITCM);

  always_comb begin
    for (int unsigned b = 0; b < NB; b++) begin
      if (is_itcm) begin
        need[b] = ~beat.err & (beat.addr[ItcmBankBit] == 1'(b));
      end else begin
        need[b] = ~beat.err & (beat.lanes[DTCM_BE_W*b+:DTCM_BE_W] != '0);
      end
    end
  end

  assign beat_go = beat_valid & desc_room & ((need & ~req_room) == '0);

  always_comb begin
    for (int unsigned b = 0; b < NB; b++) begin
      lane_push[b]    = beat_go & need[b];
      lane_in[b].tcm  = beat.tcm;
      lane_in[b].addr = beat.addr & ~tcm_addr_t'(BEAT_BYTES - 1);
      if (!is_itcm) begin
        lane_in[b].addr[DtcmBankBit] = 1'(b);
      end
    end
  end

  assign desc_in.id   = beat_id;
  assign desc_in.err  = beat.err;
  assign desc_in.last = beat.last;
  assign desc_in.itcm = is_itcm;
  assign desc_in.need = need;

  // -----------------------------------------------------------------------------------------------
  // Lane request FIFOs and data buffers
  // -----------------------------------------------------------------------------------------------
  // A returned lane word with its uncorrectable-ECC flag
  typedef struct packed {
    logic       err;
    beat_data_t data;
  } rdata_t;

  logic       [NB-1:0] data_valid;
  logic       [NB-1:0] data_room;
  beat_data_t [NB-1:0] data_head;
  logic       [NB-1:0] data_err;
  rdata_t     [NB-1:0] data_in;
  rdata_t     [NB-1:0] data_out;

  /* verilator lint_off PINCONNECTEMPTY */
  // FIFO fill levels are not needed: room checks use in_ready, the descriptors cover the data
  for (genvar b = 0; b < NB; b++) begin : g_lane
    od_fifo #(
        .Depth      (RD_LANE_DEPTH),
        .T          (rd_word_t),
        .FallThrough(1'b0)
    ) u_req_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (lane_push[b]),
        .in_ready_o (req_room[b]),
        .in_data_i  (lane_in[b]),
        .out_valid_o(lane_valid_o[b]),
        .out_ready_i(lane_pop_i[b]),
        .out_data_o (lane_word_o[b]),
        .count_o    ()
    );

    assign data_in[b].err  = lane_rerr_i[b];
    assign data_in[b].data = lane_rdata_i[b];
    assign data_head[b]    = data_out[b].data;
    assign data_err[b]     = data_out[b].err;

    od_fifo #(
        .Depth      (RD_DEPTH),
        .T          (rdata_t),
        .FallThrough(1'b0)
    ) u_data_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (lane_rvalid_i[b]),
        .in_ready_o (data_room[b]),
        .in_data_i  (data_in[b]),
        .out_valid_o(data_valid[b]),
        .out_ready_i(data_pop[b]),
        .out_data_o (data_out[b]),
        .count_o    ()
    );
  end

  // -----------------------------------------------------------------------------------------------
  // R descriptors and the R channel
  // -----------------------------------------------------------------------------------------------
  logic       desc_valid;
  desc_t      desc;
  logic       r_valid;
  beat_data_t r_data;

  od_fifo #(
      .Depth      (RD_DEPTH),
      .T          (desc_t),
      .FallThrough(1'b0)
  ) u_desc_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (beat_go),
      .in_ready_o (desc_room),
      .in_data_i  (desc_in),
      .out_valid_o(desc_valid),
      .out_ready_i(r_take),
      .out_data_o (desc),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign r_valid     = desc_valid & ((desc.need & ~data_valid) == '0);
  assign r_take      = r_valid & axi_req_i.r_ready;
  assign r_last_take = r_take & desc.last;
  assign data_pop    = {NB{r_take}} & desc.need;

  // Words the beat does not need (and every word of an err beat) read as zero
  beat_data_t [NB-1:0] word;

  always_comb begin
    for (int unsigned b = 0; b < NB; b++) begin
      word[b] = desc.need[b] ? data_head[b] : '0;
    end
    if (desc.itcm) begin
      r_data = word[0] | word[1];
    end else begin
      r_data = {word[1][DTCM_W-1:0], word[0][DTCM_W-1:0]};
    end
  end

  always_comb begin
    axi_rsp_o = '0;
    axi_rsp_o.ar_ready = ar_ready;
    axi_rsp_o.r_valid = r_valid;
    axi_rsp_o.r.id = desc.id;
    axi_rsp_o.r.data = r_data;
    axi_rsp_o.r.resp   = (desc.err || ((desc.need & data_err) != '0)) ?
        2'(od_axi_pkg::RESP_SLVERR) : 2'(od_axi_pkg::RESP_OKAY);
    axi_rsp_o.r.last = desc.last;
  end

  // Not used by a TCM: cache, protection and QoS attributes; lock (an exclusive read is a
  // normal read answered OKAY); the write channels, handled by od_axi_slave_wr; the data
  // buffers' room, which the descriptors guarantee (asserted).
  logic unused_ar;
  assign unused_ar = ^{axi_req_i.ar.lock, axi_req_i.ar.cache, axi_req_i.ar.prot,
                       axi_req_i.ar.qos, axi_req_i.aw, axi_req_i.aw_valid, axi_req_i.w,
                       axi_req_i.w_valid, axi_req_i.b_ready, data_room};

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [NB-1:0] pop_q;  // lane requests granted in the previous cycle

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_q <= '0;
    end else begin
      pop_q <= lane_pop_i;
    end
  end

  // disable iff samples the asynchronous reset for the assertions only
  /* verilator lint_off SYNCASYNCNET */
  for (genvar b = 0; b < NB; b++) begin : g_sva_lane
    // The descriptors guarantee buffer room for every word a bank returns
    a_data_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni) lane_rvalid_i[b] |-> data_room[b])
    else $error("od_axi_slave_rd: lane %0d read data without buffer room", b);

    // Read latency one: data returns exactly in the cycle after each granted request
    a_rvalid_latency :
    assert property (@(posedge clk_i) disable iff (!rst_ni) lane_rvalid_i[b] == pop_q[b])
    else $error("od_axi_slave_rd: lane %0d read data not one cycle after its grant", b);

    a_lane_pop :
    assert property (@(posedge clk_i) disable iff (!rst_ni) lane_pop_i[b] |-> lane_valid_o[b])
    else $error("od_axi_slave_rd: grant of an empty lane %0d", b);
  end

  // An ITCM beat takes exactly one lane; an err beat none
  a_desc_need :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    beat_go |-> (desc_in.err ? (need == '0) : (is_itcm ? $onehot(
      need
  ) : (need != '0))))
  else $error("od_axi_slave_rd: beat needs the wrong lanes");

  // R is held, unchanged, until taken
  a_r_hold :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    axi_rsp_o.r_valid && !axi_req_i.r_ready |=> axi_rsp_o.r_valid && $stable(
      axi_rsp_o.r
  ))
  else $error("od_axi_slave_rd: R withdrawn or changed before it was taken");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
