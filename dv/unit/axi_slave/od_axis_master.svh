// od_axis_master: AXI4 master of the testbench, with its checks. Generates random bursts (or the
// back-to-back streams of the performance tests), drives AW, W and AR with random valid delays
// (W may lead its AW), and B and R ready with random back-pressure. A read is not started while
// an overlapping write is between generation and B, nor a write while an overlapping read is in
// flight, so every read has one expected value; overlapping writes may be in flight together.
// Checked: B and R IDs and responses, RLAST, read data on the beat's byte lanes against the
// reference memory, the slave page's ordering (responses in request order per direction, so in
// order per ID), B only after the last W beat, at most Cfg.axis_outstanding bursts accepted per
// direction. The reference memory takes a write when its B arrives (writes complete in AW order).
class od_axis_master;
  localparam int unsigned RecentCycles = 64;  // a reset may still cut off a merged partial write

  virtual od_axis_if vif;
  od_axis_cfg        cfg;
  od_axis_rng        rng;
  od_axis_model      model;
  od_axis_status     st;
  bit                enable;   // generate new bursts
  od_axis_txn        aw_q[$];  // AW not yet taken
  od_axis_txn        w_q[$];   // W beats not yet all taken, in AW order
  od_axis_txn        ar_q[$];  // AR not yet taken
  od_axis_txn        wr_fl[$];  // writes from generation to B
  od_axis_txn        rd_fl[$];  // reads from generation to the last R beat
  od_axis_txn        recent[$];  // writes answered in the last RecentCycles cycles
  bit                aw_pres;
  bit                w_pres;
  bit                ar_pres;
  bit                b_rdy;
  bit                r_rdy;
  int unsigned       wr_out;  // AW taken, B not yet
  int unsigned       rd_out;  // AR taken, last R not yet
  bit [31:0]         perf_wr_off;
  bit [31:0]         perf_rd_off;
  int unsigned       idle;  // cycles without any handshake while bursts are in flight
  // Bank words written per bank lane: expected from the answered bursts, granted at the ports
  int unsigned       wr_words_exp[NB];
  int unsigned       wr_words_gnt[NB];
  // Counts
  int unsigned       n_w;
  int unsigned       n_r;
  int unsigned       n_b;
  int unsigned       n_rlast;
  int unsigned       n_err_b;
  int unsigned       n_err_r;
  int unsigned       n_excl;
  int unsigned       n_narrow;
  int unsigned       n_kind[3];  // FIXED, INCR, WRAP bursts answered OKAY
  int unsigned       max_wr_out;
  int unsigned       max_rd_out;

  function new(virtual od_axis_if vif, od_axis_cfg cfg, od_axis_rng rng, od_axis_model model,
               od_axis_status st);
    this.vif    = vif;
    this.cfg    = cfg;
    this.rng    = rng;
    this.model  = model;
    this.st     = st;
    perf_wr_off = 0;
    perf_rd_off = 0;
    clear();
  endfunction

  function void clear();
    aw_q.delete();
    w_q.delete();
    ar_q.delete();
    wr_fl.delete();
    rd_fl.delete();
    aw_pres = 1'b0;
    w_pres  = 1'b0;
    ar_pres = 1'b0;
    wr_out  = 0;
    rd_out  = 0;
    idle    = 0;
    for (int b = 0; b < NB; b++) begin
      wr_words_exp[b] = 0;
      wr_words_gnt[b] = 0;
    end
  endfunction

  // Bank words of a write per lane (doc/tcm.rst: the bank is offset bit 2 of a DTCM, bit 3 of
  // the ITCM; a word without an enabled byte is not written)
  function void count_words(od_axis_txn x, ref int unsigned n[NB]);
    bit [31:0]   a;
    int unsigned wb;
    bit          hit[NB];
    if (x.err) return;
    wb = word_bytes(x.tcm);
    for (int k = 0; k < x.beats(); k++) begin
      for (int b = 0; b < NB; b++) hit[b] = 1'b0;
      for (int i = x.lo[k]; i <= x.hi[k]; i++) begin
        a = (x.baddr[k] / 8) * 8 + i;
        if (x.strb[k][i]) hit[(a / wb) % NB] = 1'b1;
      end
      for (int b = 0; b < NB; b++) n[b] += 32'(hit[b]);
    end
  endfunction

  // Slave write grants of this cycle (after the B of this cycle was checked)
  function void count_grants();
    for (int t = 0; t < NumTcm; t++) begin
      for (int b = 0; b < NB; b++) begin
        if (vif.slv_gnt[t][b] && vif.slv_we[t][b]) wr_words_gnt[b]++;
      end
    end
  endfunction

  function bit busy();
    return (wr_fl.size() + rd_fl.size()) != 0;
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Generation
  // -----------------------------------------------------------------------------------------------
  function bit [31:0] pick_addr(int unsigned nb, int unsigned n, bit [1:0] burst);
    int unsigned t;
    int unsigned w;
    int unsigned sz;
    int unsigned off;
    int unsigned bound;
    bit [31:0]   a;
    if (rng.chance(cfg.p_oor)) begin
      case (rng.below(4))
        0: a = Cfg.periph_base + rng.below(Cfg.periph_bytes);
        1: a = tcm_base(0) + tcm_size(0) + rng.below(64);  // just past the ITCM
        2: a = tcm_base(2) + tcm_size(2) + rng.below(4096);  // just past the Y DTCM
        default: a = 32'h8000_0000 | rng.next();
      endcase
      return a;
    end
    w = rng.below(cfg.w_tcm[0] + cfg.w_tcm[1] + cfg.w_tcm[2]);
    t = (w < cfg.w_tcm[0]) ? 0 : (w < cfg.w_tcm[0] + cfg.w_tcm[1]) ? 1 : 2;
    sz = tcm_size(t);
    if (rng.chance(cfg.p_cross) && burst == 2'd1) begin
      // End near a 4 KB page end or the TCM end, so that long bursts cross it
      bound = (sz <= 4096 || rng.chance(500)) ? sz : 4096 * rng.range(1, sz / 4096);
      off   = bound - rng.range(1, 64) * nb;
      if (off >= sz) off = 0;
    end else if (rng.chance(cfg.p_anywhere)) begin
      off = rng.below(sz);
    end else if (rng.chance(500)) begin
      off = rng.below(cfg.win);
    end else begin
      off = sz - 1 - rng.below(cfg.win);
    end
    off = (off / nb) * nb;
    if (burst != 2'd2 && rng.chance(cfg.p_unaligned)) off += rng.below(nb);
    if (burst == 2'd2 && rng.chance(cfg.p_badalign) && nb > 1) off += rng.range(1, nb - 1);
    return tcm_base(t) + off;
  endfunction

  function od_axis_txn random_txn(bit wr);
    od_axis_txn  x;
    int unsigned r;
    int unsigned nb;
    x          = new();
    x.is_write = wr;
    x.id       = 4'(rng.next()) & cfg.id_mask;
    x.lock     = rng.chance(cfg.p_excl);
    r          = rng.below(1000);
    if (r < cfg.p_badburst) x.burst = 2'd3;
    else if (r < cfg.p_badburst + cfg.p_wrap) x.burst = 2'd2;
    else if (r < cfg.p_badburst + cfg.p_wrap + cfg.p_fixed) x.burst = 2'd0;
    else x.burst = 2'd1;
    if (rng.chance(cfg.p_badsize)) x.size = 3'(rng.range(4, 7));
    else if (rng.chance(cfg.p_narrow)) x.size = 3'(rng.below(3));
    else x.size = 3'd3;
    case (x.burst)
      2'd2: begin
        x.len = 8'((2 << rng.below(4)) - 1);
        if (rng.chance(cfg.p_badlen)) x.len = 8'(rng.below(24));
      end
      2'd0: x.len = rng.chance(cfg.p_badlen) ? 8'(rng.range(16, 40)) : 8'(rng.below(16));
      default: x.len = rng.chance(cfg.p_long) ? 8'(rng.below(256)) : 8'(rng.below(16));
    endcase
    nb     = (x.size > 3) ? 8 : (1 << x.size);
    x.addr = pick_addr(nb, x.beats(), x.burst);
    return x;
  endfunction

  function od_axis_txn perf_txn(bit wr);
    od_axis_txn  x;
    int unsigned span;
    int unsigned half;
    int unsigned area;
    bit [31:0]   off;
    x          = new();
    x.is_write = wr;
    x.id       = wr ? 4'(n_b) : 4'(n_rlast);
    x.burst    = 2'd1;
    x.size     = 3'd3;
    x.len      = 8'(cfg.perf_len);
    x.lock     = 1'b0;
    // Below the core window; with both directions, writes use the lower half and reads the upper
    // half. Each walks bursts of consecutive addresses that stay inside a 4 KB page.
    area       = tcm_size(cfg.perf_tcm) - od_axis_core::CoreWin;
    half       = (cfg.perf_rd && cfg.perf_wr) ? area / 2 : area;
    // A burst longer than the area (small TCMs) is shortened to fit
    if ((cfg.perf_len + 1) * 8 > half) x.len = 8'(half / 8 - 1);
    span       = x.beats() * 8;
    off        = wr ? perf_wr_off : perf_rd_off;
    if ((off % 4096) + span > 4096) off = (off / 4096 + 1) * 4096;
    if (off + span > half) off = 0;
    x.addr = tcm_base(cfg.perf_tcm) + off + ((wr || !cfg.perf_wr) ? 0 : half);
    if (wr) perf_wr_off = off + span;
    else perf_rd_off = off + span;
    return x;
  endfunction

  function void fill_write(od_axis_txn x);
    x.data = new[x.beats()];
    x.strb = new[x.beats()];
    for (int k = 0; k < x.beats(); k++) begin
      x.data[k] = rng.next64();
      x.strb[k] = '0;
      for (int i = x.lo[k]; i <= x.hi[k]; i++) x.strb[k][i] = 1'b1;
      if (!cfg.perf_wr && !rng.chance(cfg.p_full_strb)) x.strb[k] &= 8'(rng.next());
      if (!cfg.perf_wr && rng.chance(cfg.p_strb_out)) x.strb[k] |= 8'(rng.next());
    end
  endfunction

  // Window of the core loads: never written by the master
  function bit hits_core_window(od_axis_txn x);
    bit [31:0] w;
    if (x.err) return 1'b0;
    w = tcm_base(x.tcm) + tcm_size(x.tcm) - od_axis_core::CoreWin;
    return x.fp_hi >= w;
  endfunction

  function void generate_one();
    od_axis_txn x;
    bit         wr;
    if (!enable) return;
    if (cfg.perf_wr || cfg.perf_rd) begin
      if (cfg.perf_wr && aw_q.size() < 2) begin
        x = perf_txn(1'b1);
        model.expect_burst(x);
        fill_write(x);
        push(x);
      end
      if (cfg.perf_rd && ar_q.size() < 2) begin
        x = perf_txn(1'b0);
        model.expect_burst(x);
        push(x);
      end
      return;
    end
    if (!rng.chance(cfg.p_gen)) return;
    wr = rng.chance(cfg.p_write);
    if ((wr ? wr_fl.size() : rd_fl.size()) >= cfg.max_fl) return;
    x = random_txn(wr);
    model.expect_burst(x);
    if (wr && hits_core_window(x)) return;
    if (wr) begin
      foreach (rd_fl[i]) if (x.overlaps(rd_fl[i])) return;
      fill_write(x);
    end else begin
      foreach (wr_fl[i]) if (x.overlaps(wr_fl[i])) return;
    end
    push(x);
  endfunction

  // A read of the same burst as a write just answered, ahead of every other waiting read
  function void read_back(od_axis_txn w);
    od_axis_txn x;
    int         idx;
    foreach (wr_fl[i]) if (w.overlaps(wr_fl[i])) return;
    x          = new();
    x.is_write = 1'b0;
    x.id       = w.id;
    x.addr     = w.addr;
    x.len      = w.len;
    x.size     = w.size;
    x.burst    = w.burst;
    x.lock     = 1'b0;
    model.expect_burst(x);
    x.attr = {rng.next64(), rng.next64()};
    // rd_fl stays in AR order: the reads already taken, then ar_q (whose head may be presented)
    idx = 0;
    while (idx < rd_fl.size() && rd_fl[idx].ax_sent) idx++;
    if (ar_pres) begin
      ar_q.insert(1, x);
      rd_fl.insert(idx + 1, x);
    end else begin
      ar_q.push_front(x);
      rd_fl.insert(idx, x);
    end
  endfunction

  function void push(od_axis_txn x);
    x.attr = {rng.next64(), rng.next64()};
    if (x.is_write) begin
      aw_q.push_back(x);
      w_q.push_back(x);
      wr_fl.push_back(x);
    end else begin
      ar_q.push_back(x);
      rd_fl.push_back(x);
    end
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Drive (before the rising edge)
  // -----------------------------------------------------------------------------------------------
  function od_axi_pkg::slv_ax_t ax_of(od_axis_txn x);
    od_axi_pkg::slv_ax_t a;
    a       = od_axi_pkg::slv_ax_t'(x.attr);  // cache, protection, QoS: random per burst
    a.id    = x.id;
    a.addr  = x.addr;
    a.len   = x.len;
    a.size  = x.size;
    a.burst = x.burst;
    a.lock  = x.lock;
    return a;
  endfunction

  function void drive();
    axi_req_t q;
    // Fields of channels without valid are random: the slave must ignore them
    q = axi_req_t'({rng.next64(), rng.next64(), rng.next64(), rng.next64(), rng.next64()});
    if (!aw_pres && aw_q.size() > 0 && rng.chance(cfg.p_aw_valid)) aw_pres = 1'b1;
    if (!w_pres && w_q.size() > 0 && rng.chance(cfg.p_w_valid)) w_pres = 1'b1;
    if (!ar_pres && ar_q.size() > 0 && rng.chance(cfg.p_ar_valid)) ar_pres = 1'b1;
    q.aw_valid = aw_pres;
    q.w_valid  = w_pres;
    q.ar_valid = ar_pres;
    if (aw_pres) q.aw = ax_of(aw_q[0]);
    if (ar_pres) q.ar = ax_of(ar_q[0]);
    if (w_pres) begin
      q.w.data = w_q[0].data[w_q[0].w_sent];
      q.w.strb = w_q[0].strb[w_q[0].w_sent];
      q.w.last = (w_q[0].w_sent == 32'(w_q[0].len));
    end
    b_rdy     = rng.chance(cfg.p_b_ready);
    r_rdy     = rng.chance(cfg.p_r_ready);
    q.b_ready = b_rdy;
    q.r_ready = r_rdy;
    vif.axi_req = q;
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Sample (after the inputs settle): handshakes of this cycle
  // -----------------------------------------------------------------------------------------------
  function od_axis_txn oldest_with_id(ref od_axis_txn fl[$], input bit [3:0] id);
    foreach (fl[i]) if (fl[i].id == id && fl[i].ax_sent) return fl[i];
    return null;
  endfunction

  function void on_b(od_axi_pkg::slv_b_t b);
    od_axis_txn x;
    x = oldest_with_id(wr_fl, b.id);
    if (x == null) begin
      st.error($sformatf("B with ID %0d and no write of that ID outstanding", b.id));
      return;
    end
    if (x != wr_fl[0]) begin
      st.error($sformatf("B of %s before the older %s (writes answer in AW order)", x.str(),
                         wr_fl[0].str()));
    end
    if (x.w_sent != x.beats()) st.error($sformatf("B of %s before its last W beat", x.str()));
    // A write is complete at its grant: B only after every word up to this burst was granted
    count_words(x, wr_words_exp);
    for (int b = 0; b < NB; b++) begin
      if (wr_words_gnt[b] < wr_words_exp[b]) begin
        st.error($sformatf("B of %s before its words were granted (lane %0d: %0d of %0d)",
                           x.str(), b, wr_words_gnt[b], wr_words_exp[b]));
      end
    end
    if (b.resp != (x.err ? 2'(od_axi_pkg::RESP_SLVERR) : 2'(od_axi_pkg::RESP_OKAY))) begin
      st.error($sformatf("B of %s: resp %0d", x.str(), b.resp));
    end
    foreach (wr_fl[i]) if (wr_fl[i] == x) wr_fl.delete(i);
    model.apply_write(x);
    if (enable && !x.err && !cfg.perf_wr && rng.chance(cfg.p_raw)) read_back(x);
    x.done_cycle = st.cycle;
    recent.push_back(x);
    wr_out--;
    n_b++;
    if (x.err) n_err_b++;
    else n_kind[x.burst]++;
    if (x.lock) n_excl++;
    if (x.size < 3) n_narrow++;
  endfunction

  function void on_r(od_axi_pkg::slv_r_t r);
    od_axis_txn  x;
    int unsigned k;
    string       m;
    x = oldest_with_id(rd_fl, r.id);
    if (x == null) begin
      st.error($sformatf("R with ID %0d and no read of that ID outstanding", r.id));
      return;
    end
    if (x != rd_fl[0]) begin
      st.error($sformatf("R of %s before the older %s (reads answer in AR order)", x.str(),
                         rd_fl[0].str()));
    end
    k = x.r_got;
    if (r.resp != (x.err ? 2'(od_axi_pkg::RESP_SLVERR) : 2'(od_axi_pkg::RESP_OKAY))) begin
      st.error($sformatf("R beat %0d of %s: resp %0d", k, x.str(), r.resp));
    end
    if (r.last != (k == 32'(x.len))) begin
      st.error($sformatf("R beat %0d of %s: RLAST %0d", k, x.str(), r.last));
    end
    if (!x.err) begin
      m = model.check_read(x, k, r.data);
      if (m != "") st.error($sformatf("R beat %0d of %s: %s", k, x.str(), m));
    end
    x.r_got++;
    n_r++;
    if (k == 32'(x.len)) begin
      foreach (rd_fl[i]) if (rd_fl[i] == x) rd_fl.delete(i);
      rd_out--;
      n_rlast++;
      if (x.err) n_err_r++;
      else n_kind[x.burst]++;
      if (x.lock) n_excl++;
      if (x.size < 3) n_narrow++;
    end
  endfunction

  function void sample();
    axi_rsp_t p;
    bit       any;
    p   = vif.axi_rsp;
    any = 1'b0;
    if (p.b_valid && wr_out == 0) st.error("B valid with no write outstanding");
    if (p.r_valid && rd_out == 0) st.error("R valid with no read outstanding");
    if (aw_pres && p.aw_ready) begin
      aw_q[0].ax_sent = 1'b1;
      void'(aw_q.pop_front());
      aw_pres = 1'b0;
      wr_out++;
      if (wr_out > max_wr_out) max_wr_out = wr_out;
      if (wr_out > NOut) st.error($sformatf("%0d write bursts accepted (limit %0d)", wr_out, NOut));
      any = 1'b1;
    end
    if (ar_pres && p.ar_ready) begin
      ar_q[0].ax_sent = 1'b1;
      void'(ar_q.pop_front());
      ar_pres = 1'b0;
      rd_out++;
      if (rd_out > max_rd_out) max_rd_out = rd_out;
      if (rd_out > NOut) st.error($sformatf("%0d read bursts accepted (limit %0d)", rd_out, NOut));
      any = 1'b1;
    end
    if (w_pres && p.w_ready) begin
      w_q[0].w_sent++;
      if (w_q[0].w_sent == w_q[0].beats()) void'(w_q.pop_front());
      w_pres = 1'b0;
      n_w++;
      any = 1'b1;
    end
    if (p.b_valid && b_rdy) begin
      on_b(p.b);
      any = 1'b1;
    end
    if (p.r_valid && r_rdy) begin
      on_r(p.r);
      any = 1'b1;
    end
    while (recent.size() > 0 && recent[0].done_cycle + RecentCycles < st.cycle) begin
      void'(recent.pop_front());
    end
    idle = (any || !busy()) ? 0 : idle + 1;
    if (idle == 5000) st.error($sformatf("no handshake for %0d cycles", idle));
  endfunction

  // Reset under traffic: every write that may have been cut off becomes unknown
  function void on_reset();
    foreach (wr_fl[i]) if (wr_fl[i].ax_sent) model.forget_write(wr_fl[i]);
    foreach (recent[i]) model.forget_write(recent[i]);
    recent.delete();
    clear();
  endfunction
endclass
