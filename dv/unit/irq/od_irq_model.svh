// od_irq_model: cycle model of the interrupt controller written from doc/irq.rst (Per-source
// state, Arbitration and the candidate, Register map, Machine timer, Bus-error capture).
// eval() computes the outputs of a cycle from the state and that cycle's inputs; step() moves the
// state to the next cycle. Group winners and the candidate are plain searches (the two steps of
// the page); the effective priority is the closed form of the page (base plus or minus
// floor(k / interval), limited), computed from the count k of waiting cycles since the last
// restart.
class od_irq_model;
  // configuration
  int unsigned n_ext;
  int unsigned nsrc;
  int unsigned nw;
  int unsigned id_berr;
  int unsigned id_timer;
  int unsigned id_soft;
  int unsigned periph_bytes;
  int unsigned trc_ram_bytes = 0;  // trace RAM window size (doc/trace.rst, Registers)
  int unsigned ngroups;  // groups of eight consecutive IDs

  // per-source registers
  bit          en[];
  bit          edge_trig[];
  int unsigned prio[];
  bit          men[];
  bit          mdown[];
  int unsigned mlim[];
  int unsigned mint[];
  bit          s_prev[];
  bit          epend[];
  bit          ins[];
  int unsigned kwait[];  // waiting cycles since the last restart
  // synchronizer of the external pins
  bit          sync1[];
  bit          sync2[];
  // timer, software interrupt, bus error, meip
  bit   [63:0] mtime;
  bit   [63:0] mtimecmp;
  bit          mtip;
  bit          msip;
  bit          berr_pend;
  bit          berr_ovf;
  bit   [31:0] berr_addr;
  bit          meip;
  bit   [ 7:0] starve;  // TCM arbiters' starvation limit (read back through TCMSTARVE)
  // candidate: group winners of the previous cycle, then the chosen candidate
  bit          gw_valid_q[];
  int unsigned gw_id_q[];
  bit          rc_valid;
  int unsigned rc_id;
  int unsigned rc_prio;
  // register response
  bit          rsp_valid;
  bit          rsp_err;
  bit   [31:0] rsp_rdata;

  // values of the current cycle (set by eval)
  bit          s[];
  bit          rise[];
  bit          pend[];
  bit          req[];
  int unsigned eff[];
  bit          win_valid;  // winner over all sources (for the latency measurement)
  int unsigned win_id;
  bit          gw_valid[];  // group winners of this cycle
  int unsigned gw_id[];

  // event counts
  int unsigned n_step_up;
  int unsigned n_step_down;
  int unsigned n_limit;  // cycles waiting at the morphing limit after having moved
  int unsigned n_edge;  // edges latched
  int unsigned n_reads;
  int unsigned n_writes;
  int unsigned n_err;
  int unsigned n_drop;  // candidates dropped by a claim or a write
  int unsigned n_mtip;  // timer compare became true
  int unsigned n_berr;
  int unsigned n_starve_wr;  // TCMSTARVE writes that reach the arbiters

  function new(int unsigned n_ext_i, int unsigned periph_bytes_i);
    n_ext        = n_ext_i;
    nsrc         = n_ext + 5;
    nw           = (nsrc + 31) / 32;
    id_berr      = n_ext;
    id_timer     = n_ext + 1;
    id_soft      = n_ext + 2;
    periph_bytes = periph_bytes_i;
    ngroups      = (nsrc + 7) / 8;
    gw_valid_q   = new[ngroups];
    gw_id_q      = new[ngroups];
    gw_valid     = new[ngroups];
    gw_id        = new[ngroups];
    en           = new[nsrc];
    edge_trig    = new[nsrc];
    prio         = new[nsrc];
    men          = new[nsrc];
    mdown        = new[nsrc];
    mlim         = new[nsrc];
    mint         = new[nsrc];
    s_prev       = new[nsrc];
    epend        = new[nsrc];
    ins          = new[nsrc];
    kwait        = new[nsrc];
    sync1        = new[n_ext];
    sync2        = new[n_ext];
    s            = new[nsrc];
    rise         = new[nsrc];
    pend         = new[nsrc];
    req          = new[nsrc];
    eff          = new[nsrc];
    reset();
  endfunction

  function void reset();
    for (int unsigned k = 0; k < nsrc; k++) begin
      en[k]        = 0;
      edge_trig[k] = 0;
      prio[k]      = 0;
      men[k]       = 0;
      mdown[k]     = 0;
      mlim[k]      = 0;
      mint[k]      = 0;
      s_prev[k]    = 0;
      epend[k]     = 0;
      ins[k]       = 0;
      kwait[k]     = 0;
    end
    for (int unsigned k = 0; k < n_ext; k++) begin
      sync1[k] = 0;
      sync2[k] = 0;
    end
    mtime      = 64'd0;
    mtimecmp   = '1;
    mtip       = 0;
    msip       = 0;
    berr_pend  = 0;
    berr_ovf   = 0;
    berr_addr  = 0;
    meip       = 0;
    starve     = 8'd10;
    for (int unsigned g = 0; g < ngroups; g++) begin
      gw_valid_q[g] = 0;
      gw_id_q[g]    = 0;
    end
    rc_valid   = 0;
    rc_id      = 0;
    rc_prio    = 0;
    rsp_valid  = 0;
    rsp_err    = 0;
    rsp_rdata  = 0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Rules of the page
  // ---------------------------------------------------------------------------------------------
  function bit cls_en(int unsigned k, od_irq_in_t in);
    if (k == id_timer) return in.mtie;
    if (k == id_soft) return in.msie;
    return in.meie;
  endfunction

  // Effective priority in the k-th cycle of waiting
  function int unsigned eff_of(int unsigned k);
    int unsigned i;
    int unsigned steps;
    int unsigned bound;
    i     = (mint[k] == 0) ? 65536 : mint[k];
    steps = kwait[k] / i;
    if (!mdown[k]) begin
      bound = (mlim[k] > prio[k]) ? mlim[k] : prio[k];
      return (prio[k] + steps > bound) ? bound : prio[k] + steps;
    end
    bound = (mlim[k] < prio[k]) ? mlim[k] : prio[k];
    return (steps >= prio[k] - bound) ? bound : prio[k] - steps;
  endfunction

  function int unsigned offset(bit [31:0] addr);
    return (addr & (periph_bytes - 1)) & 32'hFFFF_FFFC;
  endfunction

  // Register map (doc/irq.rst, Register map)
  function bit mapped(int unsigned off);
    if (off < 'h400) return (off / 4) < nsrc;
    if (off < 'h800) return ((off - 'h400) / 4) < nsrc;
    if (off >= 'h800 && off < 'h820) return ((off - 'h800) / 4) < nw;
    if (off >= 'h880 && off < 'h8A0) return ((off - 'h880) / 4) < nw;
    if (off >= 'h900 && off < 'h920) return ((off - 'h900) / 4) < nw;
    // the ECC registers of od_tcm_ecc (0x3100 to 0x3138) read through ecc_rdata_i (in.ecc_rdata;
    // 0 in the unit bench)
    // the trace encoder's registers (0x3300 to 0x332C) and RAM window (0x8000 up, the trace RAM's
    // size), read through trc_rdata_i (0 in the unit bench; doc/trace.rst, Registers)
    if (off >= 'h3300 && off <= 'h332C) return 1;
    if (off >= 'h8000 && off < 'h8000 + trc_ram_bytes) return 1;
    return off inside {'hC00, 'hC04, 'h1000, 'h1004, 'h2000, 'h2008, 'h200C, 'h2010, 'h2014,
                       'h3000, 'h3100, 'h3104, 'h3108, 'h3110, 'h3114, 'h3118, 'h3120, 'h3124,
                       'h3130, 'h3134, 'h3138};
  endfunction

  function bit [31:0] vec_word(int unsigned w, bit pick_ins);
    bit [31:0] v;
    v = 0;
    for (int unsigned i = 0; i < 32; i++) begin
      if (32 * w + i < nsrc) begin
        v[i] = pick_ins ? ins[32*w+i] : pend[32*w+i];
      end
    end
    return v;
  endfunction

  function bit irq_req_of(od_irq_in_t in);
    return rc_valid && cls_en(rc_id, in) && (rc_prio > in.level) && (rc_prio > in.thresh);
  endfunction

  function bit [31:0] ctrl_word(int unsigned k);
    bit [31:0] w;
    w        = 0;
    w[0]     = en[k];
    w[1]     = edge_trig[k];
    w[7:4]   = prio[k][3:0];
    w[8]     = men[k];
    w[9]     = mdown[k];
    w[15:12] = mlim[k][3:0];
    w[19:16] = eff[k][3:0];
    w[20]    = pend[k];
    w[21]    = ins[k];
    w[22]    = req[k];
    return w;
  endfunction

  function bit ecc_stat_wr(od_irq_in_t in);
    return in.req_valid && in.req_we && offset(in.req_addr) == 'h3104;
  endfunction

  function bit [31:0] read(int unsigned off, od_irq_in_t in);
    bit [31:0] w;
    if (off < 'h400) return ctrl_word(off / 4);
    if (off < 'h800) return 32'(mint[(off-'h400)/4]);
    if (off >= 'h800 && off < 'h820) return vec_word((off - 'h800) / 4, 0);
    if (off >= 'h880 && off < 'h8A0) return vec_word((off - 'h880) / 4, 0);
    if (off >= 'h900 && off < 'h920) return vec_word((off - 'h900) / 4, 1);
    case (off)
      'hC00: return 32'(nsrc) | (32'(n_ext) << 8) | (32'd16 << 16) | (32'd2 << 24);
      'hC04: begin
        w = 0;
        if (rc_valid) begin
          w[0]    = 1;
          w[1]    = irq_req_of(in);
          w[7:4]  = rc_prio[3:0];
          w[14:8] = rc_id[6:0];
        end
        return w;
      end
      'h1000:  return {30'd0, berr_ovf, berr_pend};
      'h1004:  return berr_addr;
      'h2000:  return {31'd0, msip};
      'h2008:  return mtimecmp[31:0];
      'h200C:  return mtimecmp[63:32];
      'h2010:  return mtime[31:0];
      'h2014:  return mtime[63:32];
      'h3000:  return {24'd0, starve};
      'h3100, 'h3104, 'h3108, 'h3110, 'h3114, 'h3118, 'h3120, 'h3124, 'h3130, 'h3134, 'h3138:
      return in.ecc_rdata;
      default: return 0;
    endcase
  endfunction

  static function bit [31:0] merge(bit [31:0] old, bit [31:0] wdata, bit [3:0] be);
    bit [31:0] w;
    for (int b = 0; b < 4; b++) begin
      w[8*b+:8] = be[b] ? wdata[8*b+:8] : old[8*b+:8];
    end
    return w;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // One cycle
  // ---------------------------------------------------------------------------------------------
  function od_irq_out_t eval(od_irq_in_t in);
    od_irq_out_t o;
    for (int unsigned k = 0; k < nsrc; k++) begin
      if (k < n_ext) s[k] = sync2[k];
      else if (k == id_berr) s[k] = berr_pend;
      else if (k == id_timer) s[k] = mtip;
      else if (k == id_soft) s[k] = msip;
      // ECC sources N+3, N+4: ECCSTAT.CEP and UEP of od_tcm_ecc (0 in the unit bench)
      else if (k == id_berr + 3) s[k] = in.ecc_ce;
      else if (k == id_berr + 4) s[k] = in.ecc_ue;
      else s[k] = 0;
      rise[k] = s[k] && !s_prev[k];
      pend[k] = edge_trig[k] ? (epend[k] || rise[k]) : s[k];
      req[k]  = pend[k] && en[k] && cls_en(k, in) && !ins[k];
      eff[k]  = eff_of(k);
    end
    // winner over all sources and winner of each group of eight: highest effective priority,
    // lowest ID on a tie
    win_valid = 0;
    win_id    = 0;
    for (int unsigned k = 0; k < nsrc; k++) begin
      if (req[k] && (!win_valid || eff[k] > eff[win_id])) begin
        win_valid = 1;
        win_id    = k;
      end
    end
    for (int unsigned g = 0; g < ngroups; g++) begin
      gw_valid[g] = 0;
      gw_id[g]    = 0;
      for (int unsigned k = 8 * g; k < 8 * g + 8 && k < nsrc; k++) begin
        if (req[k] && (!gw_valid[g] || eff[k] > eff[gw_id[g]])) begin
          gw_valid[g] = 1;
          gw_id[g]    = k;
        end
      end
    end
    o.cand_valid = rc_valid;
    o.cand_id    = rc_id;
    o.cand_prio  = rc_prio;
    o.irq_req    = irq_req_of(in);
    o.msip       = msip;
    o.mtip       = mtip;
    o.meip       = meip;
    o.bus_err    = berr_pend;
    o.rsp_valid  = rsp_valid;
    o.rsp_rdata  = rsp_rdata;
    o.rsp_err    = rsp_err;
    o.limit_we   = in.req_valid && in.req_we && offset(in.req_addr) == 'h3000 && in.req_be[0];
    o.limit      = in.req_wdata[7:0];
    return o;
  endfunction

  // Morphing events of the current cycle (for the event counts only)
  function void count_steps();
    for (int unsigned k = 0; k < nsrc; k++) begin
      if (req[k] && men[k] && (kwait[k] > 0)) begin
        int unsigned e0;
        e0 = eff_of_prev(k);
        if (eff[k] > e0) n_step_up++;
        else if (eff[k] < e0) n_step_down++;
        else if ((eff[k] != prio[k]) && (eff[k] == mlim[k])) n_limit++;
      end
    end
  endfunction

  function int unsigned eff_of_prev(int unsigned k);
    int unsigned e;
    kwait[k]--;
    e = eff_of(k);
    kwait[k]++;
    return e;
  endfunction

  function void step(od_irq_in_t in);
    bit          wr;
    bit          rd;
    int unsigned off;
    bit          is_mapped;
    bit [31:0]   rdata;
    bit          drop[];
    bit          timer_wr;
    bit          mtip_next;
    bit          meip_next;
    int unsigned c;

    count_steps();
    drop      = new[nsrc];
    wr        = in.req_valid && in.req_we;
    rd        = in.req_valid && !in.req_we;
    off       = offset(in.req_addr);
    is_mapped = mapped(off);
    rdata     = (rd && is_mapped) ? read(off, in) : 0;
    if (in.req_valid) begin
      if (in.req_we) n_writes++;
      else n_reads++;
      if (!is_mapped) n_err++;
    end

    // drop: claim, or a write that can lower the source at the end of this cycle
    for (int unsigned k = 0; k < nsrc; k++) begin
      drop[k] = (in.claim && in.claim_id == k) || (wr && is_mapped &&
          (off == 4 * k || off == 'h400 + 4 * k || off == 'h880 + 4 * (k / 32)));
    end
    timer_wr = wr && (off inside {'h2008, 'h200C, 'h2010, 'h2014});
    drop[id_berr]  |= wr && (off == 'h1000);
    drop[id_timer] |= timer_wr;
    drop[id_soft]  |= wr && (off == 'h2000);
    // a write of ECCSTAT drops both ECC sources for its cycle (doc/irq.rst, Register map)
    drop[id_berr+3] |= ecc_stat_wr(in);
    drop[id_berr+4] |= ecc_stat_wr(in);

    // candidate of the next cycle: the best, by this cycle's state, of the group winners of the
    // previous cycle that still request and are not dropped in this cycle
    rc_valid = 0;
    for (int unsigned g = 0; g < ngroups; g++) begin
      if (gw_valid_q[g]) begin
        c = gw_id_q[g];
        if (!req[c] || drop[c]) begin
          n_drop += drop[c];
        end else if (!rc_valid || eff[c] > rc_prio) begin
          rc_valid = 1;
          rc_id    = c;
          rc_prio  = eff[c];
        end
      end
    end
    for (int unsigned g = 0; g < ngroups; g++) begin
      gw_valid_q[g] = gw_valid[g];
      gw_id_q[g]    = gw_id[g];
    end

    // external class: IDs 0 to N (the bus error included) and the ECC sources N+3, N+4
    meip_next = 0;
    for (int unsigned k = 0; k < nsrc; k++) begin
      if (k <= id_berr || k == id_berr + 3 || k == id_berr + 4) meip_next |= pend[k] && en[k];
    end
    meip = meip_next;

    // per-source state
    for (int unsigned k = 0; k < nsrc; k++) begin
      bit claim_k;
      bit complete_k;
      bit ctrl_wr;
      bit mint_wr;
      bit pset;
      bit pclr;
      bit restart;
      claim_k    = in.claim && in.claim_id == k;
      complete_k = in.complete && in.complete_id == k;
      ctrl_wr    = wr && is_mapped && off == 4 * k;
      mint_wr    = wr && is_mapped && off == 'h400 + 4 * k;
      pset = wr && is_mapped && off == 'h800 + 4 * (k / 32) && in.req_be[(k%32)/8] &&
          in.req_wdata[k%32];
      pclr = wr && is_mapped && off == 'h880 + 4 * (k / 32) && in.req_be[(k%32)/8] &&
          in.req_wdata[k%32];
      restart = !req[k] || !men[k] || claim_k || ctrl_wr || mint_wr;
      kwait[k] = restart ? 0 : kwait[k] + 1;
      if (edge_trig[k]) begin
        if (!epend[k] && (rise[k] || pset)) n_edge++;
        epend[k] = (epend[k] && !claim_k && !pclr) || rise[k] || pset;
      end else begin
        epend[k] = 0;
      end
      ins[k]    = (ins[k] && !complete_k) || claim_k;
      s_prev[k] = s[k];
      if (ctrl_wr) begin
        bit [31:0] w;
        w            = merge(ctrl_word(k), in.req_wdata, in.req_be);
        en[k]        = w[0];
        edge_trig[k] = w[1];
        prio[k]      = 32'(w[7:4]);
        men[k]       = w[8];
        mdown[k]     = w[9];
        mlim[k]      = 32'(w[15:12]);
      end
      if (mint_wr) begin
        mint[k] = merge(32'(mint[k]), in.req_wdata, in.req_be) & 32'hFFFF;
      end
    end

    // external pins through the two-flop synchronizer
    for (int unsigned k = 0; k < n_ext; k++) begin
      sync2[k] = sync1[k];
      sync1[k] = in.irq[k];
    end

    // timer and software interrupt
    mtip_next = !timer_wr && (mtime >= mtimecmp);
    if (mtip_next && !mtip) n_mtip++;
    if (wr && off == 'h2010) begin
      mtime[31:0] = merge(mtime[31:0], in.req_wdata, in.req_be);
    end else if (wr && off == 'h2014) begin
      mtime = {merge(mtime[63:32], in.req_wdata, in.req_be), mtime[31:0] + 32'd1};
    end else begin
      mtime = mtime + 64'd1;
    end
    if (wr && off == 'h2008) mtimecmp[31:0] = merge(mtimecmp[31:0], in.req_wdata, in.req_be);
    if (wr && off == 'h200C) mtimecmp[63:32] = merge(mtimecmp[63:32], in.req_wdata, in.req_be);
    mtip = mtip_next;
    if (wr && off == 'h2000 && in.req_be[0]) msip = in.req_wdata[0];

    // bus-error capture: a new error wins over a clear of the same cycle
    begin
      bit clr_pend;
      bit clr_ovf;
      clr_pend = wr && off == 'h1000 && in.req_be[0] && in.req_wdata[0];
      clr_ovf  = wr && off == 'h1000 && in.req_be[0] && in.req_wdata[1];
      if (in.bus_err) n_berr++;
      if (in.bus_err && (!berr_pend || clr_pend)) berr_addr = in.bus_err_addr;
      berr_ovf  = (in.bus_err && berr_pend && !clr_pend) || (berr_ovf && !clr_ovf);
      berr_pend = in.bus_err || (berr_pend && !clr_pend);
    end

    // TCM starvation limit: byte 0 of a TCMSTARVE write
    if (wr && off == 'h3000 && in.req_be[0]) begin
      starve = in.req_wdata[7:0];
      n_starve_wr++;
    end

    // register response of the next cycle
    rsp_valid = in.req_valid;
    rsp_err   = in.req_valid && !is_mapped;
    rsp_rdata = rdata;
  endfunction
endclass
