// od_icache_fill: line-fill buffers and the BIU side of the instruction cache (doc/icache.rst,
// Line-fill buffers, Next-line prefetch, Bypass). Function: two fill buffers (line address,
// beats, fault bits, noalloc); the fill request register (a demand miss or a prefetch) and, when
// it is empty, the bypass single read of the request queue on fill_req_o; the issue FIFO that
// routes every beat, in issue order, to its buffer (wrap order from the critical fetch line) or
// to the bypass beat output (dropped for reads issued before a kill); two lookup ports that tell
// whether a buffer holds a fetch line and its beat; the prefetches: a probe's decision is
// registered as the fill request at once when a buffer is free, else it is pending; a next-line
// prefetch takes the second buffer in its demand miss's cycle, and its burst follows the demand's.
// Latency: a demand allocation or a probe's prefetch in cycle t is on fill_req_o from t + 1, a
// next-line prefetch from the cycle after the demand burst is taken; a beat is visible to the
// lookup ports in the cycle it arrives. Handshakes: fill_req_o valid/ready (a burst held until
// taken, a single read may be withdrawn); fill_rsp_i valid only; alloc_i only with alloc_ok_o,
// pf_load_i only with alloc_i and no buffer busy; a buffer is freed when complete, written (or
// not to be written) and not held.
module od_icache_fill
  import od_pkg::*;
  import od_icache_pkg::*;
#(
    parameter  od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_NPU_CONTROL,
    localparam int unsigned     NL  = IC_NUM_LFB
) (
    // Clock and reset
    input logic clk_i,  // core clock
    input logic rst_ni,  // asynchronous reset, low
    // BIU fetch port
    output od_line_req_t fill_req_o,  // line fill or single read
    input logic fill_ready_i,  // taken (registered state)
    input od_line_rsp_t fill_rsp_i,  // one per beat, issue order
    // Fetch kill: bypass reads issued before it are dropped
    input logic kill_i,
    // Demand miss (from the L2 of the queue head)
    output logic alloc_ok_o,  // a buffer and the request free
    input logic alloc_i,  // allocate and issue
    input line_addr_t alloc_line_i,  // critical fetch line
    // Bypass single read (queue entry; withdrawn in a kill cycle)
    input logic byp_valid_i,
    input line_addr_t byp_line_i,
    output logic byp_taken_o,  // the BIU took it
    output od_line_rsp_t byp_beat_o,  // a live bypass beat (valid only)
    // Prefetch: the probe's (odicpf) at once when a buffer is free, else pending (a new one
    // replaces it), dropped when a buffer holds its line; the next-line one only with alloc_i
    // while no buffer is busy: it takes buffer 1 at once and its burst waits for the demand's
    input logic pf_probe_i,  // odicpf probe: prefetch
    input line_addr_t pf_probe_line_i,
    input logic pf_load_i,  // next-line prefetch
    input cl_addr_t pf_cl_i,  // ... of this line
    output logic pf_busy_o,  // pending or not yet taken
    // Lookup ports (queue head parts)
    input line_addr_t [1:0] lk_line_i,
    output logic [1:0] lk_match_o,  // a buffer holds the line
    output logic [1:0] lk_idx_o,  // ... this one
    output logic [1:0] lk_ready_o,  // ... with this fetch line's beat
    output logic [1:0][63:0] lk_data_o,
    output logic [1:0] lk_err_o,
    input logic [NL-1:0] hold_i,  // buffer i holds a head part
    // Invalidation: fills in flight are not written
    input logic inval_all_i,
    input logic [IC_INV_PORTS-1:0] inval_line_i,  // an invalidate of ...
    input cl_addr_t [IC_INV_PORTS-1:0] inval_cl_i,  // ... this line is in progress
    // Array write of complete buffers (od_icache_state)
    output logic [NL-1:0] wr_cand_o,  // complete and not yet written
    output logic [NL-1:0] wr_nowrite_o,  // noalloc or a fault beat
    output cl_addr_t [NL-1:0] wr_cl_o,
    input logic wr_idx_i,  // buffer being written
    output logic [IC_LINE_FL-1:0][63:0] wr_data_o,  // its four fetch lines
    input logic wr_done_i,  // its write is finished
    // Status and events
    output logic busy_o,  // a buffer is busy (FILLBUSY)
    output logic evt_miss_o,  // demand burst issued
    output logic evt_pf_o  // prefetch burst issued
);

  localparam int unsigned FifoDepth = Cfg.axim_rd_outstanding + 1;
  localparam int unsigned CntW = $clog2(FifoDepth + 1);
  localparam logic NlIdx = 1'b1;  // the buffer of a next-line prefetch

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_icache_fill: illegal configuration");
  end
  if (NL != 2) begin : g_check_lfb
    $error("od_icache_fill: two fill buffers (the index is one bit)");
  end

  // -----------------------------------------------------------------------------------------------
  // Fill buffers
  // -----------------------------------------------------------------------------------------------
  logic     [NL-1:0]                       busy_q;
  cl_addr_t [NL-1:0]                       cl_q;
  logic     [NL-1:0][IC_LINE_FL-1:0]       bv_q;  // beat k of the line has arrived
  logic     [NL-1:0][IC_LINE_FL-1:0]       ferr_q;  // ... with an error response
  logic     [NL-1:0][IC_LINE_FL-1:0][63:0] data_q;
  logic     [NL-1:0]                       noalloc_q;
  logic     [NL-1:0]                       written_q;
  logic     [NL-1:0]                       complete;
  logic     [NL-1:0]                       freed;
  logic                                    any_free;
  logic                                    free_idx;  // lowest free buffer

  logic     [NL-1:0]                       inv_hit;  // a line invalidation names it this cycle
  logic     [NL-1:0]                       holds;  // it answers for its line

  // A line invalidation stops the buffer's answers in the cycle it names the line (compares of
  // registers), and sets noalloc at its end
  for (genvar i = 0; i < NL; i++) begin : g_inv
    logic [IC_INV_PORTS-1:0] hit;

    for (genvar k = 0; k < IC_INV_PORTS; k++) begin : g_port
      assign hit[k] = inval_line_i[k] && (inval_cl_i[k] == cl_q[i]);
    end

    assign inv_hit[i] = |hit;
    assign holds[i]   = busy_q[i] && !noalloc_q[i] && !inv_hit[i];
  end

  for (genvar i = 0; i < NL; i++) begin : g_state
    assign complete[i] = &bv_q[i];
    assign wr_nowrite_o[i] = noalloc_q[i] || (ferr_q[i] != '0);
    assign wr_cand_o[i] = busy_q[i] && complete[i] && !written_q[i];
    assign wr_cl_o[i] = cl_q[i];
    assign freed[i] = busy_q[i] && complete[i] && (written_q[i] || wr_nowrite_o[i]) && !hold_i[i];
  end

  assign any_free  = !(&busy_q);
  // With no buffer busy the demand miss takes buffer 0 (the lowest free) and a next-line
  // prefetch decided with it takes buffer 1
  assign free_idx  = busy_q[0];
  assign busy_o    = |busy_q;
  assign wr_data_o = data_q[wr_idx_i];

  // -----------------------------------------------------------------------------------------------
  // Fill request register (demand miss or prefetch); the bypass read when it is empty. A burst
  // is held until taken; the bypass read is the queue's: withdrawn in a kill cycle, and a burst
  // registered before the BIU takes it goes first (the line-request interface allows both).
  // -----------------------------------------------------------------------------------------------
  logic       freq_q;  // a burst request is waiting for the BIU
  logic       freq_pf_q;  // ... for a prefetch
  line_addr_t freq_line_q;
  logic       freq_idx_q;  // its buffer
  logic       freq_free;  // the register can be loaded this cycle
  logic       pf_q;  // a probe's prefetch waits for a buffer
  line_addr_t pf_line_q;
  logic       nl_q;  // a next-line prefetch's buffer is allocated, its burst waits
  logic       nl_issue;  // ... and is registered this cycle
  logic       pf_match;  // a buffer holds the pending prefetch's line
  logic       pfp_match;  // a buffer holds the probe's line
  logic       pf_issue;  // the pending prefetch is registered
  logic       pfp_issue;  // the probe's prefetch is registered at once
  logic       pf_drop;
  logic       pfp_drop;
  logic       load;  // the fill request register is loaded
  logic       buf_alloc;  // ... with a request that allocates the lowest free buffer
  line_addr_t load_line;
  logic       taken;  // the BIU takes fill_req_o

  assign freq_free  = !freq_q || fill_ready_i;
  assign alloc_ok_o = any_free && freq_free;

  always_comb begin
    pf_match  = 1'b0;
    pfp_match = 1'b0;
    for (int unsigned i = 0; i < NL; i++) begin
      pf_match |= holds[i] && (cl_q[i] == pf_line_q[31:5]);
      pfp_match |= holds[i] && (cl_q[i] == pf_probe_line_i[31:5]);
    end
  end

  // A probe's prefetch yields to a demand miss and to a next-line prefetch's waiting burst, is
  // dropped when a buffer already holds its line and is cancelled by a demand miss of the same
  // line; a new probe's prefetch replaces the pending one. The next-line prefetch needs no such
  // test: it is decided with no buffer busy (so none holds its line), and with no probe's
  // prefetch pending or in its compare (od_icache_ctrl). Its buffer is allocated in the demand
  // miss's cycle, so no other request can take it, and its burst is registered in the cycle the
  // demand burst is taken (the register holds one burst).
  assign pf_drop = pf_q && (pf_match || (alloc_i && (alloc_line_i[31:5] == pf_line_q[31:5])));
  assign pfp_drop  = pf_probe_i &&
                     (pfp_match || (alloc_i && (alloc_line_i[31:5] == pf_probe_line_i[31:5])));
  assign nl_issue = nl_q && freq_free;
  assign pfp_issue = pf_probe_i && !pfp_drop && !alloc_i && !nl_q && alloc_ok_o;
  assign pf_issue = pf_q && !pf_probe_i && !pf_drop && !alloc_i && !nl_q && alloc_ok_o;
  assign buf_alloc = alloc_i || pf_issue || pfp_issue;
  assign load = buf_alloc || nl_issue;

  always_comb begin
    if (alloc_i) begin
      load_line = alloc_line_i;
    end else if (nl_q) begin
      load_line = {cl_q[NlIdx], 2'b00};
    end else if (pf_probe_i) begin
      load_line = pf_probe_line_i;
    end else begin
      load_line = pf_line_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freq_q <= 1'b0;
      pf_q   <= 1'b0;
      nl_q   <= 1'b0;
    end else begin
      freq_q <= load || (freq_q && !fill_ready_i);
      nl_q   <= pf_load_i || (nl_q && !nl_issue);
      if (pf_probe_i) begin
        pf_q <= !pfp_drop && !pfp_issue;
      end else begin
        pf_q <= pf_q && !pf_drop && !pf_issue;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      freq_line_q <= load_line;
      freq_idx_q  <= nl_issue ? NlIdx : free_idx;
      freq_pf_q   <= !alloc_i;
    end
    if (pf_probe_i) begin
      pf_line_q <= pf_probe_line_i;
    end
  end

  assign pf_busy_o  = pf_q || nl_q || (freq_q && freq_pf_q);
  assign evt_miss_o = alloc_i;
  assign evt_pf_o   = pf_issue || pfp_issue || nl_issue;

  always_comb begin
    fill_req_o = '0;
    if (freq_q) begin
      fill_req_o.valid = 1'b1;
      fill_req_o.addr  = freq_line_q;
      fill_req_o.burst = 1'b1;
    end else begin
      fill_req_o.valid = byp_valid_i;
      fill_req_o.addr  = byp_line_i;
      fill_req_o.burst = 1'b0;
    end
  end

  assign taken       = fill_req_o.valid && fill_ready_i;
  assign byp_taken_o = taken && !freq_q;

  // -----------------------------------------------------------------------------------------------
  // Issue FIFO: one entry per transaction the BIU took, popped with its last beat
  // -----------------------------------------------------------------------------------------------
  typedef struct packed {
    logic       single;  // bypass read (one beat)
    logic       idx;     // buffer of a burst
    logic [1:0] crit;    // critical fetch line of a burst
  } iss_t;

  iss_t            iss_in;
  iss_t            iss_head;
  logic            iss_pop;
  // FIFO status for the assertions only
  /* verilator lint_off UNUSEDSIGNAL */
  logic            iss_valid;
  logic            iss_ready;
  logic [CntW-1:0] iss_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [     1:0] beat_cnt_q;  // beats of the head burst received
  logic            beat;  // a beat arrives
  logic            beat_burst;  // ... for the head burst
  logic [     1:0] beat_pos;  // its fetch line
  logic [CntW-1:0] single_q;  // bypass reads in the FIFO
  logic [CntW-1:0] dead_q;  // the oldest of them, issued before a kill
  logic [CntW-1:0] single_d;
  logic            pop_single;
  logic            pop_dead;

  assign iss_in.single = !freq_q;
  assign iss_in.idx    = freq_idx_q;
  assign iss_in.crit   = freq_line_q[4:3];

  od_fifo #(
      .Depth      (FifoDepth),
      .T          (iss_t),
      .FallThrough(1'b0)
  ) u_iss (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (taken),
      .in_ready_o (iss_ready),
      .in_data_i  (iss_in),
      .out_valid_o(iss_valid),
      .out_ready_i(iss_pop),
      .out_data_o (iss_head),
      .count_o    (iss_count)
  );

  assign beat       = fill_rsp_i.valid;
  assign beat_burst = beat && !iss_head.single;
  assign beat_pos   = iss_head.crit + beat_cnt_q;
  assign iss_pop    = beat && (iss_head.single || (beat_cnt_q == 2'd3));
  assign pop_single = beat && iss_head.single;
  assign pop_dead   = pop_single && (dead_q != '0);
  assign single_d   = single_q + CntW'(byp_taken_o) - CntW'(pop_single);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_cnt_q <= '0;
      single_q   <= '0;
      dead_q     <= '0;
    end else begin
      if (beat_burst) begin
        beat_cnt_q <= beat_cnt_q + 2'd1;
      end
      single_q <= single_d;
      dead_q   <= kill_i ? single_d : (dead_q - CntW'(pop_dead));
    end
  end

  assign byp_beat_o.valid = pop_single && !pop_dead;
  assign byp_beat_o.data  = fill_rsp_i.data;
  assign byp_beat_o.err   = fill_rsp_i.err;

  // -----------------------------------------------------------------------------------------------
  // Buffer updates: allocation, beats, write done, noalloc, free
  // -----------------------------------------------------------------------------------------------
  for (genvar i = 0; i < NL; i++) begin : g_buf
    logic alloc_here;
    logic beat_here;

    assign alloc_here = (buf_alloc && (free_idx == 1'(i))) || (pf_load_i && (NlIdx == 1'(i)));
    assign beat_here  = beat_burst && (iss_head.idx == 1'(i));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        busy_q[i]    <= 1'b0;
        bv_q[i]      <= '0;
        written_q[i] <= 1'b0;
        noalloc_q[i] <= 1'b0;
      end else begin
        if (alloc_here) begin
          busy_q[i]    <= 1'b1;
          bv_q[i]      <= '0;
          written_q[i] <= 1'b0;
          noalloc_q[i] <= 1'b0;
        end else begin
          if (freed[i]) begin
            busy_q[i] <= 1'b0;
          end
          if (beat_here) begin
            bv_q[i][beat_pos] <= 1'b1;
          end
          if (wr_done_i && (wr_idx_i == 1'(i))) begin
            written_q[i] <= 1'b1;
          end
          if (inval_all_i || inv_hit[i]) begin
            noalloc_q[i] <= 1'b1;
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (alloc_here) begin
        cl_q[i] <= (pf_load_i && (NlIdx == 1'(i))) ? pf_cl_i : load_line[31:5];
      end
      if (beat_here) begin
        data_q[i][beat_pos] <= fill_rsp_i.data;
        ferr_q[i][beat_pos] <= fill_rsp_i.err;
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Lookup ports: the buffer holding the line, and the beat (stored or arriving this cycle)
  // -----------------------------------------------------------------------------------------------
  for (genvar k = 0; k < 2; k++) begin : g_lk
    logic [NL-1:0] m;
    logic          sel;
    logic [   1:0] pos;
    logic          arriving;

    for (genvar i = 0; i < NL; i++) begin : g_m
      assign m[i] = holds[i] && (cl_q[i] == lk_line_i[k][31:5]);
    end

    assign sel           = m[1];
    assign pos           = lk_line_i[k][4:3];
    assign arriving      = beat_burst && (iss_head.idx == sel) && (beat_pos == pos);
    assign lk_match_o[k] = |m;
    assign lk_idx_o[k]   = sel;
    assign lk_ready_o[k] = (|m) && (bv_q[sel][pos] || arriving);
    assign lk_data_o[k]  = bv_q[sel][pos] ? data_q[sel][pos] : fill_rsp_i.data;
    assign lk_err_o[k]   = bv_q[sel][pos] ? ferr_q[sel][pos] : fill_rsp_i.err;
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_alloc_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> alloc_ok_o)
  else $error("od_icache_fill: allocation without a free buffer");

  a_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (fill_req_o.valid && fill_req_o.burst && !fill_ready_i) |=>
    (fill_req_o.valid && fill_req_o.burst && $stable(
      fill_req_o.addr
  )))
  else $error("od_icache_fill: burst request changed before it was taken");

  a_iss_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) taken |-> iss_ready)
  else $error("od_icache_fill: more reads in flight than the BIU allows");

  a_beat_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat |-> iss_valid)
  else $error("od_icache_fill: beat without a transaction in flight");

  a_beat_buffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_burst |-> busy_q[iss_head.idx])
  else $error("od_icache_fill: burst beat for a free buffer");

  a_unique_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(busy_q[0] && busy_q[1] && !noalloc_q[0] && !noalloc_q[1] && (cl_q[0] == cl_q[1])))
  else $error("od_icache_fill: two fill buffers hold one line");

  a_dead_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (dead_q <= single_q) && (single_q <= iss_count))
  else $error("od_icache_fill: bypass read counts out of range");

  a_nl_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pf_load_i |-> (alloc_i && (busy_q == '0) && !pf_q && !pf_probe_i && !nl_q))
  else $error("od_icache_fill: a next-line prefetch without its demand miss and a free buffer");

  a_nl_no_alloc :
  assert property (@(posedge clk_i) disable iff (!rst_ni) nl_q |-> (!alloc_i && !any_free))
  else $error("od_icache_fill: a buffer allocated while a next-line burst waits");

  a_nl_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni) nl_q |-> (freq_q && !freq_pf_q))
  else $error("od_icache_fill: a next-line burst waiting without its demand burst");

  a_free_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (busy_q[0] && !complete[0]) |-> !freed[0])
  else $error("od_icache_fill: an incomplete buffer freed");
`endif

endmodule
