// od_axi_slave_wr: write path of the AXI4 slave (AW, W and B channels).
// Function: AW requests enter a queue (od_axi_slave_ax), W beats their own FIFO (W may run ahead of
// AW). The burst generator walks the oldest AW request; each W beat is split into bank-lane words
// (DTCM: the low word to lane 0, the high word to lane 1; ITCM: the line to lane addr[3]) with byte
// enables = WSTRB AND the beat's byte lanes; a word without enables is not queued. A beat moves
// when every lane it needs has room, so both halves of a DTCM beat enter their lanes together and
// the lanes then drain independently, each into whichever cycle its bank is free. An err burst
// consumes its W beats and queues nothing. When the last beat moves, a B entry records the words
// still queued per lane; every grant of a lane counts it down, and B is sent when both counts are
// zero: all words of the burst and of every older burst have been granted (a write is complete at
// its grant). B responses are in AW order. ECC: a partial word counts down one cycle after its
// grant, with the bank's merge result (lane_err_i); a dropped word makes its burst's B SLVERR
// (each lane word carries its burst's B entry index).
// Handshakes: AXI4 valid/ready; aw_ready, w_ready and b_valid come from registers. Lane words
// are presented from the lane FIFO heads and leave on lane_pop_i (their bank's grant).
// Latency: an AW and its first W beat entering in cycle t queue their words at t+2 at the
// earliest; B follows the grant of the burst's last word by at least one cycle.
module od_axi_slave_wr
  import od_tcm_pkg::*;
  import od_axi_slave_pkg::*;
#(
    parameter  od_pkg::od_cfg_t Cfg       = od_pkg::OD_CFG_NPU_CONTROL,
    parameter  type             axi_req_t = od_axi_pkg::slv_req_t,
    parameter  type             axi_rsp_t = od_axi_pkg::slv_rsp_t,
    localparam int unsigned     NB        = od_tcm_pkg::TCM_NUM_BANKS
) (
    // Clock and reset
    input  logic              clk_i,         // clock
    input  logic              rst_ni,        // asynchronous reset, active low
    // AXI4 slave: AW, W and b_ready are read
    input  axi_req_t          axi_req_i,     // request channels
    output axi_rsp_t          axi_rsp_o,     // aw_ready, w_ready and B (the rest zero)
    // Bank-lane write words
    output logic     [NB-1:0] lane_valid_o,  // lane b holds a word
    output wr_word_t [NB-1:0] lane_word_o,   // the oldest word of lane b
    input  logic     [NB-1:0] lane_pop_i,    // that word was granted by its bank
    input  logic     [NB-1:0] lane_err_i     // the partial word granted last cycle was dropped
);

  // -----------------------------------------------------------------------------------------------
  // Geometry and parameter checks
  // -----------------------------------------------------------------------------------------------
  localparam int unsigned IdW = $bits(axi_req_i.aw.id);
  localparam int unsigned NOut = Cfg.axis_outstanding;
  localparam int unsigned OutW = $clog2(NOut + 1);
  localparam int unsigned LaneCntW = $clog2(WR_LANE_DEPTH + 1);
  localparam int unsigned BPtrW = (NOut > 1) ? $clog2(NOut) : 1;

  if (BPtrW > B_TAG_W) begin : g_check_tag
    $error("od_axi_slave_wr: more outstanding bursts than the lane word tag holds");
  end

  // Bank-select bits of the bank-word offsets (doc/tcm.rst)
  localparam int unsigned ItcmBankBit = tcm_bank_bit(TCM_ITCM);
  localparam int unsigned DtcmBankBit = tcm_bank_bit(TCM_XDTCM);

  if (!od_pkg::od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_axi_slave_wr: illegal configuration");
  end
  if (NB != 2) begin : g_check_nb
    $error("od_axi_slave_wr: two banks per TCM");
  end
  if ((ItcmBankBit != 3) || (DtcmBankBit != 2) || (NB * DTCM_W != BEAT_W) || (ITCM_W != BEAT_W))
  begin : g_check_lanes
    $error("od_axi_slave_wr: a beat is one ITCM line or one word of each DTCM bank");
  end
  if ($bits(axi_req_i.w.data) != BEAT_W) begin : g_check_data
    $error("od_axi_slave_wr: the AXI data bus must be 64 bits");
  end

  typedef logic [IdW-1:0] id_t;
  typedef logic [LaneCntW-1:0] lane_cnt_t;
  typedef logic [BPtrW-1:0] bptr_t;
  typedef logic [OutW-1:0] out_cnt_t;

  typedef struct packed {
    beat_data_t data;
    beat_strb_t strb;
    logic       last;
  } w_entry_t;

  // A write burst whose last beat has been split: its response and the words still queued
  // ahead of and including its own, per lane
  typedef struct packed {
    id_t                id;
    logic               err;
    lane_cnt_t [NB-1:0] pend;
  } b_entry_t;

  // -----------------------------------------------------------------------------------------------
  // AW input: taken while fewer than NOut bursts are between AW and B
  // -----------------------------------------------------------------------------------------------
  logic aw_ready;
  ax_t  aw_in;
  logic aw_head_valid;
  logic aw_head_ready;
  id_t  aw_head_id;
  ax_t  aw_head;
  logic b_take;

  assign aw_in.addr  = axi_req_i.aw.addr;
  assign aw_in.len   = axi_req_i.aw.len;
  assign aw_in.size  = axi_req_i.aw.size;
  assign aw_in.burst = axi_req_i.aw.burst;

  od_axi_slave_ax #(
      .Cfg (Cfg),
      .id_t(id_t)
  ) u_aw (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ax_valid_i  (axi_req_i.aw_valid),
      .ax_ready_o  (aw_ready),
      .ax_id_i     (axi_req_i.aw.id),
      .ax_i        (aw_in),
      .head_valid_o(aw_head_valid),
      .head_ready_i(aw_head_ready),
      .head_id_o   (aw_head_id),
      .head_o      (aw_head),
      .burst_done_i(b_take)
  );

  // -----------------------------------------------------------------------------------------------
  // W input
  // -----------------------------------------------------------------------------------------------
  logic     w_fifo_ready;
  w_entry_t w_in;
  logic     w_head_valid;
  logic     w_pop;
  w_entry_t w_head;

  assign w_in.data = axi_req_i.w.data;
  assign w_in.strb = axi_req_i.w.strb;
  assign w_in.last = axi_req_i.w.last;

  /* verilator lint_off PINCONNECTEMPTY */
  // The FIFO fill level is not needed: the room check uses in_ready
  od_fifo #(
      .Depth      (W_DEPTH),
      .T          (w_entry_t),
      .FallThrough(1'b0)
  ) u_w_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (axi_req_i.w_valid),
      .in_ready_o (w_fifo_ready),
      .in_data_i  (w_in),
      .out_valid_o(w_head_valid),
      .out_ready_i(w_pop),
      .out_data_o (w_head),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // -----------------------------------------------------------------------------------------------
  // Burst generator
  // -----------------------------------------------------------------------------------------------
  logic  beat_valid;
  beat_t beat;
  id_t   beat_id;
  logic  beat_go;  // the beat and its W data move into the lanes this cycle

  od_axi_slave_burst #(
      .Cfg (Cfg),
      .id_t(id_t)
  ) u_burst (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ax_valid_i  (aw_head_valid),
      .ax_ready_o  (aw_head_ready),
      .ax_i        (aw_head),
      .ax_id_i     (aw_head_id),
      .beat_valid_o(beat_valid),
      .beat_o      (beat),
      .beat_id_o   (beat_id),
      .beat_adv_i  (beat_go)
  );

  // -----------------------------------------------------------------------------------------------
  // Split of a beat into lane words
  // -----------------------------------------------------------------------------------------------
  bptr_t               b_tail_q;  // B entry of the burst being split (next to be pushed)
  beat_strb_t          be;  // enabled bytes: strobes inside the beat's byte lanes
  logic       [NB-1:0] need;  // lane b receives a word
  logic       [NB-1:0] lane_room;  // lane b can take a word (registered)
  logic       [NB-1:0] lane_push;
  wr_word_t   [NB-1:0] lane_in;
  logic                is_itcm;

  assign be      = w_head.strb & beat.lanes;
  assign is_itcm = (beat.tcm == TCM_ITCM);

  always_comb begin
    for (int unsigned b = 0; b < NB; b++) begin
      if (is_itcm) begin
        need[b] = ~beat.err & (beat.addr[ItcmBankBit] == 1'(b)) & (be != '0);
      end else begin
        need[b] = ~beat.err & (be[DTCM_BE_W*b+:DTCM_BE_W] != '0);
      end
    end
  end

  // A beat moves when its W data is there and every lane it needs has room
  assign beat_go = beat_valid & w_head_valid & ((need & ~lane_room) == '0);
  assign w_pop   = beat_go;

  always_comb begin
    for (int unsigned b = 0; b < NB; b++) begin
      lane_push[b]    = beat_go & need[b];
      lane_in[b]      = '0;
      lane_in[b].tcm  = beat.tcm;
      lane_in[b].addr = beat.addr & ~tcm_addr_t'(BEAT_BYTES - 1);
      lane_in[b].tag  = B_TAG_W'(b_tail_q);
      if (is_itcm) begin
        lane_in[b].be   = be;
        lane_in[b].data = w_head.data;
      end else begin
        // DTCM: the word of bank b, in the low half of the lane word
        lane_in[b].addr[DtcmBankBit] = 1'(b);
        lane_in[b].be                = beat_strb_t'(be[DTCM_BE_W*b+:DTCM_BE_W]);
        lane_in[b].data              = beat_data_t'(w_head.data[DTCM_W*b+:DTCM_W]);
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Lane FIFOs: the head is the bank request, held until granted
  // -----------------------------------------------------------------------------------------------
  logic [NB-1:0][LaneCntW-1:0] lane_cnt;

  for (genvar b = 0; b < NB; b++) begin : g_lane
    od_fifo #(
        .Depth      (WR_LANE_DEPTH),
        .T          (wr_word_t),
        .FallThrough(1'b0)
    ) u_lane_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (lane_push[b]),
        .in_ready_o (lane_room[b]),
        .in_data_i  (lane_in[b]),
        .out_valid_o(lane_valid_o[b]),
        .out_ready_i(lane_pop_i[b]),
        .out_data_o (lane_word_o[b]),
        .count_o    (lane_cnt[b])
    );
  end

  // -----------------------------------------------------------------------------------------------
  // B entries: one per burst whose last beat has moved, in AW order
  // -----------------------------------------------------------------------------------------------
  b_entry_t [NOut-1:0] b_q;  // entries, written with an enable, counts updated every cycle
  b_entry_t [NOut-1:0] b_d;
  bptr_t               b_head_q;
  bptr_t               b_head_d;
  bptr_t               b_tail_d;
  out_cnt_t            b_cnt_q;  // entries held
  out_cnt_t            b_cnt_d;
  logic                b_push;
  b_entry_t            b_new;
  logic                b_valid;
  b_entry_t            b_head;

  function automatic bptr_t bptr_inc(bptr_t p);
    return (p == bptr_t'(NOut - 1)) ? '0 : p + bptr_t'(1);
  endfunction

  assign b_push = beat_go & beat.last;

  // Partial words count down in the cycle after their grant, when the bank's merge tells whether
  // the word was written (doc/tcm.rst, ECC); full words at their grant. A lane can count down two
  // words in one cycle (last cycle's partial word, this cycle's full word): an entry waiting for
  // k words loses min(k, 2), the oldest words of the lane. An entry pushed in the cycle of the
  // partial word's grant did not count it (it counts the words left in the lanes).
  logic      [  NB-1:0] pop_part;  // the popped word is a partial write
  logic      [  NB-1:0] part_q;  // a partial word was popped last cycle
  bptr_t     [  NB-1:0] part_tag_q;  // ... its burst's B entry
  lane_cnt_t [  NB-1:0] n_now;  // words lane b counts down now for their grant this cycle
  logic                 push_q;  // an entry was pushed last cycle
  bptr_t                push_idx_q;  // ... this one
  logic      [NOut-1:0] werr_q;  // a word of the burst of entry e was dropped
  logic      [NOut-1:0] werr_d;
  logic      [NOut-1:0] part_wait;  // entry e waits for a partial word's merge result

  // A DTCM word's enables are bits [3:0] of be (the rest are 0)
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic is_part_word(od_tcm_e tcm, beat_strb_t wbe);
    return (tcm == TCM_ITCM) ? (wbe != '1) : (wbe[DTCM_BE_W-1:0] != '1);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int unsigned b = 0; b < NB; b++) begin
      pop_part[b] = lane_pop_i[b] & is_part_word(lane_word_o[b].tcm, lane_word_o[b].be);
      n_now[b]    = (lane_pop_i[b] && !pop_part[b]) ? lane_cnt_t'(1) : '0;
    end
  end

  // Entries waiting for a merge result (registered state only: B valid depends on it)
  always_comb begin
    part_wait = '0;
    for (int unsigned e = 0; e < NOut; e++) begin
      for (int unsigned b = 0; b < NB; b++) begin
        if (part_q[b] && (part_tag_q[b] == bptr_t'(e))) begin
          part_wait[e] = 1'b1;
        end
      end
    end
  end

  // A dropped word marks its entry; the mark is cleared when the entry's B is taken
  always_comb begin
    werr_d = werr_q;
    for (int unsigned e = 0; e < NOut; e++) begin
      if (b_take && (bptr_t'(e) == b_head_q)) begin
        werr_d[e] = 1'b0;
      end
      for (int unsigned b = 0; b < NB; b++) begin
        if (part_q[b] && (part_tag_q[b] == bptr_t'(e)) && lane_err_i[b]) begin
          werr_d[e] = 1'b1;
        end
      end
    end
  end

  // The new entry waits for every word queued after this cycle's push and pop in each lane.
  always_comb begin
    b_new.id  = beat_id;
    b_new.err = beat.err;
    for (int unsigned b = 0; b < NB; b++) begin
      b_new.pend[b] = lane_cnt[b] + lane_cnt_t'(lane_push[b]) - lane_cnt_t'(lane_pop_i[b]);
    end
  end

  // Every grant of a lane counts down each waiting entry of that lane (a granted word is the
  // oldest of its lane, so it is one of the words every entry with a nonzero count waits for).
  always_comb begin
    lane_cnt_t n_dec;  // words entry e loses in lane b this cycle
    for (int unsigned e = 0; e < NOut; e++) begin
      b_d[e] = b_q[e];
      for (int unsigned b = 0; b < NB; b++) begin
        n_dec = n_now[b];
        if (part_q[b] && !(push_q && (push_idx_q == bptr_t'(e)))) begin
          n_dec = n_dec + lane_cnt_t'(1);
        end
        if (b_q[e].pend[b] > n_dec) begin
          b_d[e].pend[b] = b_q[e].pend[b] - n_dec;
        end else begin
          b_d[e].pend[b] = '0;
        end
      end
      if (b_push && (bptr_t'(e) == b_tail_q)) begin
        b_d[e] = b_new;
      end
    end
  end

  assign b_head   = b_q[b_head_q];
  assign b_valid  = (b_cnt_q != '0) && (b_head.pend == '0) && !part_wait[b_head_q];
  assign b_take   = b_valid & axi_req_i.b_ready;

  assign b_head_d = b_take ? bptr_inc(b_head_q) : b_head_q;
  assign b_tail_d = b_push ? bptr_inc(b_tail_q) : b_tail_q;

  always_comb begin
    b_cnt_d = b_cnt_q;
    if (b_push && !b_take) begin
      b_cnt_d = b_cnt_q + out_cnt_t'(1);
    end else if (b_take && !b_push) begin
      b_cnt_d = b_cnt_q - out_cnt_t'(1);
    end
  end

  // -----------------------------------------------------------------------------------------------
  // AXI responses
  // -----------------------------------------------------------------------------------------------
  always_comb begin
    axi_rsp_o = '0;
    axi_rsp_o.aw_ready = aw_ready;
    axi_rsp_o.w_ready = w_fifo_ready;
    axi_rsp_o.b_valid = b_valid;
    axi_rsp_o.b.id = b_head.id;
    axi_rsp_o.b.resp   = (b_head.err || werr_q[b_head_q]) ? 2'(od_axi_pkg::RESP_SLVERR) :
        2'(od_axi_pkg::RESP_OKAY);
  end

  // Not used by a TCM: cache, protection and QoS attributes; lock (an exclusive write is done
  // as a normal write and answered OKAY); the read channels, handled by od_axi_slave_rd.
  logic unused_aw;
  assign unused_aw = ^{axi_req_i.aw.lock, axi_req_i.aw.cache, axi_req_i.aw.prot,
                       axi_req_i.aw.qos, axi_req_i.ar, axi_req_i.ar_valid, axi_req_i.r_ready,
                       w_head.last};

  // -----------------------------------------------------------------------------------------------
  // Registers
  // -----------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_head_q <= '0;
      b_tail_q <= '0;
      b_cnt_q  <= '0;
      part_q   <= '0;
      werr_q   <= '0;
      push_q   <= 1'b0;
    end else begin
      b_head_q <= b_head_d;
      b_tail_q <= b_tail_d;
      b_cnt_q  <= b_cnt_d;
      part_q   <= pop_part;
      werr_q   <= werr_d;
      push_q   <= b_push;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_push) begin
      push_idx_q <= b_tail_q;
    end
    for (int unsigned b = 0; b < NB; b++) begin
      if (pop_part[b]) begin
        part_tag_q[b] <= bptr_t'(lane_word_o[b].tag);
      end
    end
  end

  // Entries are written when one is pushed or a lane is granted (the pending counts); entries
  // outside the occupied range are don't-care and never read as a response.
  logic b_upd;

  assign b_upd = b_push | (|lane_pop_i) | (|part_q);

  always_ff @(posedge clk_i) begin
    if (b_upd) begin
      b_q <= b_d;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only
  /* verilator lint_off SYNCASYNCNET */
  // Every burst between its last beat and B is also counted as outstanding
  a_b_cnt :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_cnt_q <= u_aw.out_q)
  else $error("od_axi_slave_wr: B entries exceed the outstanding bursts");

  a_b_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_push |-> b_cnt_q != out_cnt_t'(NOut))
  else $error("od_axi_slave_wr: B entry pushed into a full buffer");

  a_lane_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (lane_pop_i & ~lane_valid_o) == '0)
  else $error("od_axi_slave_wr: grant of an empty lane");

  // AXI4: WLAST marks the beat the AW length makes last
  a_wlast :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_go |-> (w_head.last == beat.last))
  else $error("od_axi_slave_wr: WLAST does not match the burst length");

  // B is held, unchanged, until taken
  a_b_hold :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    axi_rsp_o.b_valid && !axi_req_i.b_ready |=> axi_rsp_o.b_valid && $stable(
      axi_rsp_o.b
  ))
  else $error("od_axi_slave_wr: B withdrawn or changed before it was taken");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
