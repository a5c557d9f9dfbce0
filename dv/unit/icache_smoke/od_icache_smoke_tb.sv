// od_icache_smoke_tb: the designer's smoke bench of od_icache (not the unit testbench of the
// test plan). A fetch model issues sequential requests, pairs and redirects (kill) and checks
// every answer, in order, against the memory function; a BIU model answers line fills (wrapping,
// critical beat first) and single reads with random readiness and latency, an error window at
// 0x9000_0000 and the credit limit. A CSR driver enables the cache and changes the prefetch,
// allocation, lock and non-cacheable settings, invalidates (FENCE.I, odicinva, odicinvl with a
// code change), prefetches and injects parity errors; debug reads and debug invalidations run
// at random. +test=perf measures the hit latency and rate on a second pass over 1 KB.
// Ends with "RESULT: PASS" or "RESULT: FAIL".
module od_icache_smoke_tb;
  import od_pkg::*;
  import od_icache_pkg::*;

`ifdef OD_TB_SENSOR
  localparam od_cfg_t Cfg = OD_CFG_SENSOR_HUB;
`else
  localparam od_cfg_t Cfg = OD_CFG_NPU_CONTROL;
`endif
  localparam int unsigned MaxOut = Cfg.axim_rd_outstanding;
  localparam logic [31:0] CodeBase = 32'h8000_0000;
  localparam logic [31:0] ErrBase = 32'h9000_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  od_ic_req_t              req;
  logic                    ready;
  logic                    kill;
  od_ic_rsp_t              rsp;
  od_line_req_t            freq;
  logic                    fready;
  od_line_rsp_t            frsp;
  logic                    fencei;
  od_csr_rd_req_t          csr_rd;
  od_csr_rd_rsp_t          csr_rd_o;
  od_csr_wr_t              csr_wr;
  od_irq_pkg::od_reg_req_t rreq;
  logic                    rmapped;
  word_t                   rrdata;
  od_ic_dbg_req_t          dreq;
  od_ic_dbg_rsp_t          drsp;
  logic                    dinv;
  cl_addr_t                dinv_cl;
  logic                    perr;
  od_ic_evt_t              evt;

  od_icache #(
      .Cfg(Cfg)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .req_i         (req),
      .req_ready_o   (ready),
      .kill_i        (kill),
      .rsp_o         (rsp),
      .fill_req_o    (freq),
      .fill_ready_i  (fready),
      .fill_rsp_i    (frsp),
      .fencei_i      (fencei),
      .csr_rd_i      (csr_rd),
      .csr_rd_o      (csr_rd_o),
      .csr_wr_i      (csr_wr),
      .reg_req_i     (rreq),
      .reg_mapped_o  (rmapped),
      .reg_rdata_o   (rrdata),
      .dbg_rd_i      (dreq),
      .dbg_rd_o      (drsp),
      .dbg_wr_i      (dinv),
      .dbg_wr_cl_i   (dinv_cl),
      .perr_o        (perr),
      .evt_o         (evt)
  );

  // -----------------------------------------------------------------------------------------------
  // Memory: a function of the fetch-line address and the code version
  // -----------------------------------------------------------------------------------------------
  int unsigned ver = 0;

  function automatic logic [63:0] mem(line_addr_t a);
    return {a, 3'(ver), a ^ 29'h1555_5555, 3'(ver)};
  endfunction

  function automatic logic is_err(line_addr_t a);
    return {a, 3'b000} >= ErrBase && {a, 3'b000} < ErrBase + 32'h1000;
  endfunction

  // -----------------------------------------------------------------------------------------------
  // State of the models
  // -----------------------------------------------------------------------------------------------
  typedef struct {
    line_addr_t  addr;
    logic        pair;
    int unsigned t;
    logic        alone;  // no older request was outstanding when it was made
  } exp_t;

  typedef struct {
    line_addr_t  addr;
    logic        burst;
    int unsigned beat;
    int unsigned due;
  } bus_t;

  exp_t        expq      [$];
  bus_t        busq      [$];
  int unsigned cyc = 0;
  int unsigned errors = 0;
  int unsigned answers = 0;
  int unsigned kills = 0;
  int unsigned hits = 0;
  int unsigned misses = 0;
  int unsigned pfs = 0;
  int unsigned perrs = 0;
  int unsigned dbg_reads = 0;
  int unsigned max_wait = 0;
  line_addr_t  pc;
  logic        cur_kill = 1'b0;
  od_ic_req_t  cur_req = '0;
  logic        no_check = 1'b0;  // the answers of this cycle may be older than a code change
  logic        pending_kill = 1'b0;  // a CSR write or FENCE.I of this cycle refetches next cycle
  logic        kill_next = 1'b0;  // ... the refetch, driven in the cycle after the write
  int unsigned dbg_busy = 0;  // cycles until the next debug read or invalidation may start
  int unsigned changed = 0;  // cycle of the last code change
  logic        locked = 1'b0;
  int unsigned max_lat = 6;
  int unsigned min_lat = 1;
  int unsigned ready_pct = 75;
  int unsigned kill_pct = 3;
  int unsigned cycles = 40000;
  bit          perf = 1'b0;
  int unsigned perf_hits = 0;
  int unsigned perf_first = 0;
  int unsigned perf_last = 0;
  int unsigned perf_lat_bad = 0;
  int unsigned perf_alone = 0;

  line_addr_t  entries   [16];
  logic [1:0]  dbg_line_q;

  function automatic line_addr_t rand_target();
    int unsigned r;
    r = $urandom_range(0, 99);
    if (r < 60) begin
      return entries[$urandom_range(0, 15)] + 29'($urandom_range(0, 3));
    end else if (r < 95) begin
      return line_addr_t'((CodeBase + ($urandom_range(0, 32767) & ~32'h7)) >> 3);
    end
    return line_addr_t'((ErrBase + ($urandom_range(0, 4095) & ~32'h7)) >> 3);
  endfunction

  task automatic csr_write(logic [11:0] a, word_t v);
    csr_wr.we    <= 1'b1;
    csr_wr.addr  <= a;
    csr_wr.wdata <= v;
    pending_kill = 1'b1;
  endtask

  // -----------------------------------------------------------------------------------------------
  // One process: sample the cycle that ended, then drive the next one (non-blocking)
  // -----------------------------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      cyc++;
      // ---- fetch side: answers of the last cycle
      if (cur_kill) begin
        expq.delete();
      end else if (rsp.valid) begin
        if (expq.size() == 0) begin
          $display("FAIL cycle %0d: answer without a request", cyc);
          errors++;
        end else begin
          exp_t e;
          logic [63:0] d;
          logic [63:0] d2;
          e = expq.pop_front();
          d = is_err(e.addr) ? 64'h0 : mem(e.addr);
          d2 = is_err(e.addr + 1) ? 64'h0 : mem(e.addr + 1);
          answers++;
          if (cyc - e.t > max_wait) max_wait = cyc - e.t;
          if (perf && e.alone && (cyc - e.t != 1) && (cyc > 3000)) perf_lat_bad++;
          if (perf && e.alone && (cyc > 3000)) perf_alone++;
          if (perf && cyc > 3000) begin
            if (perf_hits == 0) perf_first = cyc;
            perf_hits++;
            perf_last = cyc;
          end
          if (!no_check && ((rsp.err != is_err(e.addr)) || (!rsp.err && rsp.data != d) ||
              (e.pair && ((rsp.err2 != is_err(e.addr + 1)) || (!rsp.err2 && rsp.data2 != d2)))))
          begin
            $display("FAIL cycle %0d: line %h pair %0d: data %h err %0d data2 %h err2 %0d", cyc,
                     {e.addr, 3'b0}, e.pair, rsp.data, rsp.err, rsp.data2, rsp.err2);
            errors++;
          end
        end
      end
      if (cur_req.valid) begin
        expq.push_back('{addr: cur_req.addr, pair: cur_req.pair, t: cyc,
                         alone: (expq.size() == 0) && !(rsp.valid && !cur_kill)});
      end
      if ((expq.size() != 0) && (cyc - expq[0].t > 2000)) begin
        $display("FAIL cycle %0d: request %h not answered", cyc, {expq[0].addr, 3'b0});
        errors++;
        expq.delete();
      end
      no_check = 1'b0;
      hits += evt.hit;
      misses += evt.miss;
      pfs += evt.prefetch;
      perrs += perr;
      if (drsp.valid) dbg_reads++;
      if (drsp.valid && drsp.v && !drsp.tag_perr && (cyc > changed + 8) &&
          (drsp.dperr == '0) && !locked &&
          (drsp.data != mem({drsp.line, 2'(dbg_line_q)})) &&
          !is_err({drsp.line, 2'(dbg_line_q)})) begin
        $display("FAIL cycle %0d: debug read of %h line %0d gives %h, memory %h", cyc,
                 {drsp.line, 5'b0}, dbg_line_q, drsp.data, mem({drsp.line, 2'(dbg_line_q)}));
        errors++;
      end

      // ---- BIU side: the request taken last cycle, one beat per cycle at most
      if (freq.valid && fready) begin
        busq.push_back('{addr: freq.addr, burst: freq.burst, beat: 0,
                         due: cyc + $urandom_range(min_lat, max_lat)});
      end
      frsp <= '0;
      if ((busq.size() != 0) && (cyc >= busq[0].due) && ($urandom_range(0, 9) != 0 || perf)) begin
        line_addr_t a;
        a = busq[0].burst ? {busq[0].addr[31:5], 2'(busq[0].addr[4:3] + busq[0].beat)} :
            busq[0].addr;
        frsp.valid <= 1'b1;
        frsp.data  <= mem(a);
        frsp.err   <= is_err(a);
        busq[0].beat++;
        if (!busq[0].burst || (busq[0].beat == 4)) void'(busq.pop_front());
      end
      fready <= (busq.size() + (freq.valid && fready) < MaxOut) &&
                ($urandom_range(0, 99) < ready_pct);

      // ---- control: CSR writes, code changes, injections, debug
      csr_wr.we <= 1'b0;
      fencei    <= 1'b0;
      rreq      <= '0;
      dreq      <= '0;
      dinv      <= 1'b0;
      if (cyc == 2) begin
        csr_write(od_isa_pkg::CSR_ODICCTL, 32'h35);  // enable
      end
      if (!perf && (cyc % 1500 == 700)) begin
        unique case ($urandom_range(0, 9))
          0: csr_write(od_isa_pkg::CSR_ODICCTL, 32'h37);  // prefetch on
          1: csr_write(od_isa_pkg::CSR_ODICCTL, 32'h35);
          2: csr_write(od_isa_pkg::CSR_ODICCTL, 32'h15);  // allocate way 0 only
          3: begin
            csr_write(od_isa_pkg::CSR_ODICCTL, 32'h125);  // lock way 1, allocate way 0
            locked = 1'b1;
          end
          4: csr_write(od_isa_pkg::CSR_ODICCTL, 32'h05);  // allocate nothing
          5: csr_write(od_isa_pkg::CSR_ODICNCB, CodeBase | 32'h6001);  // window at +24 KB
          6: csr_write(od_isa_pkg::CSR_ODICNCM, 32'hFFFF_F000);
          7: begin
            if (!locked) begin
              ver++;  // code change, then FENCE.I
              changed = cyc;
              fencei <= 1'b1;
              pending_kill = 1'b1;
              no_check = 1'b1;
            end
          end
          8: csr_write(od_isa_pkg::CSR_ODICPF, {rand_target(), 3'b0});
          default: csr_write(od_isa_pkg::CSR_ODICINVL, {rand_target(), 3'b0});
        endcase
      end
      if (!perf && (cyc % 1500 == 1400) && locked) begin
        csr_write(od_isa_pkg::CSR_ODICCTL, 32'h35);
        locked = 1'b0;
      end
      if (!perf && (cyc % 997 == 13)) begin
        rreq.valid <= 1'b1;
        rreq.we    <= 1'b1;
        rreq.addr  <= Cfg.periph_base + 32'h3210;
        rreq.be    <= 4'hF;
        rreq.wdata <= {27'd0, 2'($urandom_range(0, 3)), 1'($urandom), 1'($urandom), 1'b1};
      end
      if (dbg_busy != 0) dbg_busy--;
      if (!perf && (dbg_busy == 0) && ($urandom_range(0, 199) == 0)) begin
        dbg_busy = 8;
        dreq.valid <= 1'b1;
        dreq.way   <= 1'($urandom);
        dreq.set   <= 12'($urandom_range(0, ic_sets(Cfg) - 1));
        dbg_line_q = 2'($urandom);
        dreq.line  <= dbg_line_q;
      end
      if (!perf && (dbg_busy == 0) && ($urandom_range(0, 299) == 0)) begin
        dbg_busy = 8;
        dinv    <= 1'b1;
        dinv_cl <= cl_addr_t'(rand_target() >> 2);
      end

      // ---- fetch side: the request and kill of the next cycle
      cur_kill = kill_next || (!perf && ($urandom_range(0, 99) < kill_pct));
      kill_next = pending_kill;
      pending_kill = 1'b0;
      cur_req = '0;
      if (cur_kill) begin
        kills++;
        pc = perf ? line_addr_t'(CodeBase >> 3) : rand_target();
        cur_req.valid = 1'b1;
        cur_req.addr  = pc;
        cur_req.pair  = !perf && ($urandom_range(0, 2) == 0);
        pc = pc + 1;
      end else if ((expq.size() < MaxOut) && (perf ? (cyc % 32 != 0) : ($urandom_range(0, 9) != 0)))
      begin
        cur_req.valid = 1'b1;
        cur_req.addr  = pc;
        pc = pc + 1;
        if (perf && (pc == line_addr_t'((CodeBase + 32'h400) >> 3))) begin
          pc = line_addr_t'(CodeBase >> 3);
        end
      end
      kill <= cur_kill;
      req  <= cur_req;
    end
  end

  always_comb begin
    csr_rd = '0;
  end

  initial begin
    string t;
    req    = '0;
    kill   = 1'b0;
    fready = 1'b0;
    frsp   = '0;
    fencei = 1'b0;
    csr_wr = '0;
    rreq   = '0;
    dreq   = '0;
    dinv   = 1'b0;
    dinv_cl = '0;
    for (int i = 0; i < 16; i++) begin
      entries[i] = line_addr_t'((CodeBase + 32'($urandom_range(0, 1023)) * 32) >> 3);
    end
    if (!$value$plusargs("test=%s", t)) t = "random";
    if (t == "perf") begin
      perf      = 1'b1;
      ready_pct = 100;
      min_lat   = 3;
      max_lat   = 3;
      cycles    = 6000;
    end
    pc = line_addr_t'(CodeBase >> 3);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (cycles) @(posedge clk);
    $display("STAT answers %0d kills %0d hits %0d misses %0d prefetches %0d parity %0d dbg %0d",
             answers, kills, hits, misses, pfs, perrs, dbg_reads);
    $display("STAT longest wait %0d cycles", max_wait);
    if (perf) begin
      $display("PERF %0d answers in %0d cycles; %0d of %0d requests made with none outstanding %s",
               perf_hits, perf_last - perf_first + 1, perf_lat_bad, perf_alone,
               "not answered in the next cycle");
      if (perf_lat_bad != 0 || perf_alone < 50 ||
          perf_hits < (perf_last - perf_first + 1) * 95 / 100) errors++;
    end
    if (errors == 0 && answers > 1000) $display("RESULT: PASS");
    else $display("RESULT: FAIL (%0d errors)", errors);
    $finish;
  end


endmodule
