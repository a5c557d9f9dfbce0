// od_trace_ev: event former and event queue of the instruction trace encoder (doc/trace.rst,
// Events and ordering, Filters, Overflow, Stall mode, Timestamps).
// Function: decides for each retire cycle whether it is traced (enable, privilege and address
// filters, the whole cycle at once), keeps the branch map, the tracing state, the sync counter
// and the pending loop-context and resume flags, and forms one event per cycle that has packets:
// BMAP, OVF, TS, INT, SYNC, RESUME, LCTX x2 and the control-transfer packet (ITGT, EXC, RET,
// CHAIN, HALT or OFF). The event enters a 16-entry queue (od_fifo); an event that finds it full is
// dropped and counted, dropping goes on until the queue is half empty, and the next traced cycle
// carries OVF and SYNC. In stall mode hold_o (a register) is set while the queue holds
// EVQ_HOLD or more events. The timestamp counter with its prescaler is here.
// Latency: an event is in the queue one cycle after its records are on rec_i.
// Handshakes: ev_o/ev_valid_o/ev_ready_i is the queue's valid/ready output.
module od_trace_ev
  import od_pkg::*;
  import od_trace_pkg::*;
(
    input  logic                            clk_i,           // core clock
    input  logic                            rst_ni,          // asynchronous reset
    // Control
    // The sink fields and the filter addresses are used by od_trace_sink and od_trace_in.
    /* verilator lint_off UNUSEDSIGNAL */
    input  od_trace_ctrl_t                  ctrl_i,          // TRCTRL and its companions
    /* verilator lint_on UNUSEDSIGNAL */
    // From od_trace_in
    input  od_trace_rec_t  [  NUM_SLOT-1:0] rec_i,           // classified records
    input  logic                            halted_i,        // core halted
    input  logic                            priv_m_i,        // machine mode, before
    input  logic                            priv_after_m_i,  // machine mode, after
    input  od_trace_lp_t   [NUM_HWLOOP-1:0] lp_i,            // loop registers, before
    // Event queue output (to od_trace_ser)
    output logic                            ev_valid_o,      // an event is queued
    input  logic                            ev_ready_i,      // the serializer takes it
    output od_trace_ev_t                    ev_o,            // oldest event
    output od_trace_lp_t   [NUM_HWLOOP-1:0] ev_lp_o,         // its loop context
    // Status
    output logic           [ EVQ_CNT_W-1:0] level_o,         // queued events
    output logic                            busy_o,          // an event is queued or formed
    output logic                            hold_o,          // stall mode: hold issue
    output logic           [           3:0] lost_n_o,        // packets dropped this cycle
    output logic           [      TS_W-1:0] ts_o             // timestamp counter
);

  // ---------------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------------
  logic                   en_q;  // TRCTRL.EN of the last cycle (edge)
  logic                   halted_q;  // halted_i of the last cycle (edge)
  logic                   on_q;  // the last retire cycle was traced and no OFF has followed
  logic                   trig_q;  // trigger filter: between a start and a stop record
  word_t                  last_npc_q;  // next_pc of the youngest record of the last retire cycle
  logic  [ MAP_CNT_W-1:0] map_cnt_q;
  logic  [  MAP_BITS-1:0] map_bits_q;
  logic                   lctx_pend_q;  // a loop-writing instruction or MRET retired
  logic                   res_pend_q;  // HALT was formed; RESUME at the next traced cycle
  logic                   ovf_pend_q;  // events were dropped; OVF and SYNC at the next
  logic                   dropping_q;  // dropping until the queue has room again
  logic  [ OVF_CNT_W-1:0] ovf_cnt_q;  // packets lost since the last OVF
  logic  [SYNC_CNT_W-1:0] sync_cnt_q;  // packets since the last SYNC
  logic                   hold_q;
  logic  [      TS_W-1:0] ts_q;
  logic  [          15:0] pre_q;

  // ---------------------------------------------------------------------------------------------
  // Filters: the cycle is traced when one of its records passes
  // ---------------------------------------------------------------------------------------------
  logic                   any_rec;
  logic                   priv_ok;
  logic  [  NUM_SLOT-1:0] addr_ok;
  logic                   trig_mid;  // trigger state after the older record
  logic                   trig_d;
  logic                   traced;

  assign any_rec = rec_i[0].valid;
  assign priv_ok = priv_m_i ? ctrl_i.priv_m : ctrl_i.priv_u;

  always_comb begin : p_filter
    logic t0;
    logic t1;
    t0       = rec_i[0].eq_start | trig_q;
    trig_mid = t0 & ~rec_i[0].eq_stop;
    t1       = rec_i[1].eq_start | trig_mid;
    trig_d   = trig_q;
    if (rec_i[1].valid) begin
      trig_d = t1 & ~rec_i[1].eq_stop;
    end else if (rec_i[0].valid) begin
      trig_d = trig_mid;
    end
    unique case (ctrl_i.filt)
      FILT_RANGE: begin
        addr_ok[0] = rec_i[0].in_range;
        addr_ok[1] = rec_i[1].in_range;
      end
      FILT_TRIGGER: begin
        addr_ok[0] = t0;
        addr_ok[1] = t1;
      end
      default: begin
        addr_ok = '1;
      end
    endcase
  end

  assign traced = ctrl_i.en && any_rec && priv_ok &&
      ((rec_i[0].valid && addr_ok[0]) || (rec_i[1].valid && addr_ok[1]));

  // ---------------------------------------------------------------------------------------------
  // Control-transfer record of the cycle (branches, jumps, system and MRET are slot-0 only: at
  // most one record has one) and the outcome bit
  // ---------------------------------------------------------------------------------------------
  logic          [NUM_SLOT-1:0] has_cf;
  logic          [NUM_SLOT-1:0] has_bit;
  // The control-transfer record: its class bits are read through has_cf
  /* verilator lint_off UNUSEDSIGNAL */
  od_trace_rec_t                cf_rec;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         bit_v;
  logic                         bit_val;
  logic                         bit_mid;  // the bit goes in BMAP2
  logic                         bit_map;  // the bit joins the map

  for (genvar s = 0; s < NUM_SLOT; s++) begin : g_cf
    assign has_cf[s]  = rec_i[s].valid && (rec_i[s].trap || rec_i[s].ind || rec_i[s].mret);
    assign has_bit[s] = rec_i[s].valid && rec_i[s].br;
  end

  assign cf_rec  = has_cf[0] ? rec_i[0] : rec_i[1];
  assign bit_v   = traced && (has_bit != '0);
  // A branch in the older record and a trapping younger one (an instruction access fault, for
  // example): the bit goes in a one-bit map just before the younger record's packet
  assign bit_mid = traced && has_bit[0] && has_cf[1];
  assign bit_map = bit_v && !bit_mid;
  assign bit_val = has_bit[0] ? rec_i[0].taken : rec_i[1].taken;

  // ---------------------------------------------------------------------------------------------
  // Packet slots of the event
  // ---------------------------------------------------------------------------------------------
  logic                         off_v;
  logic                         halt_v;
  logic                         sync_v;
  logic                         int_v;
  logic                         res_v;
  logic                         lctx_v;
  logic                         cf_v;
  logic                         timed;
  logic                         ts_v;
  logic                         ovf_v;
  logic                         other_v;
  logic                         flush_front;
  logic         [MAP_CNT_W-1:0] base_cnt;
  logic         [ MAP_BITS-1:0] base_bits;
  logic         [MAP_CNT_W-1:0] new_cnt;
  logic         [ MAP_BITS-1:0] new_bits;
  logic                         map_full;
  logic                         bmap_v;
  od_trace_cf_e                 cf_kind;
  logic                         sync_due;

  assign off_v    = on_q && (!ctrl_i.en || (any_rec && !traced));
  assign halt_v   = on_q && !off_v && halted_i && !halted_q;
  assign sync_due = (ctrl_i.sync_period != '0) && (sync_cnt_q >= SYNC_CNT_W'(ctrl_i.sync_period));
  assign sync_v   = traced && (!on_q || sync_due || ovf_pend_q);
  assign ovf_v    = traced && ovf_pend_q;
  assign int_v    = traced && rec_i[0].intr;
  assign res_v    = traced && !sync_v && res_pend_q;
  assign lctx_v   = traced && (sync_v || int_v || res_v || lctx_pend_q);

  always_comb begin : p_cf_kind
    cf_v    = 1'b0;
    cf_kind = TCF_ITGT;
    if (off_v) begin
      cf_v    = 1'b1;
      cf_kind = TCF_OFF;
    end else if (halt_v) begin
      cf_v    = 1'b1;
      cf_kind = TCF_HALT;
    end else if (traced && (has_cf != '0)) begin
      cf_v = 1'b1;
      if (cf_rec.trap) begin
        cf_kind = TCF_EXC;
      end else if (cf_rec.mret && cf_rec.chain) begin
        cf_kind = TCF_CHAIN;
      end else if (cf_rec.mret) begin
        cf_kind = TCF_RET;
      end else begin
        cf_kind = TCF_ITGT;
      end
    end
  end

  assign timed       = int_v || res_v || (cf_v && (cf_kind != TCF_ITGT) && (cf_kind != TCF_OFF));
  assign ts_v        = ctrl_i.ts_en && !sync_v && timed;
  assign other_v     = ovf_v || ts_v || int_v || sync_v || res_v || lctx_v || cf_v;

  // Branch map: older bits are flushed before any other packet; the cycle's bit follows them
  assign flush_front = other_v && (map_cnt_q != '0);
  assign base_cnt    = flush_front ? '0 : map_cnt_q;
  assign base_bits   = flush_front ? '0 : map_bits_q;
  assign new_cnt     = base_cnt + MAP_CNT_W'(bit_map);
  assign new_bits    = base_bits | (MAP_BITS'(bit_map && bit_val) << base_cnt[MAP_CNT_W-2:0]);
  assign map_full    = (new_cnt == MAP_CNT_W'(MAP_BITS));
  assign bmap_v      = flush_front || map_full;

  od_trace_ev_t ev;
  logic         ev_v;

  always_comb begin : p_event
    ev                  = '0;
    ev.slot[SLOT_BMAP]  = bmap_v;
    ev.slot[SLOT_OVF]   = ovf_v;
    ev.slot[SLOT_TS]    = ts_v;
    ev.slot[SLOT_INT]   = int_v;
    ev.slot[SLOT_SYNC]  = sync_v;
    ev.slot[SLOT_RES]   = res_v;
    ev.slot[SLOT_LCTX0] = lctx_v;
    ev.slot[SLOT_LCTX1] = lctx_v;
    ev.slot[SLOT_BMAP2] = bit_mid;
    ev.slot[SLOT_CF]    = cf_v;
    ev.map2_bit         = rec_i[0].taken;
    ev.map_cnt          = flush_front ? map_cnt_q : new_cnt;
    ev.map_bits         = flush_front ? map_bits_q : new_bits;
    ev.lost             = ovf_cnt_q;
    ev.ts               = ts_q;
    ev.ts_en            = ctrl_i.ts_en;
    ev.priv_m           = priv_m_i;
    ev.pc               = rec_i[0].pc;
    ev.int_epc          = last_npc_q;
    ev.int_id           = rec_i[0].id;
    ev.int_ovf          = rec_i[0].intr_ovf;
    ev.cf               = cf_kind;
    ev.cf_a1            = cf_rec.next_pc;
    ev.cf_a2            = cf_rec.next_pc;
    ev.cf_code          = cf_rec.chain ? cf_rec.id : {1'b0, cf_rec.cause};
    ev.cf_priv_m        = priv_after_m_i;
    if ((cf_kind == TCF_OFF) || (cf_kind == TCF_HALT)) begin
      ev.cf_a1 = last_npc_q;
    end else if (cf_kind == TCF_EXC) begin
      ev.cf_a1 = cf_rec.pc;
    end
  end

  assign ev_v = ev.slot != '0;

  // ---------------------------------------------------------------------------------------------
  // Event queue and drops
  // ---------------------------------------------------------------------------------------------
  logic                 q_ready;
  logic [EVQ_CNT_W-1:0] q_count;
  logic                 drop;
  logic                 push;
  logic [NUM_SLOTS-1:0] npkt_mask;
  logic [          3:0] npkt;

  assign drop = ev_v && (dropping_q || !q_ready);
  assign push = ev_v && !drop;
  // Packets a dropped event costs the trace: not the OVF, SYNC and LCTX that the drop itself causes
  assign npkt_mask = ovf_pend_q ? (ev.slot & ~NUM_SLOTS'((1 << SLOT_OVF) | (1 << SLOT_SYNC) |
                                                         (1 << SLOT_LCTX0) | (1 << SLOT_LCTX1)))
                                : ev.slot;

  always_comb begin : p_npkt
    npkt = '0;
    for (int i = 0; i < NUM_SLOTS; i++) begin
      npkt = npkt + 4'(npkt_mask[i]);
    end
  end

  od_fifo #(
      .Depth      (EVQ_DEPTH),
      .T          (od_trace_ev_t),
      .FallThrough(1'b0)
  ) u_evq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (push),
      .in_ready_o (q_ready),
      .in_data_i  (ev),
      .out_valid_o(ev_valid_o),
      .out_ready_i(ev_ready_i),
      .out_data_o (ev_o),
      .count_o    (q_count)
  );

  // The loop context of each event, in a queue of its own pushed and popped with u_evq (two
  // arrays below the flow's memory limit instead of one above it)
  // Valid and ready of u_lpq equal u_evq's (asserted below)
  /* verilator lint_off UNUSEDSIGNAL */
  logic lpq_ready;
  logic lpq_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off PINCONNECTEMPTY */
  od_fifo #(
      .Depth      (EVQ_DEPTH),
      .T          (od_trace_lp_t[NUM_HWLOOP-1:0]),
      .FallThrough(1'b0)
  ) u_lpq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (push),
      .in_ready_o (lpq_ready),
      .in_data_i  (lp_i),
      .out_valid_o(lpq_valid),
      .out_ready_i(ev_ready_i),
      .out_data_o (ev_lp_o),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign level_o  = q_count;
  // The event formed in this cycle counts: in the cycle EN falls it is the OFF with the last
  // outcome bits, which reaches the queue only at the end of the cycle
  assign busy_o   = ev_valid_o || push;
  assign hold_o   = hold_q;
  assign lost_n_o = drop ? npkt : '0;
  assign ts_o     = ts_q;

  // ---------------------------------------------------------------------------------------------
  // Next state: tracing, filter trigger, last next PC
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_trace_q
    if (!rst_ni) begin
      en_q     <= 1'b0;
      halted_q <= 1'b0;
      on_q     <= 1'b0;
      trig_q   <= 1'b0;
    end else begin
      en_q     <= ctrl_i.en;
      halted_q <= halted_i;
      if (!ctrl_i.en) begin
        on_q <= 1'b0;
      end else if (any_rec) begin
        on_q <= traced;
      end
      if (!ctrl_i.en) begin
        trig_q <= 1'b0;
      end else begin
        trig_q <= trig_d;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_npc_q
    if (!rst_ni) begin
      last_npc_q <= '0;
    end else if (any_rec) begin
      last_npc_q <= rec_i[1].valid ? rec_i[1].next_pc : rec_i[0].next_pc;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Next state: branch map (cleared by a drop and while dropping: those bits are lost)
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_map_q
    if (!rst_ni) begin
      map_cnt_q  <= '0;
      map_bits_q <= '0;
    end else if (drop || dropping_q || !ctrl_i.en) begin
      map_cnt_q  <= '0;
      map_bits_q <= '0;
    end else if (map_full) begin
      map_cnt_q  <= '0;
      map_bits_q <= '0;
    end else begin
      map_cnt_q  <= new_cnt;
      map_bits_q <= new_bits;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Next state: pending loop context and resume
  // ---------------------------------------------------------------------------------------------
  logic lpw_cycle;

  assign lpw_cycle = traced && ((rec_i[0].valid && (rec_i[0].lpw || rec_i[0].mret)) ||
                                (rec_i[1].valid && (rec_i[1].lpw || rec_i[1].mret)));

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_pend_q
    if (!rst_ni) begin
      lctx_pend_q <= 1'b0;
      res_pend_q  <= 1'b0;
    end else begin
      lctx_pend_q <= lpw_cycle || (lctx_pend_q && !lctx_v && ctrl_i.en);
      if (halt_v) begin
        res_pend_q <= 1'b1;
      end else if (traced || !ctrl_i.en) begin
        res_pend_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Next state: drops and overflow count
  // ---------------------------------------------------------------------------------------------
  logic [OVF_CNT_W:0] ovf_sum;

  assign ovf_sum = {1'b0, ovf_cnt_q} + (OVF_CNT_W + 1)'(npkt);

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_drop_q
    if (!rst_ni) begin
      dropping_q <= 1'b0;
      ovf_pend_q <= 1'b0;
      ovf_cnt_q  <= '0;
    end else begin
      if (dropping_q) begin
        dropping_q <= (q_count > EVQ_CNT_W'(EVQ_RESUME));
      end else begin
        dropping_q <= drop;
      end
      if (drop) begin
        ovf_pend_q <= 1'b1;
        ovf_cnt_q  <= ovf_sum[OVF_CNT_W] ? '1 : ovf_sum[OVF_CNT_W-1:0];
      end else if (push && ovf_v) begin
        ovf_pend_q <= 1'b0;
        ovf_cnt_q  <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Next state: sync counter, stall hold
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_sync_q
    if (!rst_ni) begin
      sync_cnt_q <= '0;
      hold_q     <= 1'b0;
    end else begin
      if (push && sync_v) begin
        sync_cnt_q <= '0;
      end else if (push && !sync_due) begin
        sync_cnt_q <= sync_cnt_q + SYNC_CNT_W'(npkt);
      end
      hold_q <= ctrl_i.stall && ctrl_i.en && (q_count >= EVQ_CNT_W'(EVQ_HOLD));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Next state: timestamp counter (prescaled; cleared when the trace is enabled)
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ts_q
    if (!rst_ni) begin
      ts_q  <= '0;
      pre_q <= '0;
    end else if (ctrl_i.en && !en_q) begin
      ts_q  <= '0;
      pre_q <= '0;
    end else if (ctrl_i.ts_en) begin
      if (pre_q >= ctrl_i.ts_pre) begin
        pre_q <= '0;
        ts_q  <= ts_q + 1'b1;
      end else begin
        pre_q <= pre_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Cycles the stall mode has been on (saturating at 16): the queue has settled after that
  logic [4:0] stall_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_stall_age_q
    if (!rst_ni) begin
      stall_age_q <= '0;
    end else if (!(ctrl_i.stall && ctrl_i.en)) begin
      stall_age_q <= '0;
    end else if (stall_age_q != 5'd16) begin
      stall_age_q <= stall_age_q + 1'b1;
    end
  end

  // disable iff samples the asynchronous reset for the assertions only.
  /* verilator lint_off SYNCASYNCNET */
  a_ev_one_cf :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      has_cf
  ) && $onehot0(
      has_bit
  ) && !(has_cf[0] && has_bit[1]))
  else $error("od_trace_ev: two control-transfer records in one retire cycle");
  a_ev_intr_old :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rec_i[1].valid && rec_i[1].intr))
  else $error("od_trace_ev: interrupt mark on the younger record");
  a_ev_map_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) map_cnt_q < MAP_CNT_W'(MAP_BITS))
  else $error("od_trace_ev: branch map holds 32 bits after a cycle");
  a_ev_bmap_nonempty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ev.slot[SLOT_BMAP] |-> (ev.map_cnt != 0))
  else $error("od_trace_ev: empty branch map formed");
  a_ev_queues_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (lpq_valid == ev_valid_o) && (lpq_ready == q_ready))
  else $error("od_trace_ev: event and loop-context queues disagree");
  a_ev_push_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> q_ready)
  else $error("od_trace_ev: push into a full event queue");
  a_ev_no_hold_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (stall_age_q == 5'd16) |-> !drop)
  else $error("od_trace_ev: event dropped in stall mode");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
