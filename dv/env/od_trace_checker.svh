// od_trace_checker: the instruction-trace check of doc/trace.rst (Verification hooks). A retire
// listener keeps every retired record of the run in order with its privilege (from the
// reference model) and whether the trace filters, as the test programmed them, trace its
// cycle (a filter model of doc/trace.rst, Filters). At the end of the test (finish()) it stops
// the trace, takes the stream (trace port agent, the trace RAM read over the APB, or the RAM
// words the program loaded from the core-local window), decodes it with the program image
// (od_trace_dec, C++ over DPI) and compares: every record that the filters trace must appear,
// in order, with its trap, interrupt entry, return and chain; a segment of trace starts at a
// SYNC, and records may be missing only before the first one, after an OVF (the lost span) and
// where the filters stop the trace. A mismatch, a format error or missing trace fails the test.
// Records within unsure_groups retire groups after a store to TRCTRL, TRSTART or TRSTOP may be
// traced or not (the checker does not model doc/trace.rst, Registers). Plusargs (all +trc_*):
//   +trc_en             the bench programs and enables the trace over the APB after the release
//   +trc_ctrl=H         TRCTRL value of the bench (default EN, PRIVM, PRIVU and the sink)
//   +trc_sink=port|ram  sink of the bench's TRCTRL (default port)
//   +trc_sync=N +trc_start=H +trc_stop=H +trc_filt=N  TRSYNC, TRSTART, TRSTOP, TRCTRL.FILT
//   +trc_sw             the program programs the trace (the model follows its stores)
//   +trc_readback=port|apb|sw  where the stream comes from (default: port for the port sink,
//                       apb for the RAM sink; sw: the program's loads of the RAM window)
//   +trc_ready=P        trace_ready_i high in P % of the cycles; +trc_block: never (until the
//                       end); +trc_block_at=C +trc_block_len=N: low for N cycles from cycle C
//   +trc_ovf=allow|forbid|require  lost packets (default allow); forbid also reads TRLOST = 0
//   +trc_min_frac=P     at least P % of the retired records must be traced and matched
//   +trc_last_off        every OFF of the stream is at the first record not traced after the
//                       last decoded one, and the stream ends with an OFF (a stop with EN = 0
//                       forms the OFF after the last outcome bits; TRSTAT.BUSY = 0 says they
//                       are in the sink)
//   +trc_idle_check     no word may leave trace_o after a core-local TRSTAT read that returned
//                       BUSY = 0 while the trace was stopped by a core-local TRCTRL write with
//                       EN = 0 (the register port of the interrupt probes), nor after the
//                       bench's own APB read of BUSY = 0 at the end
//   +trc_apb_poll       the bench reads TRRDATA over the APB back to back while the program
//                       runs (debug reads of the trace RAM during the trace)
//   +trc_dump           print every decoded item (and the bytes of each software read-back)
// With +trc_readback=sw every stretch from a TRCTRL write that sets EN (after the program read
// the RAM window) to the next such write is a stream of its own: its window loads are decoded
// and compared with the records of that stretch.
// A RAM in stop-when-full mode that filled (TRSTAT.FULL) is read whole from byte 0; the stream
// ends where the RAM did, so its last packet may be cut (a truncated packet at the end is no
// format error there) and the records after the last decoded one may be missing.
// Coverage (od_trace_coverage): the packet kinds of every decoded stream and, for every TRCTRL
// value that enabled the trace, the sink, the loss case and the filters.
// A reset of the core (rst_ni) starts the check again: the records, the stream and the
// register model of the run before it are dropped, and the bench programs the trace again.
// With +trc_sw the core is halted over the debug port before the stop and the read-back: after
// its end the program runs again from _start (the ECALL of od_finish traps to mtvec, 0 from
// reset) and would enable the trace again while the RAM is read. The trace must still be off
// at the halt, and TRWPTR must not move during the read-back.
class od_trace_checker extends od_retire_listener;

  typedef struct {
    bit [31:0]       pc;
    bit              trap;
    bit [5:0]        cause;
    bit              intr;
    bit              intr_ovf;
    bit [6:0]        intr_id;
    bit              chain;
    bit              mret;
    bit [1:0]        priv;
    bit              traced;
    bit              unsure;
    longint unsigned gidx;
  } rec_t;

  // register offsets (doc/trace.rst, Registers), core-local at 0x3300 + x, APB at 0x3800 + x
  localparam bit [15:0] R_CTRL = 16'h00;
  localparam bit [15:0] R_STAT = 16'h04;
  localparam bit [15:0] R_LOST = 16'h08;
  localparam bit [15:0] R_SYNC = 16'h0C;
  localparam bit [15:0] R_START = 16'h18;
  localparam bit [15:0] R_STOP = 16'h1C;
  localparam bit [15:0] R_WPTR = 16'h20;
  localparam bit [15:0] R_RAMSZ = 16'h24;
  localparam bit [15:0] R_RADDR = 16'h28;
  localparam bit [15:0] R_RDATA = 16'h2C;
  localparam bit [15:0] APB_BASE = 16'h3800;
  localparam bit [31:0] CL_REGS = 32'h3300;
  localparam bit [31:0] CL_WIN = 32'h8000;
  localparam bit [31:0] CTRL_EN = 32'h1;
  localparam bit [31:0] CTRL_SINK = 32'h2;
  localparam bit [31:0] CTRL_PRIVM = 32'h1000;
  localparam bit [31:0] CTRL_PRIVU = 32'h2000;
  // decoder item kinds (od_trc::Kind) and flags
  localparam int unsigned IT_INSN = 0;
  localparam int unsigned IT_TRAP = 1;
  localparam int unsigned IT_INT = 2;
  localparam int unsigned IT_OFF = 5;
  localparam int unsigned IT_SYNC = 6;
  localparam int unsigned IT_GAP = 7;
  localparam int unsigned IA_RET = 32'h100;
  localparam int unsigned IA_CHAIN = 32'h200;
  localparam int unsigned P_OVF = 8;

  od_tb_cfg         cfg;
  od_test_status    st;
  virtual od_tb_if  vif;
  od_apb_agent      apb;
  od_dbg_api        dbg;
  od_scoreboard     sb;
  od_mem_image      img;
  od_retire_monitor mon;
  od_trace_sink     sink;
  od_trace_coverage cov;
  bit [31:0]        en_ctrls[$];   // the TRCTRL values that enabled the trace
  bit               ram_full;      // the RAM filled in stop-when-full mode (the stream is cut)
  bit               port_block;    // the port agent blocks the port for 500 cycles or more

  bit               enabled;
  bit               bench_en;
  bit               sw_mode;
  bit [31:0]        ctrl_val;
  bit               has_sync;
  bit [31:0]        sync_val;
  bit               has_start;
  bit [31:0]        start_val;
  bit               has_stop;
  bit [31:0]        stop_val;
  string            readback;
  string            ovf_mode;
  int unsigned      min_frac;
  int unsigned      unsure_groups;
  // filter model
  bit [31:0]        m_ctrl;
  bit [31:0]        m_start;
  bit [31:0]        m_stop;
  bit               trig_on;
  longint unsigned  ngroups;
  longint signed    unsure_until;
  bit [1:0]         priv_last;
  rec_t             recs[$];
  rec_t             grp[$];
  longint unsigned  done_cycle;
  bit               done_seen;
  // the program's reads of the trace RAM and registers
  bit [7:0]         sw_ram[int unsigned];
  bit [31:0]        sw_wptr;
  bit               sw_wptr_seen;
  bit               sw_wrap;
  bit [31:0]        periph_base;
  // streams read by the program (+trc_readback=sw), one per stretch: their bytes in order,
  // and per stream the first byte, the byte count, the record range and the WRAP flag
  bit [7:0]         cap_bytes[$];
  int unsigned      cap_off[$];
  int unsigned      cap_len[$];
  int unsigned      cap_lo[$];
  int unsigned      cap_hi[$];
  bit               cap_wrap[$];
  string            cap_err[$];
  int unsigned      cur_lo;
  int unsigned      win_end;   // the record after the last window load of the stream
  // the record range and the name of the stream being compared
  int unsigned      rec_lo;
  int unsigned      rec_hi;
  string            tag;
  bit               end_off;
  bit               idle_check;
  int unsigned      idle_reads;
  int unsigned      late_words;
  bit               apb_poll;
  bit               polling;
  int unsigned      npoll;

  function new(od_tb_cfg c, od_test_status s, virtual od_tb_if v, od_apb_agent a,
               od_dbg_api d, od_scoreboard b, od_mem_image i, od_retire_monitor m);
    string sv;
    int unsigned n;
    cfg = c;
    st = s;
    vif = v;
    apb = a;
    dbg = d;
    sb = b;
    img = i;
    mon = m;
    sink = new(v);
    cov = new();
    ram_full = 1'b0;
    periph_base = c.dut_cfg.periph_base;
    bench_en = $test$plusargs("trc_en");
    sw_mode = $test$plusargs("trc_sw");
    enabled = bench_en || sw_mode;
    ctrl_val = CTRL_EN | CTRL_PRIVM | CTRL_PRIVU | CTRL_SINK;
    if ($value$plusargs("trc_sink=%s", sv) && sv == "ram") ctrl_val &= ~CTRL_SINK;
    if ($value$plusargs("trc_filt=%d", n)) ctrl_val |= 32'(n & 3) << 8;
    void'($value$plusargs("trc_ctrl=%h", ctrl_val));
    has_sync = $value$plusargs("trc_sync=%d", sync_val);
    has_start = $value$plusargs("trc_start=%h", start_val);
    has_stop = $value$plusargs("trc_stop=%h", stop_val);
    readback = ctrl_val[1] ? "port" : "apb";
    void'($value$plusargs("trc_readback=%s", readback));
    ovf_mode = "allow";
    void'($value$plusargs("trc_ovf=%s", ovf_mode));
    min_frac = 0;
    void'($value$plusargs("trc_min_frac=%d", min_frac));
    unsure_groups = 32;
    // (no name here may start with another test plusarg's name: trc_en, trc_sw, trc_block)
    end_off = $test$plusargs("trc_last_off");
    idle_check = $test$plusargs("trc_idle_check");
    idle_reads = 0;
    late_words = 0;
    apb_poll = $test$plusargs("trc_apb_poll");
    polling = 1'b0;
    npoll = 0;
    cur_lo = 0;
    win_end = 0;
    rec_lo = 0;
    rec_hi = 0;
    tag = "";
    if ($value$plusargs("trc_ready=%d", n)) sink.ready_pct = n;
    // $test$plusargs matches a prefix: +trc_block_at and +trc_block_len are not +trc_block
    sink.blocked = $test$plusargs("trc_block") && !$test$plusargs("trc_block_");
    void'($value$plusargs("trc_block_at=%d", sink.block_at));
    void'($value$plusargs("trc_block_len=%d", sink.block_len));
    // the port blocked for a window (the stop at the end releases it: noted here)
    port_block = sink.blocked || (sink.block_len >= 500);
    // the bench's registers are the model's from the start; the program's start at reset values
    m_ctrl = bench_en ? ctrl_val : 32'h0000_3000;
    m_start = has_start ? start_val : 32'd0;
    m_stop = has_stop ? stop_val : 32'd0;
    trig_on = 1'b0;
    ngroups = 0;
    unsure_until = -1;
    priv_last = 2'd3;
    done_seen = 1'b0;
    sw_wptr = 0;
    sw_wptr_seen = 1'b0;
    sw_wrap = 1'b0;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Retire side
  // ------------------------------------------------------------------------------------------
  local function bit [31:0] lane_merge(bit [31:0] old, bit [31:0] addr, bit [1:0] size,
                                       bit [31:0] data);
    bit [31:0] m;
    bit [4:0]  sh;
    sh = 5'(addr[1:0]) << 3;
    m = (size == 2'd0) ? 32'hFF : (size == 2'd1) ? 32'hFFFF : 32'hFFFF_FFFF;
    return (old & ~(m << sh)) | ((data & m) << sh);
  endfunction

  local function void note_access(od_retire_txn t);
    od_pkg::od_retire_mem_t a;
    bit [31:0] off;
    a = t.rec.mem[0];
    if (t.rec.trap || t.rec.pred_off || a.kind == od_pkg::MEMK_NONE) return;
    off = a.addr - periph_base;
    if (off >= 32'(cfg.dut_cfg.periph_bytes)) return;
    if (a.kind == od_pkg::MEMK_STORE && off >= CL_REGS && off < CL_REGS + 32'h30) begin
      case (16'(off - CL_REGS) & 16'hFFFC)
        R_CTRL: begin
          bit [31:0] nc;
          nc = lane_merge(m_ctrl, a.addr, a.size, a.wdata);
          // a new stretch of trace: the stream the program read before it is complete
          if (!m_ctrl[0] && nc[0] && sw_ram.size() != 0) close_capture(win_end);
          if (!m_ctrl[0] && nc[0]) en_ctrls.push_back(nc);
          m_ctrl = nc;
        end
        R_START: m_start = lane_merge(m_start, a.addr, a.size, a.wdata);
        R_STOP: m_stop = lane_merge(m_stop, a.addr, a.size, a.wdata);
        default: return;
      endcase
      // either way for the groups around the store: the encoder's records lag the core, so
      // the write may reach records retired before the store as well as after it
      unsure_until = longint'(ngroups) + longint'(unsure_groups);
      for (int j = recs.size() - 1; j >= 0; j--) begin
        if (recs[j].gidx + 64'(unsure_groups) < ngroups) break;
        recs[j].unsure = 1'b1;
      end
    end
    if (a.kind == od_pkg::MEMK_LOAD && off >= CL_WIN && off < CL_WIN + 32'h2000) begin
      win_end = recs.size() + grp.size();   // this load is the last record of grp
      for (int i = 0; i < (1 << a.size); i++) begin
        sw_ram[int'(off - CL_WIN) + i] = a.rdata[8 * i +: 8];
      end
    end
    // the stream's size: TRWPTR and TRSTAT as the program read them before the window
    if (a.kind == od_pkg::MEMK_LOAD && off == CL_REGS + 32'(R_WPTR) && a.size == 2'd2 &&
        sw_ram.size() == 0) begin
      sw_wptr = a.rdata;
      sw_wptr_seen = 1'b1;
    end
    if (a.kind == od_pkg::MEMK_LOAD && off == CL_REGS + 32'(R_STAT) && a.size == 2'd2 &&
        sw_ram.size() == 0) begin
      sw_wrap = a.rdata[3];
    end
  endfunction

  // Ends the stream of the current stretch: its bytes as the program read them (TRWPTR bytes
  // from 0, or the whole RAM from TRWPTR after a wrap) and its records up to hi. A stream that
  // ends at the next enable ends at its last window load: no later record can be in it, and
  // the records just before the enabling store may already be traced into the next one
  local function void close_capture(int unsigned hi);
    int unsigned nbytes;
    string       err;
    err = "";
    if (!sw_wptr_seen) err = "the program did not read TRWPTR (+trc_readback=sw)";
    nbytes = sw_wrap ? cfg.dut_cfg.trace_ram_bytes : sw_wptr;
    cap_off.push_back(cap_bytes.size());
    for (int unsigned i = 0; i < nbytes && err == ""; i++) begin
      int unsigned o;
      o = sw_wrap ? ((sw_wptr + i) % cfg.dut_cfg.trace_ram_bytes) : i;
      if (!sw_ram.exists(o)) begin
        err = $sformatf("the program did not read trace RAM byte %0d", o);
      end else begin
        cap_bytes.push_back(sw_ram[o]);
      end
    end
    cap_len.push_back(cap_bytes.size() - cap_off[cap_off.size() - 1]);
    cap_lo.push_back(cur_lo);
    cap_hi.push_back(hi);
    cap_wrap.push_back(sw_wrap);
    cap_err.push_back(err);
    cur_lo = hi;
    sw_ram.delete();
    sw_wptr_seen = 1'b0;
    sw_wrap = 1'b0;
  endfunction

  virtual function void write(od_retire_txn t);
    rec_t r;
    if (!enabled) return;
    r.pc = t.rec.pc;
    r.trap = t.rec.trap;
    r.cause = t.rec.trap_cause;
    r.intr = t.rec.intr_before;
    r.intr_ovf = t.rec.intr_ovf;
    r.intr_id = t.rec.intr_id;
    r.chain = t.rec.tail_chain;
    r.mret = !t.rec.rvc && t.rec.raw == 32'h3020_0073;
    r.priv = t.rec.intr_before ? 2'd3 : priv_last;
    r.traced = 1'b0;
    r.unsure = 1'b0;
    priv_last = (sb.ref_m != null) ? sb.ref_m.model.get_priv() : 2'd3;
    grp.push_back(r);
    if (sw_mode) note_access(t);
    if (st.done && !done_seen) begin
      done_seen = 1'b1;
      done_cycle = t.cycle;
    end
  endfunction

  local function bit addr_pass(bit [31:0] pc);
    bit on;
    case (m_ctrl[9:8])
      2'b01: return pc >= {m_start[31:1], 1'b0} && pc < {m_stop[31:1], 1'b0};
      2'b10: begin
        on = trig_on || pc == {m_start[31:1], 1'b0};
        trig_on = on && pc != {m_stop[31:1], 1'b0};
        return on;
      end
      default: return 1'b1;
    endcase
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  // the cycle of the group is not needed: the groups are counted here
  virtual function void group_done(longint unsigned cycle);
    bit any;
    bit unsure;
    if (!enabled) return;
    any = 1'b0;
    unsure = longint'(ngroups) <= unsure_until;
    foreach (grp[i]) begin
      bit p;
      bit a;
      p = (grp[i].priv == 2'd3) ? m_ctrl[12] : (grp[i].priv == 2'd0) ? m_ctrl[13] : 1'b0;
      a = m_ctrl[0] ? addr_pass(grp[i].pc) : 1'b0;
      any |= p && a;
    end
    foreach (grp[i]) begin
      grp[i].traced = m_ctrl[0] && any;
      grp[i].unsure = unsure;
      grp[i].gidx = ngroups;
      recs.push_back(grp[i]);
    end
    grp.delete();
    ngroups++;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A core reset: the trace registers and the stream start again
  function void restart();
    recs.delete();
    grp.delete();
    sink.words.delete();
    sw_ram.delete();
    sw_wptr_seen = 1'b0;
    sw_wrap = 1'b0;
    cap_bytes.delete();
    cap_off.delete();
    cap_len.delete();
    cap_lo.delete();
    cap_hi.delete();
    cap_wrap.delete();
    cap_err.delete();
    en_ctrls.delete();
    ram_full = 1'b0;
    cur_lo = 0;
    win_end = 0;
    m_ctrl = bench_en ? ctrl_val : 32'h0000_3000;
    m_start = has_start ? start_val : 32'd0;
    m_stop = has_stop ? stop_val : 32'd0;
    trig_on = 1'b0;
    ngroups = 0;
    unsure_until = -1;
    priv_last = 2'd3;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Bench side: enable after the release, stop and collect at the end
  // ------------------------------------------------------------------------------------------
  local task apb_wr(bit [15:0] x, bit [31:0] v);
    bit err;
    apb.write(APB_BASE + x, v, err);
    if (err) st.fail("trace", $sformatf("APB write of 0x%04h (trace offset 0x%02h) refused",
                                        APB_BASE + x, x));
  endtask

  local task apb_rd(bit [15:0] x, output bit [31:0] v);
    bit err;
    apb.read(APB_BASE + x, v, err);
    if (err) st.fail("trace", $sformatf("APB read of 0x%04h (trace offset 0x%02h) refused",
                                        APB_BASE + x, x));
  endtask

  // The register port (probes of od_irq_ctrl's reg_req_i and reg_rsp_o, one-cycle read
  // latency, doc/irq.rst, Register port): a TRCTRL write with EN = 0 after one with EN = 1 stops
  // the trace; a TRSTAT read after it that returns BUSY = 0 says that every word formed has
  // reached the sink, so from the response on no word may leave trace_o (until EN is set again)
  local task idle_monitor();
    bit              en_bus;
    bit              stopping;
    bit              idle;
    bit              pend;
    bit [31:0]       off;
    bit [31:0]       off_ctrl;
    longint unsigned cyc;
    longint unsigned idle_at;
    en_bus = 1'b0;
    stopping = 1'b0;
    idle = 1'b0;
    pend = 1'b0;
    off_ctrl = 32'h0;
    cyc = 0;
    idle_at = 0;
    forever begin
      @(posedge vif.smp);
      if (vif.rst_n !== 1'b1) begin
        en_bus = 1'b0;
        stopping = 1'b0;
        idle = 1'b0;
        pend = 1'b0;
        continue;
      end
      cyc++;
      // the response to the request of the previous cycle
      if (pend && stopping && !idle && vif.irq_rsp_valid === 1'b1 && vif.irq_rsp_err === 1'b0 &&
          vif.irq_rsp_rdata[0] === 1'b0) begin
        idle = 1'b1;
        idle_at = cyc - 1;
        idle_reads++;
      end
      if (idle && vif.trace.valid === 1'b1 && vif.trace_ready === 1'b1) begin
        late_words++;
        if (late_words == 1) begin
          st.fail("trace", $sformatf({"a word leaves trace_o %0d cycles after the core-local ",
                                      "TRSTAT read that returned BUSY = 0 (stop %0d: TRCTRL ",
                                      "0x%08h written; word 0x%016h)"}, cyc - idle_at,
                                     idle_reads, off_ctrl, vif.trace.data));
        end
      end
      pend = 1'b0;
      if (vif.irq_reg_valid === 1'b1) begin
        off = vif.irq_reg_addr - periph_base;
        if (vif.irq_reg_we === 1'b0 && off == CL_REGS + 32'(R_STAT)) pend = 1'b1;
        if (vif.irq_reg_we === 1'b1 && off == CL_REGS + 32'(R_CTRL) && vif.irq_reg_be[0]) begin
          if (vif.irq_reg_wdata[0]) begin
            stopping = 1'b0;
            idle = 1'b0;
          end else if (en_bus) begin
            stopping = 1'b1;
            off_ctrl = vif.irq_reg_wdata;
          end
          en_bus = vif.irq_reg_wdata[0];
        end
      end
    end
  endtask

  /* verilator lint_off UNUSEDSIGNAL */
  // Debug reads of the trace RAM while the program runs (+trc_apb_poll); ends with the test.
  // The words read are not checked here: they only take the RAM port from the sink
  local task poll_ram();
    bit [31:0] w;
    wait (vif.rst_n === 1'b1 && vif.dbg_rst_n === 1'b1);
    polling = 1'b1;
    while (!st.done) begin
      apb_rd(R_RDATA, w);
      npoll++;
      @(posedge vif.dbg_clk);
    end
    polling = 1'b0;
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

  task run();
    if (!enabled) return;
    if (vif.trace_ready === 1'bx) vif.trace_ready = 1'b1;
    sink.run();
    if (idle_check) begin
      fork
        idle_monitor();
      join_none
    end
    if (apb_poll) begin
      fork
        poll_ram();
      join_none
    end
    fork
      forever begin
        wait (vif.rst_n === 1'b1 && vif.dbg_rst_n === 1'b1);
        @(negedge vif.clk);
        if (vif.rst_n !== 1'b1 || vif.dbg_rst_n !== 1'b1) continue;
        if (bench_en) begin
          if (has_sync) apb_wr(R_SYNC, sync_val);
          if (has_start) apb_wr(R_START, start_val);
          if (has_stop) apb_wr(R_STOP, stop_val);
          apb_wr(R_CTRL, ctrl_val);
          $display("[%0t] trace: TRCTRL = 0x%08h written over the APB (core cycle %0d)", $time,
                   ctrl_val, mon.cycle);
        end
        wait (vif.rst_n !== 1'b1);
        if (st.done) break;
        $display("[%0t] trace: core reset, the trace check starts again", $time);
        restart();
      end
    join_none
  endtask

  local task wait_idle(output bit [31:0] stat);
    for (int i = 0; i < 200; i++) begin
      apb_rd(R_STAT, stat);
      if (!stat[0]) return;
    end
    st.fail("trace", "TRSTAT.BUSY still set 200 APB reads after the trace was stopped");
  endtask

  // Halts the core over the debug port (the program that programmed the trace would run again
  // after its end, see the header); returns 0 and fails the test when the core does not halt or
  // the trace is on at the halt
  local task halt_core(output bit ok);
    bit [31:0] ctrl;
    dbg.halt();
    if (dbg.last_err) begin
      st.fail("trace", "debug HALT command refused before the trace read-back");
      ok = 1'b0;
      return;
    end
    dbg.wait_halted(2000, ok);
    if (!ok) begin
      st.fail("trace", "the core did not halt for the trace read-back (2000 debug cycles)");
      return;
    end
    apb_rd(R_CTRL, ctrl);
    $display("[%0t] trace: core halted over the debug port for the read-back, TRCTRL 0x%08h",
             $time, ctrl);
    if (ctrl[0]) begin
      st.fail("trace", $sformatf({"TRCTRL = 0x%08h at the halt after the end of the test: the ",
                                  "program left the trace on or enabled it again"}, ctrl));
      ok = 1'b0;
    end
  endtask

  task finish();
    chandle    h;
    bit [31:0] stat;
    bit [31:0] lost;
    bit [31:0] wptr;
    bit [31:0] ramsz;
    bit [31:0] wptr_end;
    bit        wrap;
    bit        ok;
    string     why;
    int unsigned nwords;
    if (!enabled) return;
    if (!st.passed || st.errors != 0) begin
      $display("TRACE %s %s: not checked (the test failed before)", cfg.test_name, cfg.cfg_name);
      return;
    end
    if (idle_check && vif.irq_probes !== 1'b1) begin
      st.fail("trace", "+trc_idle_check needs the register-port probes (OD_TB_IRQ_PROBES)");
      return;
    end
    if (apb_poll) begin
      wait (!polling);
      if (npoll == 0) begin
        st.fail("trace", "+trc_apb_poll: no APB read of TRRDATA during the run");
        return;
      end
      $display("TRACE %0d APB reads of TRRDATA during the run", npoll);
    end
    if (sw_mode) begin
      halt_core(ok);
      if (!ok) return;
    end
    // stop the trace: the bench's own enable, or whatever the program left on
    apb_rd(R_CTRL, stat);
    if (stat[0]) apb_wr(R_CTRL, stat & ~CTRL_EN);
    if (readback == "port") sink.release_port();
    wait_idle(stat);
    nwords = sink.words.size();
    if (readback == "port") sink.drain(64, 100000);
    if (idle_check && sink.words.size() != nwords) begin
      st.fail("trace", $sformatf("%0d words leave trace_o after the APB read of TRSTAT.BUSY = 0",
                                 sink.words.size() - nwords));
    end
    if (idle_check && idle_reads == 0) begin
      st.fail("trace", {"+trc_idle_check: no core-local TRSTAT read returned BUSY = 0 after a ",
                        "stop (the check did not run)"});
    end
    apb_rd(R_LOST, lost);
    apb_rd(R_STAT, stat);
    if (readback == "sw") begin
      finish_sw(lost, stat);
      return;
    end
    h = od_ref_pkg::od_trc_dec_new();
    load_image(h);
    wrap = 1'b0;
    if (readback == "port") begin
      foreach (sink.words[i]) begin
        od_ref_pkg::od_trc_dec_push_word(h, sink.words[i][31:0], sink.words[i][63:32]);
      end
    end else begin
      apb_rd(R_WPTR, wptr);
      apb_rd(R_RAMSZ, ramsz);
      wrap = stat[3];
      ram_full = stat[2];
      if (ramsz != cfg.dut_cfg.trace_ram_bytes) begin
        st.fail("trace", $sformatf("TRRAMSZ reads %0d, Cfg.trace_ram_bytes is %0d", ramsz,
                                   cfg.dut_cfg.trace_ram_bytes));
      end
      read_ram_apb(h, wrap ? wptr : 32'd0,
                   (wrap || ram_full) ? cfg.dut_cfg.trace_ram_bytes : wptr);
      // nothing may write the RAM while it is read
      apb_rd(R_WPTR, wptr_end);
      if (wptr_end != wptr) begin
        st.fail("trace", $sformatf("TRWPTR moved from %0d to %0d during the RAM read-back", wptr,
                                   wptr_end));
      end
    end
    ok = od_ref_pkg::od_trc_dec_run(h, 0, 32'(wrap)) != 0;
    why = ok ? "" : od_ref_pkg::od_trc_dec_error(h);
    dump(h, lost, stat);
    rec_lo = 0;
    rec_hi = recs.size();
    tag = "";
    compare(h, ok, why, wrap, lost, stat);
    cover_stream(h);
    od_ref_pkg::od_trc_dec_free(h);
    cover_modes(lost, stat);
  endtask

  // Coverage of one decoded stream: the kinds of its packets
  local function void cover_stream(chandle h);
    int unsigned counts[14];
    for (int unsigned t = 0; t < 14; t++) counts[t] = od_ref_pkg::od_trc_dec_count(h, t);
    cov.sample_packets(counts);
  endfunction

  // Coverage of the run's modes: every enabling TRCTRL value with the loss at the end
  local function void cover_modes(bit [31:0] lost, bit [31:0] stat);
    if (bench_en) cov.sample_mode(ctrl_val, (lost != 0) || stat[1], port_block);
    foreach (en_ctrls[i]) cov.sample_mode(en_ctrls[i], (lost != 0) || stat[1], port_block);
  endfunction

  // The coverage summary line (od_env, end of the test)
  function void report();
    if (enabled) cov.report();
  endfunction

  // The streams the program read from the RAM window (+trc_readback=sw), one per stretch
  local task finish_sw(bit [31:0] lost, bit [31:0] stat);
    bit after;
    after = 1'b0;
    for (int unsigned j = cur_lo; j < recs.size(); j++) after |= recs[j].traced;
    if (cap_off.size() == 0 || sw_ram.size() != 0 || sw_wptr_seen || after) begin
      close_capture(recs.size());
    end
    foreach (cap_off[c]) begin
      chandle h;
      bit     ok;
      string  why;
      tag = (cap_off.size() > 1) ? $sformatf("stream %0d of %0d: ", c + 1, cap_off.size()) : "";
      if (cap_err[c] != "") begin
        st.fail("trace", {tag, cap_err[c]});
        return;
      end
      h = od_ref_pkg::od_trc_dec_new();
      load_image(h);
      for (int unsigned i = 0; i < cap_len[c]; i++) begin
        od_ref_pkg::od_trc_dec_push_byte(h, 32'(cap_bytes[cap_off[c] + i]));
      end
      if ($test$plusargs("trc_dump")) begin
        string b;
        b = "";
        for (int unsigned i = 0; i < cap_len[c]; i++) begin
          b = {b, $sformatf(" %02h", cap_bytes[cap_off[c] + i])};
        end
        $display("TRACE %sbytes (records %0d .. %0d):%s", tag, cap_lo[c], cap_hi[c], b);
      end
      ok = od_ref_pkg::od_trc_dec_run(h, 0, 32'(cap_wrap[c])) != 0;
      why = ok ? "" : od_ref_pkg::od_trc_dec_error(h);
      dump(h, lost, stat);
      rec_lo = cap_lo[c];
      rec_hi = cap_hi[c];
      compare(h, ok, why, cap_wrap[c], lost, stat);
      cover_stream(h);
      od_ref_pkg::od_trc_dec_free(h);
      if (!st.passed || st.errors != 0) return;
    end
    cover_modes(lost, stat);
  endtask

  local function void load_image(chandle h);
    od_pkg::od_region_e regs[3];
    regs = '{od_pkg::REGION_ITCM, od_pkg::REGION_XDTCM, od_pkg::REGION_YDTCM};
    foreach (regs[r]) begin
      od_ref_pkg::od_trc_dec_region(h, img.base(regs[r]), img.words(regs[r]) * 4);
      for (int unsigned i = 0; i < img.words(regs[r]); i++) begin
        od_ref_pkg::od_trc_dec_write_word(h, img.base(regs[r]) + (i << 2), img.word(regs[r], i));
      end
    end
  endfunction

  local task read_ram_apb(chandle h, bit [31:0] from, bit [31:0] nbytes);
    bit [31:0] w;
    apb_wr(R_RADDR, from);
    for (int unsigned i = 0; i < nbytes; i += 4) begin
      apb_rd(R_RDATA, w);
      for (int j = 0; j < 4; j++) od_ref_pkg::od_trc_dec_push_byte(h, 32'(w[8 * j +: 8]));
    end
  endtask

  // ------------------------------------------------------------------------------------------
  // Comparison
  // ------------------------------------------------------------------------------------------
  local function int unsigned item(chandle h, int unsigned i, int unsigned which);
    return od_ref_pkg::od_trc_dec_item(h, i, which);
  endfunction

  // The record-level items of the segment from item i match recs from j on (the first `lim`
  // of them, or the whole segment with lim = 0: a loop passes the same PCs many times, and a
  // segment after a lost span is placed where all of it matches)
  local function void tfail(string msg);
    st.fail("trace", {tag, msg});
  endfunction

  local function bit ahead_ok(chandle h, int unsigned i, int unsigned j, int unsigned lim);
    int unsigned n;
    int unsigned k;
    n = od_ref_pkg::od_trc_dec_items(h);
    k = 0;
    for (int unsigned x = i; x < n && (lim == 0 || k < lim); x++) begin
      int unsigned kind;
      kind = item(h, x, 0);
      if (kind == IT_OFF || kind == IT_GAP) break;
      if (kind == IT_SYNC && item(h, x, 2) != 0) break;
      if (kind != IT_INSN && kind != IT_TRAP) continue;
      if (j + k >= rec_hi) break;
      if (recs[j + k].pc != item(h, x, 1) || recs[j + k].trap != (kind == IT_TRAP)) return 1'b0;
      k++;
    end
    return 1'b1;
  endfunction

  local function string rec_str(int unsigned j);
    return $sformatf("record #%0d pc 0x%08h%s%s", j, recs[j].pc, recs[j].trap ? " (trap)" : "",
                     recs[j].intr ? " (interrupt entry before it)" : "");
  endfunction

  // A decoder error of a stream that ends inside a packet ("... truncated ...")
  local static function bit truncated(string why);
    for (int i = 0; i + 9 <= why.len(); i++) begin
      if (why.substr(i, i + 8) == "truncated") return 1'b1;
    end
    return 1'b0;
  endfunction

  local function void compare(chandle h, bit dec_ok, string why, bit wrap, bit [31:0] lost,
                              bit [31:0] stat);
    int unsigned n;
    int unsigned ptr;
    int unsigned matched;
    int unsigned first;
    int unsigned gaps;
    int unsigned ovf;
    int unsigned nbytes;
    bit          seg;
    bit          any_skip;
    bit          int_seen;
    bit          bad;
    n = od_ref_pkg::od_trc_dec_items(h);
    ptr = rec_lo;
    matched = 0;
    first = 0;
    gaps = 0;
    seg = 1'b0;
    any_skip = bench_en || wrap;   // the start (bench enable, wrapped RAM) may be lost
    int_seen = 1'b0;
    bad = 1'b0;
    for (int unsigned i = 0; i < n && ptr < rec_hi && !bad; i++) begin
      int unsigned kind;
      bit [31:0]   pc;
      int unsigned aux;
      kind = item(h, i, 0);
      pc = item(h, i, 1);
      aux = item(h, i, 2);
      case (kind)
        IT_SYNC: begin
          if (aux != 0 || !seg) begin
            // a segment starts: its first record-level item decides where
            int unsigned x;
            int unsigned j;
            bit found;
            for (x = i + 1; x < n; x++) begin
              if (item(h, x, 0) == IT_INSN || item(h, x, 0) == IT_TRAP) break;
              if (item(h, x, 0) == IT_OFF || item(h, x, 0) == IT_GAP) break;
            end
            found = 1'b0;
            if (x < n && (item(h, x, 0) == IT_INSN || item(h, x, 0) == IT_TRAP)) begin
              int unsigned j32;
              bit          has32;
              has32 = 1'b0;
              j32 = 0;
              for (j = ptr; j < rec_hi; j++) begin
                if (recs[j].pc == item(h, x, 1) && ahead_ok(h, x, j, 32)) begin
                  if (!has32) j32 = j;
                  has32 = 1'b1;
                  if (!any_skip || ahead_ok(h, x, j, 0)) begin
                    found = 1'b1;
                    break;
                  end
                end
                if (!any_skip && recs[j].traced && !recs[j].unsure) break;
              end
              // no place matches the whole segment: the first that matches its start, so that
              // the comparison below names the first differing instruction
              if (!found && has32) begin
                j = j32;
                found = 1'b1;
              end
            end else begin
              continue;   // an empty segment
            end
            if (!found) begin
              if (j < rec_hi) begin
                tfail($sformatf("%s is traced by the filters but not in the trace %s",
                                           rec_str(j), "(before a SYNC)"));
              end else begin
                tfail($sformatf("no record matches the segment of the SYNC at %s",
                                           $sformatf("0x%08h (item %0d)", pc, i)));
              end
              bad = 1'b1;
              continue;
            end
            if (matched == 0) first = j;
            ptr = j;
            seg = 1'b1;
            any_skip = 1'b0;
            // an INT of the same event before its SYNC was not decodable (no sync yet)
            int_seen = recs[j].intr;
          end
        end
        IT_INT: begin
          if (!seg) continue;
          if (!recs[ptr].intr || recs[ptr].intr_id != aux[6:0] ||
              recs[ptr].intr_ovf != aux[7]) begin
            tfail($sformatf("interrupt entry (source %0d%s) in the trace, %s", aux[6:0],
                                       aux[7] ? ", overflow trap" : "", rec_str(ptr)));
            bad = 1'b1;
          end
          int_seen = 1'b1;
        end
        IT_INSN, IT_TRAP: begin
          rec_t e;
          if (!seg) continue;
          e = recs[ptr];
          if (e.pc != pc || e.trap != (kind == IT_TRAP) || (e.trap && e.cause != 6'(aux))) begin
            tfail($sformatf("the trace gives %s 0x%08h%s, the retire stream %s",
                                       (kind == IT_TRAP) ? "a trap at" : "pc", pc,
                                       (kind == IT_TRAP) ? $sformatf(" (cause %0d)", aux) : "",
                                       rec_str(ptr)));
            bad = 1'b1;
          end else if (e.intr && !int_seen) begin
            tfail($sformatf("no interrupt entry in the trace before %s", rec_str(ptr)));
            bad = 1'b1;
          end else if ((aux & IA_CHAIN) != 0 && (!e.chain || e.intr_id != aux[6:0])) begin
            tfail($sformatf("CHAIN (source %0d) in the trace, %s%s", aux[6:0],
                                       rec_str(ptr), e.chain ? "" : " is no tail chain"));
            bad = 1'b1;
          end else if ((aux & IA_RET) != 0 && (!e.mret || e.chain)) begin
            tfail($sformatf("RET in the trace, %s is no returning MRET", rec_str(ptr)));
            bad = 1'b1;
          end else if (e.chain && (aux & IA_CHAIN) == 0) begin
            tfail($sformatf("%s is a tail chain, the trace has no CHAIN",
                                       rec_str(ptr)));
            bad = 1'b1;
          end else if (item(h, i, 3) != 32'(e.priv)) begin
            tfail($sformatf("the trace gives privilege %0d for %s (model: %0d)",
                                       item(h, i, 3), rec_str(ptr), e.priv));
            bad = 1'b1;
          end else if (!e.traced && !e.unsure) begin
            tfail($sformatf("%s is in the trace, the filters do not trace it",
                                       rec_str(ptr)));
            bad = 1'b1;
          end
          int_seen = 1'b0;
          matched++;
          ptr++;
        end
        IT_OFF: begin
          // the OFF carries the next_pc of the last traced record: the record after it
          if (end_off && seg && recs[ptr].pc != pc) begin
            tfail($sformatf("OFF at 0x%08h (item %0d) after the last decoded record, %s%s", pc, i,
                            "the retire stream goes on at ", rec_str(ptr)));
            bad = 1'b1;
          end
          seg = 1'b0;
        end
        IT_GAP: begin
          seg = 1'b0;
          any_skip = 1'b1;
          gaps++;
        end
        default: ;
      endcase
    end
    if (bad) return;
    // a filled stop-when-full RAM ends inside a packet: the rest was discarded by design
    if (ram_full && (dec_ok || truncated(why))) begin
      $display("TRACE note: the RAM is full%s; %0d later records are not in it",
               dec_ok ? "" : $sformatf(" and ends inside a packet (%s)", why), rec_hi - ptr);
      dec_ok = 1'b1;
      ptr = rec_hi;
    end
    if (!dec_ok && ptr < rec_hi) begin
      tfail($sformatf("undecodable trace (%0d records matched): %s", matched, why));
      return;
    end
    if (!dec_ok) begin
      $display("TRACE note: after the end of the test: %s", why);
    end
    for (int unsigned j = ptr; j < rec_hi; j++) begin
      if (recs[j].traced && !recs[j].unsure && !any_skip) begin
        tfail($sformatf("missing trace at the end: %s and %0d later records", rec_str(j),
                        rec_hi - j - 1));
        return;
      end
    end
    if (end_off && (n == 0 || item(h, n - 1, 0) != IT_OFF)) begin
      int unsigned left;
      left = 0;
      for (int unsigned j = ptr; j < rec_hi; j++) left += int'(recs[j].traced);
      tfail($sformatf({"the stream (%0d bytes) ends %s, not with the OFF of the stop: %0d ",
                       "records of the traced stretch after the last decoded one (%s)"},
                      od_ref_pkg::od_trc_dec_bytes(h),
                      (n == 0) ? "without items" :
                      $sformatf("with item kind %0d at 0x%08h", item(h, n - 1, 0),
                                item(h, n - 1, 1)), left,
                      (ptr < rec_hi) ? rec_str(ptr) : "none"));
      return;
    end
    if (matched == 0 && rec_hi != rec_lo) begin
      tfail("no record of the run is in the trace");
      return;
    end
    if (min_frac != 0 && matched * 100 < min_frac * (rec_hi - rec_lo)) begin
      tfail($sformatf("%0d of %0d records traced, below %0d %%", matched, rec_hi - rec_lo,
                      min_frac));
    end
    ovf = od_ref_pkg::od_trc_dec_count(h, P_OVF);
    nbytes = od_ref_pkg::od_trc_dec_bytes(h);
    if (ovf_mode == "forbid" && (ovf != 0 || lost != 0 || stat[1])) begin
      tfail($sformatf("packets lost: %0d OVF packets, TRLOST %0d, TRSTAT.OVF %0d",
                                 ovf, lost, stat[1]));
    end
    if (ovf_mode == "require" && (ovf == 0 || lost == 0)) begin
      tfail($sformatf("no loss (%0d OVF packets, TRLOST %0d): the test needs one", ovf,
                                 lost));
    end
    $display("%s", $sformatf({"TRACE %s%s %s: %0d bytes (%s), %0d packets, %0d of %0d records ",
                              "matched (first #%0d), %0d overflow gaps, TRLOST %0d, %0.3f bytes ",
                              "per traced instruction, cycle at the end of the test %0d"},
                             tag, cfg.test_name, cfg.cfg_name, nbytes, readback, pkts(h), matched,
                             rec_hi - rec_lo, first, gaps, lost,
                             (matched == 0) ? 0.0 : real'(nbytes) / real'(matched), done_cycle));
  endfunction

  local function void dump(chandle h, bit [31:0] lost, bit [31:0] stat);
    string s;
    s = "";
    for (int unsigned t = 0; t < 14; t++) begin
      s = {s, $sformatf(" %0d", od_ref_pkg::od_trc_dec_count(h, t))};
    end
    $display("TRACE packets by type (PAD BMAP ITGT EXC INT RET CHAIN SYNC OVF HALT RESUME OFF %s",
             $sformatf("LCTX TS):%s; %0d bytes, %0d items, %0d records, TRLOST %0d, TRSTAT 0x%0h",
                       s, od_ref_pkg::od_trc_dec_bytes(h), od_ref_pkg::od_trc_dec_items(h),
                       recs.size(), lost, stat));
    if (!$test$plusargs("trc_dump")) return;
    for (int unsigned i = 0; i < od_ref_pkg::od_trc_dec_items(h); i++) begin
      $display("TRACE item %0d: kind %0d pc 0x%08h aux 0x%0h priv %0d packet %0d", i,
               item(h, i, 0), item(h, i, 1), item(h, i, 2), item(h, i, 3), item(h, i, 4));
    end
  endfunction

  local function int unsigned pkts(chandle h);
    int unsigned s;
    s = 0;
    for (int unsigned t = 1; t < 14; t++) s += od_ref_pkg::od_trc_dec_count(h, t);
    return s;
  endfunction

endclass
