// od_axi_scoreboard: reference of the design's AXI4 slave port. Keeps a byte shadow of the
// three TCMs: the program image, every committed program store (from the retire records) and
// every write burst of the AXI master agent (applied when its B arrives), and checks, from
// doc/axi_slave.rst:
//   * B and every R beat: OKAY for a legal burst (exclusives included), SLVERR on every beat of
//     an illegal or out-of-range burst (od_axi_txn::expect_error);
//   * R data on the byte lanes of every beat of a legal read against the shadow;
//   * an illegal write changes nothing (its bytes keep their shadow value, read back through
//     the slave and compared through the backdoor at the end).
// Expected values need one order between the agent's writes and reads: the agent never has a
// read in flight that overlaps a write in flight (od_axi_mst_agent), so every read byte has one
// agent-written value. Program stores reach the bank from the store buffer at a time the ports
// do not show: a read that starts within SETTLE cycles of a program store to one of its bytes
// may see the value before or after that store. The agent writes only regions announced as
// reserved for it (add_region); a program access to such a region is an error, since the
// reference model does not see the agent's writes. final_check() compares every TCM byte the
// program never stored to with the design's RAM through the backdoor.
class od_axi_scoreboard extends od_retire_listener;

  localparam longint unsigned SETTLE = 2000;

  typedef struct {
    bit [7:0]        v;
    longint unsigned valid_to;
  } old_t;

  typedef struct {
    bit [31:0] base;
    bit [31:0] size;
  } region_t;

  od_tb_cfg        cfg;
  od_pkg::od_cfg_t c;
  od_test_status   st;
  bit [7:0]        itcm_b[];
  bit [7:0]        xdtcm_b[];
  bit [7:0]        ydtcm_b[];
  bit              prog_w[3][];       // stored to by the program
  bit              unknown[3][];      // written by a burst cut off by a reset
  old_t            hist[longint unsigned][$];
  region_t         regions[$];
  bit              ecc_ue[bit [31:0]];  // uncorrectable words (word address), set by the test
  longint unsigned forget_to;           // writes with B up to this cycle are forgotten
  longint unsigned n_ecc_err;           // ECC SLVERR responses expected (beats and B)
  longint unsigned now;               // AXI agent cycle, set every cycle by the agent
  // counts
  longint unsigned n_reads;
  longint unsigned n_writes;
  longint unsigned n_err_exp;
  longint unsigned bytes_checked;
  longint unsigned prog_stores;
  int              errors;

  function new(od_tb_cfg cf, od_test_status s);
    cfg = cf;
    c = cf.dut_cfg;
    st = s;
    itcm_b = new[c.itcm_bytes];
    xdtcm_b = new[c.xdtcm_bytes];
    ydtcm_b = new[c.ydtcm_bytes];
    prog_w[0] = new[c.itcm_bytes];
    prog_w[1] = new[c.xdtcm_bytes];
    prog_w[2] = new[c.ydtcm_bytes];
    unknown[0] = new[c.itcm_bytes];
    unknown[1] = new[c.xdtcm_bytes];
    unknown[2] = new[c.ydtcm_bytes];
    now = 0;
    n_reads = 0;
    n_writes = 0;
    n_err_exp = 0;
    bytes_checked = 0;
    prog_stores = 0;
    errors = 0;
    forget_to = 0;
    n_ecc_err = 0;
  endfunction

  // ---- ECC expectations (set by a test from its own knowledge of the words) -----------------
  function void set_ue(bit [31:0] a, bit ue);
    bit [31:0] w;
    w = {a[31:2], 2'b00};
    if (ue) ecc_ue[w] = 1'b1;
    else if (ecc_ue.exists(w)) ecc_ue.delete(w);
  endfunction

  function bit is_ue(bit [31:0] a);
    return ecc_ue.exists({a[31:2], 2'b00});
  endfunction

  // An initialization engine zeroes TCM t at cycle `now`: reads starting up to old_to may still
  // see the old bytes; writes whose B arrives up to forget_until are forgotten (they may have
  // been granted before the start, then overwritten)
  function void init_tcm(int t, longint unsigned old_to, longint unsigned forget_until);
    int unsigned sz;
    sz = (t == 0) ? c.itcm_bytes : (t == 1) ? c.xdtcm_bytes : c.ydtcm_bytes;
    for (int unsigned off = 0; off < sz; off++) begin
      old_t o;
      o.v = get(t, off);
      o.valid_to = old_to;
      if (o.v != 8'd0) begin
        hist[key(t, off)].push_back(o);
        if (hist[key(t, off)].size() > 8) void'(hist[key(t, off)].pop_front());
      end
      put(t, off, 8'd0);
    end
    foreach (ecc_ue[w]) if (od_axi_txn::tcm_of(c, w) == t) ecc_ue.delete(w);
    forget_to = forget_until;
  endfunction

  // The whole TCM t is 0 (an initialization the reads do not race), no history
  function void zero_tcm(int t);
    int unsigned sz;
    sz = (t == 0) ? c.itcm_bytes : (t == 1) ? c.xdtcm_bytes : c.ydtcm_bytes;
    for (int unsigned off = 0; off < sz; off++) begin
      put(t, off, 8'd0);
      if (hist.exists(key(t, off))) hist.delete(key(t, off));
    end
  endfunction

  // Read beat n reads an uncorrectable word (a byte lane in it)
  function bit beat_ue(od_axi_txn t, int unsigned n);
    int unsigned lo;
    int unsigned hi;
    bit [31:0]   base;
    t.lanes(n, lo, hi);
    base = (t.beat_addr(n) / od_axi_txn::DATA_BYTES) * od_axi_txn::DATA_BYTES;
    for (int unsigned l = lo; l <= hi; l++) if (is_ue(base + l)) return 1'b1;
    return 1'b0;
  endfunction

  // Bank-request strobes of beat n for the word (DTCM) or line (ITCM) at byte address a
  local function bit [7:0] req_strb(od_axi_txn t, int unsigned n, bit [31:0] a, bit itcm);
    int unsigned lo;
    int unsigned hi;
    bit [7:0]    s;
    t.lanes(n, lo, hi);
    s = 8'h00;
    for (int unsigned l = lo; l <= hi; l++) if (t.strb[n][l]) s[l] = 1'b1;
    if (itcm) return s;
    return a[2] ? {4'h0, s[7:4]} : {4'h0, s[3:0]};
  endfunction

  // Write beat n: per word of the beat, 1 when its request is a partial write into an
  // uncorrectable word (the word is not written). Returns the mask of the 8 lanes not written.
  function bit [7:0] beat_ue_lanes(od_axi_txn t, int unsigned n);
    bit [31:0] base;
    bit [7:0]  m;
    int        tc;
    base = (t.beat_addr(n) / od_axi_txn::DATA_BYTES) * od_axi_txn::DATA_BYTES;
    tc = od_axi_txn::tcm_of(c, base);
    m = 8'h00;
    if (tc == 0) begin
      bit [7:0] s;
      s = req_strb(t, n, base, 1'b1);
      if (s != 8'hff && s != 8'h00 &&
          ((is_ue(base) && s[3:0] != 4'h0) || (is_ue(base + 4) && s[7:4] != 4'h0))) begin
        m = 8'hff;
      end
    end else begin
      for (int h = 0; h < 2; h++) begin
        bit [7:0] s;
        s = req_strb(t, n, base + 4 * h, 1'b0);
        if (s[3:0] != 4'hf && s[3:0] != 4'h0 && is_ue(base + 4 * h)) m[4 * h +: 4] = 4'hf;
      end
    end
    return m;
  endfunction

  // The program image, as loaded into the design and the model
  function void load(od_mem_image img);
    for (int unsigned i = 0; i < c.itcm_bytes; i++) itcm_b[i] = img.itcm[i / 4][8 * (i % 4) +: 8];
    for (int unsigned i = 0; i < c.xdtcm_bytes; i++)
      xdtcm_b[i] = img.xdtcm[i / 4][8 * (i % 4) +: 8];
    for (int unsigned i = 0; i < c.ydtcm_bytes; i++)
      ydtcm_b[i] = img.ydtcm[i / 4][8 * (i % 4) +: 8];
    for (int t = 0; t < 3; t++) begin
      foreach (prog_w[t][i]) prog_w[t][i] = 1'b0;
      foreach (unknown[t][i]) unknown[t][i] = 1'b0;
    end
    hist.delete();
  endfunction

  function void add_region(bit [31:0] base, bit [31:0] size);
    region_t r;
    r.base = base;
    r.size = size;
    regions.push_back(r);
  endfunction

  function bit in_region(bit [31:0] a);
    foreach (regions[i]) if (a >= regions[i].base && a - regions[i].base < regions[i].size)
      return 1'b1;
    return 1'b0;
  endfunction

  local function bit [31:0] tcm_base(int t);
    return (t == 0) ? c.itcm_base : (t == 1) ? c.xdtcm_base : c.ydtcm_base;
  endfunction

  function bit [7:0] get(int t, int unsigned off);
    if (t == 0) return itcm_b[off];
    if (t == 1) return xdtcm_b[off];
    return ydtcm_b[off];
  endfunction

  local function void put(int t, int unsigned off, bit [7:0] v);
    if (t == 0) itcm_b[off] = v;
    else if (t == 1) xdtcm_b[off] = v;
    else ydtcm_b[off] = v;
  endfunction

  local function longint unsigned key(int t, int unsigned off);
    return (longint'(t) << 32) | longint'(off);
  endfunction

  // Value of byte a as the shadow holds it now (for tests that need it)
  function bit [7:0] byte_at(bit [31:0] a);
    int t;
    t = od_axi_txn::tcm_of(c, a);
    if (t < 0) return 8'd0;
    return get(t, a - tcm_base(t));
  endfunction

  // A read that started at cycle t_start may return v for byte (t, off)
  local function bit acceptable(int t, int unsigned off, bit [7:0] v, longint unsigned t_start);
    longint unsigned k;
    if (get(t, off) == v) return 1'b1;
    k = key(t, off);
    if (hist.exists(k)) begin
      foreach (hist[k][i]) if (hist[k][i].v == v && hist[k][i].valid_to >= t_start) return 1'b1;
    end
    return 1'b0;
  endfunction

  local function void err(string msg);
    errors++;
    st.fail("axi scoreboard", msg);
  endfunction

  // ---- program side (retire records) --------------------------------------------------------
  virtual function void write(od_retire_txn tr);
    if (tr.rec.trap || tr.rec.pred_off) return;
    for (int m = 0; m < 2; m++) begin
      od_pkg::od_retire_mem_t a;
      int unsigned            n;
      a = tr.rec.mem[m];
      if (a.kind == od_pkg::MEMK_NONE) continue;
      n = 1 << a.size;
      for (int unsigned i = 0; i < n; i++) begin
        bit [31:0] ba;
        int        t;
        int unsigned off;
        ba = a.addr + i;
        t = od_axi_txn::tcm_of(c, ba);
        if (t < 0) continue;
        if (in_region(ba)) begin
          err($sformatf("program %s at %08h (pc %08h) inside a region reserved for the AXI agent",
                        (a.kind == od_pkg::MEMK_STORE) ? "store" : "load", ba, tr.rec.pc));
          return;
        end
        if (a.kind != od_pkg::MEMK_STORE) continue;
        off = ba - tcm_base(t);
        begin
          old_t o;
          o.v = get(t, off);
          o.valid_to = now + SETTLE;
          hist[key(t, off)].push_back(o);
          if (hist[key(t, off)].size() > 8) void'(hist[key(t, off)].pop_front());
        end
        put(t, off, a.wdata[8 * i +: 8]);
        prog_w[t][off] = 1'b1;
      end
      if (a.kind == od_pkg::MEMK_STORE) prog_stores++;
    end
  endfunction

  // ---- AXI side (od_axi_mst_monitor) ---------------------------------------------------------
  function void write_done(od_axi_txn t);
    string why;
    bit    e;
    n_writes++;
    e = t.expect_error(c, why);
    if (e) n_err_exp++;
    // ECC: partial-strobe requests into uncorrectable words (decided for every beat before the
    // burst's full-strobe requests clean their words)
    begin
      bit ecc_e;
      bit [7:0] nw[$];
      bit fgt;
      ecc_e = 1'b0;
      if (!e) begin
        for (int unsigned n = 0; n < t.beats(); n++) begin
          bit [7:0] m;
          m = beat_ue_lanes(t, n);
          nw.push_back(m);
          if (m != 8'h00) ecc_e = 1'b1;
        end
      end
      if (ecc_e) n_ecc_err++;
      if ((e || ecc_e) && t.bresp != od_axi_pkg::RESP_SLVERR) begin
        err($sformatf("%s: B %0d, expected SLVERR (%s)", t.sprint(), t.bresp,
                      e ? why : "partial write into an uncorrectable word"));
        return;
      end
      if (!e && !ecc_e && t.bresp != od_axi_pkg::RESP_OKAY) begin
        err($sformatf("%s: B %0d, expected OKAY", t.sprint(), t.bresp));
        return;
      end
      if (e) return;
      fgt = (forget_to != 0 && t.t_done <= forget_to);
      if (fgt) begin
        forget(t);
        return;
      end
    for (int unsigned n = 0; n < t.beats(); n++) begin
      int unsigned lo;
      int unsigned hi;
      bit [31:0]   base;
      t.lanes(n, lo, hi);
      base = (t.beat_addr(n) / od_axi_txn::DATA_BYTES) * od_axi_txn::DATA_BYTES;
      // a full-strobe request rewrites its word clean
      for (int h = 0; h < 2; h++) begin
        int tcb;
        tcb = od_axi_txn::tcm_of(c, base);
        if (nw[n][4 * h +: 4] == 4'h0 && is_ue(base + 4 * h)) begin
          bit [7:0] s;
          s = req_strb(t, n, base + 4 * h, tcb == 0);
          if ((tcb == 0 && s == 8'hff) || (tcb != 0 && s[3:0] == 4'hf)) set_ue(base + 4 * h, 1'b0);
        end
      end
      for (int unsigned l = lo; l <= hi; l++) begin
        bit [31:0] ba;
        int        tc;
        if (!t.strb[n][l] || nw[n][l]) continue;
        ba = base + l;
        tc = od_axi_txn::tcm_of(c, ba);
        put(tc, ba - tcm_base(tc), t.data[n][8 * l +: 8]);
        unknown[tc][ba - tcm_base(tc)] = 1'b0;
      end
    end
    end
  endfunction

  function void read_done(od_axi_txn t);
    string why;
    bit    e;
    int    bad;
    string d;
    n_reads++;
    e = t.expect_error(c, why);
    if (e) n_err_exp++;
    bad = 0;
    d = "";
    for (int unsigned n = 0; n < t.beats(); n++) begin
      int unsigned lo;
      int unsigned hi;
      bit [31:0]   base;
      if (e && t.rresp[n] != od_axi_pkg::RESP_SLVERR) begin
        err($sformatf("%s: beat %0d RRESP %0d, expected SLVERR (%s)", t.sprint(), n,
                      t.rresp[n], why));
        return;
      end
      if (!e && beat_ue(t, n)) begin
        n_ecc_err++;
        if (t.rresp[n] != od_axi_pkg::RESP_SLVERR) begin
          err($sformatf("%s: beat %0d RRESP %0d, expected SLVERR (uncorrectable word)",
                        t.sprint(), n, t.rresp[n]));
          return;
        end
        continue;
      end
      if (!e && t.rresp[n] != od_axi_pkg::RESP_OKAY) begin
        err($sformatf("%s: beat %0d RRESP %0d, expected OKAY", t.sprint(), n, t.rresp[n]));
        return;
      end
      if (e) continue;
      t.lanes(n, lo, hi);
      base = (t.beat_addr(n) / od_axi_txn::DATA_BYTES) * od_axi_txn::DATA_BYTES;
      for (int unsigned l = lo; l <= hi; l++) begin
        bit [31:0]   ba;
        int          tc;
        int unsigned off;
        bit [7:0]    v;
        ba = base + l;
        tc = od_axi_txn::tcm_of(c, ba);
        off = ba - tcm_base(tc);
        v = t.data[n][8 * l +: 8];
        if (unknown[tc][off]) continue;
        bytes_checked++;
        if (!acceptable(tc, off, v, t.t_addr)) begin
          bad++;
          if (bad <= 8) begin
            d = {d, $sformatf("\n    beat %0d byte %08h: design %02h, expected %02h", n, ba, v,
                              get(tc, off))};
          end
        end
      end
    end
    if (bad != 0) err($sformatf("%s: %0d read bytes differ from the shadow%s", t.sprint(), bad, d));
  endfunction

  // A reset dropped these writes: their bytes may or may not have been written
  function void forget(od_axi_txn t);
    bit [31:0] lo_b;
    bit [31:0] hi_b;
    if (t.is_error(c)) return;
    t.span(lo_b, hi_b);
    for (longint a = longint'(lo_b); a <= longint'(hi_b); a++) begin
      int        tc;
      bit [31:0] ba;
      ba = 32'(a);
      tc = od_axi_txn::tcm_of(c, ba);
      if (tc >= 0) unknown[tc][ba - tcm_base(tc)] = 1'b1;
    end
  endfunction

  // Every byte the program never stored to, against the design's RAM (backdoor). Returns the
  // number of bytes compared.
  function longint unsigned final_check(od_backdoor bd);
    longint unsigned n;
    int              bad;
    string           d;
    n = 0;
    bad = 0;
    d = "";
    for (int t = 0; t < 3; t++) begin
      int unsigned sz;
      sz = (t == 0) ? c.itcm_bytes : (t == 1) ? c.xdtcm_bytes : c.ydtcm_bytes;
      for (int unsigned w = 0; w < sz / 4; w++) begin
        bit [31:0] word;
        if (t == 0) begin
          logic [63:0] line;
          line = bd.itcm_read_line(w / 2);
          word = line[32 * (w % 2) +: 32];
        end else if (t == 1) begin
          word = bd.xdtcm_read_word(w);
        end else begin
          word = bd.ydtcm_read_word(w);
        end
        for (int unsigned i = 0; i < 4; i++) begin
          int unsigned off;
          off = 4 * w + i;
          if (prog_w[t][off] || unknown[t][off]) continue;
          n++;
          if (word[8 * i +: 8] != get(t, off)) begin
            bad++;
            if (bad <= 8) begin
              d = {d, $sformatf("\n    %08h: RAM %02h, expected %02h", tcm_base(t) + off,
                                word[8 * i +: 8], get(t, off))};
            end
          end
        end
      end
    end
    if (bad != 0) err($sformatf("final memory check: %0d bytes differ%s", bad, d));
    return n;
  endfunction

endclass
