// od_trace_ser: packet serializer of the instruction trace encoder (doc/trace.rst, Packet
// format, Compressed addresses, Pipeline).
// Function: takes the oldest event of the queue and forms one packet per cycle, the first present
// slot not yet sent, in slot order; the event leaves the queue with its last packet. Every slot's
// packet is formed in parallel from the event and the two sequential references, the last
// emitted address (compression) and the last emitted timestamp (TS delta); the selected one is
// registered with its length, and the references advance with it.
// Latency: one cycle from the queue head to pkt_o.
// Handshakes: ev_valid_i/ev_ready_o (queue pop), pkt_valid_o/pkt_ready_i (packer); the output
// register loads when it is empty or the packer takes its packet.
module od_trace_ser
  import od_pkg::*;
  import od_trace_pkg::*;
(
    input  logic                           clk_i,        // core clock
    input  logic                           rst_ni,       // asynchronous reset, active low
    // Event queue
    input  logic                           ev_valid_i,   // an event is queued
    output logic                           ev_ready_o,   // its last packet is formed this cycle
    input  od_trace_ev_t                   ev_i,         // oldest event
    input  od_trace_lp_t  [NUM_HWLOOP-1:0] ev_lp_i,      // its loop context
    // To od_trace_pack
    output logic                           pkt_valid_o,  // pkt_o holds a packet
    input  logic                           pkt_ready_i,  // the packer takes it
    output od_trace_pkt_t                  pkt_o,        // packet bytes and length
    // Status
    output logic                           busy_o        // a packet or part of an event is held
);

  typedef logic [PKT_BYTES-1:0][7:0] bytes_t;

  // ---------------------------------------------------------------------------------------------
  // Packet formatting
  // ---------------------------------------------------------------------------------------------
  // Header and one compressed address at byte pos
  function automatic od_trace_pkt_t pkt_addr1(logic [7:0] b0, logic [7:0] b1, int unsigned pos,
                                              logic [2:0] k, word_t a);
    od_trace_pkt_t            p;
    logic          [3:0][7:0] f;
    f          = addr_bytes(a);
    p          = '0;
    p.bytes[0] = b0;
    p.bytes[1] = b1;
    for (int i = 0; i < 4; i++) begin
      if (3'(i) < k) begin
        p.bytes[pos+i] = f[i];
      end
    end
    p.len = PKT_LEN_W'(pos) + PKT_LEN_W'(k);
    return p;
  endfunction

  // Three header bytes and two compressed addresses from byte 3 (EXC, INT)
  function automatic od_trace_pkt_t pkt_addr2(logic [7:0] b0, logic [7:0] b1, logic [2:0] k1,
                                              word_t a1, logic [2:0] k2, word_t a2);
    od_trace_pkt_t            p;
    logic          [3:0][7:0] f1;
    logic          [3:0][7:0] f2;
    logic          [7:0][7:0] fld;
    f1  = addr_bytes(a1);
    f2  = addr_bytes(a2);
    fld = '0;
    for (int i = 0; i < 8; i++) begin
      for (int j = 0; j < 4; j++) begin
        if ((i == j) && (3'(j) < k1)) begin
          fld[i] = f1[j];
        end
        if ((i == j + int'(k1)) && (3'(j) < k2)) begin
          fld[i] = f2[j];
        end
      end
    end
    p          = '0;
    p.bytes[0] = b0;
    p.bytes[1] = b1;
    p.bytes[2] = {5'd0, k2};
    for (int i = 0; i < 8; i++) begin
      p.bytes[3+i] = fld[i];
    end
    p.len = PKT_LEN_W'(3) + PKT_LEN_W'(k1) + PKT_LEN_W'(k2);
    return p;
  endfunction

  logic          [NUM_SLOTS-1:0] done_q;  // slots of the head event already sent
  word_t                         ref_q;  // last emitted address
  logic          [     TS_W-1:0] last_ts_q;  // last emitted timestamp

  od_trace_pkt_t [NUM_SLOTS-1:0] fmt;  // each slot's packet
  word_t         [NUM_SLOTS-1:0] new_ref;  // the reference after it
  logic          [NUM_SLOTS-1:0] sets_ref;  // the slot carries an address or a PC

  logic          [          2:0] k_int1;
  logic          [          2:0] k_int2;
  logic          [          2:0] k_res;
  logic          [          2:0] k_cf1;
  logic          [          2:0] k_cf2;
  logic          [     TS_W-1:0] ts_delta;
  logic          [          2:0] ts_m;

  assign k_int1   = addr_k(ev_i.int_epc, ref_q);
  assign k_int2   = addr_k(ev_i.pc, ev_i.int_epc);
  assign k_res    = addr_k(ev_i.pc, ref_q);
  assign k_cf1    = addr_k(ev_i.cf_a1, ref_q);
  assign k_cf2    = addr_k(ev_i.cf_a2, ev_i.cf_a1);
  assign ts_delta = ev_i.ts - last_ts_q;

  always_comb begin : p_ts_m
    if (ts_delta[31:24] != '0) begin
      ts_m = 3'd4;
    end else if (ts_delta[23:16] != '0) begin
      ts_m = 3'd3;
    end else if (ts_delta[15:8] != '0) begin
      ts_m = 3'd2;
    end else begin
      ts_m = 3'd1;
    end
  end

  always_comb begin : p_fmt_fixed
    logic [2:0] nb;  // payload bytes
    fmt                          = '0;
    new_ref                      = '0;
    sets_ref                     = '0;
    // BMAP
    nb                           = 3'((ev_i.map_cnt + MAP_CNT_W'(7)) >> 3);
    fmt[SLOT_BMAP].bytes[0][7:3] = 5'(ev_i.map_cnt - 1'b1);
    fmt[SLOT_BMAP].bytes[0][2:0] = 3'b001;
    for (int i = 0; i < 4; i++) begin
      fmt[SLOT_BMAP].bytes[1+i] = (3'(i) < nb) ? ev_i.map_bits[8*i+:8] : 8'h00;
    end
    fmt[SLOT_BMAP].len       = PKT_LEN_W'(1) + PKT_LEN_W'(nb);
    // BMAP2: one outcome bit
    fmt[SLOT_BMAP2].bytes[0] = 8'h01;
    fmt[SLOT_BMAP2].bytes[1] = {7'd0, ev_i.map2_bit};
    fmt[SLOT_BMAP2].len      = PKT_LEN_W'(2);
    // OVF
    fmt[SLOT_OVF].bytes[0]   = {EXT_OVF, HDR_EXT};
    fmt[SLOT_OVF].bytes[1]   = ev_i.lost[7:0];
    fmt[SLOT_OVF].bytes[2]   = ev_i.lost[15:8];
    fmt[SLOT_OVF].len        = PKT_LEN_W'(3);
    // TS
    fmt[SLOT_TS].bytes[0]    = {EXT_TS, HDR_EXT};
    fmt[SLOT_TS].bytes[1]    = {5'd0, ts_m};
    for (int i = 0; i < 4; i++) begin
      fmt[SLOT_TS].bytes[2+i] = (3'(i) < ts_m) ? ts_delta[8*i+:8] : 8'h00;
    end
    fmt[SLOT_TS].len        = PKT_LEN_W'(2) + PKT_LEN_W'(ts_m);
    // SYNC
    fmt[SLOT_SYNC].bytes[0] = {ev_i.ts_en, ev_i.priv_m, 2'b00, HDR_SYNC};
    for (int i = 0; i < 4; i++) begin
      fmt[SLOT_SYNC].bytes[1+i] = ev_i.pc[8*i+:8];
      fmt[SLOT_SYNC].bytes[5+i] = ev_i.ts_en ? ev_i.ts[8*i+:8] : 8'h00;
    end
    fmt[SLOT_SYNC].len  = ev_i.ts_en ? PKT_LEN_W'(9) : PKT_LEN_W'(5);
    new_ref[SLOT_SYNC]  = ev_i.pc;
    sets_ref[SLOT_SYNC] = 1'b1;
    // LCTX of each loop
    for (int l = 0; l < NUM_HWLOOP; l++) begin
      logic act;
      act                        = (ev_lp_i[l].count != '0);
      fmt[SLOT_LCTX0+l].bytes[0] = {EXT_LCTX, HDR_EXT};
      fmt[SLOT_LCTX0+l].bytes[1] = {act, 6'd0, 1'(l)};
      for (int i = 0; i < 4; i++) begin
        fmt[SLOT_LCTX0+l].bytes[2+i]  = act ? ev_lp_i[l].start[8*i+:8] : 8'h00;
        fmt[SLOT_LCTX0+l].bytes[6+i]  = act ? ev_lp_i[l].lend[8*i+:8] : 8'h00;
        fmt[SLOT_LCTX0+l].bytes[10+i] = act ? ev_lp_i[l].count[8*i+:8] : 8'h00;
      end
      fmt[SLOT_LCTX0+l].len = act ? PKT_LEN_W'(14) : PKT_LEN_W'(2);
    end
    // INT
    fmt[SLOT_INT] = pkt_addr2({ev_i.int_ovf, k_int1, HDR_INT}, {1'b0, ev_i.int_id}, k_int1,
                              ev_i.int_epc, k_int2, ev_i.pc);
    new_ref[SLOT_INT] = ev_i.pc;
    sets_ref[SLOT_INT] = 1'b1;
    // RESUME
    fmt[SLOT_RES] = pkt_addr1({EXT_RESUME, HDR_EXT}, {ev_i.priv_m, 4'd0, k_res}, 2, k_res, ev_i.pc);
    new_ref[SLOT_RES] = ev_i.pc;
    sets_ref[SLOT_RES] = 1'b1;
  end

  // Control-transfer packet
  od_trace_pkt_t fmt_cf;
  word_t         cf_ref;

  always_comb begin : p_fmt_cf
    od_trace_pkt_t p;
    unique case (ev_i.cf)
      TCF_EXC: begin
        p = pkt_addr2({1'b0, k_cf1, HDR_EXC}, {2'b00, ev_i.cf_code[5:0]}, k_cf1, ev_i.cf_a1, k_cf2,
                      ev_i.cf_a2);
      end
      TCF_RET: begin
        p = pkt_addr1({ev_i.cf_priv_m, k_cf1, HDR_RET}, 8'h00, 1, k_cf1, ev_i.cf_a1);
      end
      TCF_CHAIN: begin
        p = pkt_addr1({1'b0, k_cf1, HDR_CHAIN}, {1'b0, ev_i.cf_code}, 2, k_cf1, ev_i.cf_a1);
      end
      TCF_HALT: begin
        p = pkt_addr1({EXT_HALT, HDR_EXT}, {5'd0, k_cf1}, 2, k_cf1, ev_i.cf_a1);
      end
      TCF_OFF: begin
        p = pkt_addr1({EXT_OFF, HDR_EXT}, {5'd0, k_cf1}, 2, k_cf1, ev_i.cf_a1);
      end
      default: begin
        p = pkt_addr1({1'b0, k_cf1, HDR_ITGT}, 8'h00, 1, k_cf1, ev_i.cf_a1);
      end
    endcase
    fmt_cf = p;
  end

  assign cf_ref = (ev_i.cf == TCF_EXC) ? ev_i.cf_a2 : ev_i.cf_a1;

  // ---------------------------------------------------------------------------------------------
  // Slot selection
  // ---------------------------------------------------------------------------------------------
  logic          [NUM_SLOTS-1:0] remaining;
  logic          [NUM_SLOTS-1:0] cur;  // one-hot: the slot formed this cycle
  logic                          last;
  logic                          advance;
  od_trace_pkt_t                 sel_pkt;
  word_t                         sel_ref;
  logic                          sel_sets_ref;
  logic                          sel_ts;

  assign remaining  = ev_valid_i ? (ev_i.slot & ~done_q) : '0;
  assign cur        = remaining & (~remaining + 1'b1);
  assign last       = (remaining & ~cur) == '0;
  assign advance    = (remaining != '0) && (!pkt_valid_o || pkt_ready_i);
  assign ev_ready_o = advance && last;

  always_comb begin : p_select
    sel_pkt      = '0;
    sel_ref      = ref_q;
    sel_sets_ref = 1'b0;
    for (int i = 0; i < NUM_SLOTS; i++) begin
      if (cur[i]) begin
        sel_pkt      = (i == SLOT_CF) ? fmt_cf : fmt[i];
        sel_ref      = (i == SLOT_CF) ? cf_ref : new_ref[i];
        sel_sets_ref = (i == SLOT_CF) ? 1'b1 : sets_ref[i];
      end
    end
    sel_ts = cur[SLOT_TS] || cur[SLOT_SYNC];
  end

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  logic          out_valid_q;
  od_trace_pkt_t out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl_q
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      done_q      <= '0;
      ref_q       <= '0;
      last_ts_q   <= '0;
    end else begin
      if (advance) begin
        out_valid_q <= 1'b1;
        done_q      <= last ? '0 : (done_q | cur);
        if (sel_sets_ref) begin
          ref_q <= sel_ref;
        end
        if (sel_ts) begin
          last_ts_q <= ev_i.ts;
        end
      end else if (pkt_ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin : p_out_q
    if (advance) begin
      out_q <= sel_pkt;
    end
  end

  assign pkt_valid_o = out_valid_q;
  assign pkt_o       = out_q;
  assign busy_o      = out_valid_q || (done_q != '0);

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only.
  /* verilator lint_off SYNCASYNCNET */
  a_ser_cur_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(cur))
  else $error("od_trace_ser: slot select not one-hot");
  a_ser_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pkt_valid_o |-> (pkt_o.len != '0) && (pkt_o.len <= PKT_LEN_W'(14)))
  else $error("od_trace_ser: packet length out of range");
  a_ser_event_nonempty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ev_valid_i |-> (ev_i.slot != '0))
  else $error("od_trace_ser: empty event in the queue");
  a_ser_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pkt_valid_o && !pkt_ready_i |=> pkt_valid_o && $stable(
      pkt_o
  ))
  else $error("od_trace_ser: packet changed while waiting");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
