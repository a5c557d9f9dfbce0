// od_tcm_slave_agent: the bank side of the AXI slave. Each 64-bit beat is split into per-bank
// word requests (DTCM: the two words of the beat, one per bank; ITCM: the beat is one line of
// one bank) queued per bank, four deep. Each bank's head is presented on slv_req_i[b] and held
// with every field unchanged until granted; the slave may hold back a new head for a cycle (no
// room for read data). Written words have full or random partial strobes; a word without any
// strobe is not requested. On the ITCM, beats of a burst are consecutive lines (alternate banks).
class od_tcm_slave_agent;
  localparam int unsigned QDepth = 4;
  od_tcm_rng   rng;
  od_tcm_cfg   cfg;
  od_tcm_addr  ag;
  req_t        q[NB][$];
  bit          pres[NB];
  int unsigned beats;
  int unsigned seq_bank;  // ITCM burst position: consecutive lines alternate banks
  int unsigned seq_idx;

  function new(od_tcm_rng rng, od_tcm_cfg cfg, od_tcm_addr ag);
    this.rng = rng;
    this.cfg = cfg;
    this.ag  = ag;
    clear();
  endfunction

  function void clear();
    for (int b = 0; b < NB; b++) begin
      q[b].delete();
      pres[b] = 1'b0;
    end
  endfunction

  function req_t word(int unsigned b, int unsigned i, bit we);
    req_t r;
    r       = '0;
    r.valid = 1'b1;
    r.we    = we;
    r.addr  = addr_of(b, i, 0);
    r.wdata = ag.data();
    r.be    = (we && rng.chance(cfg.p_slv_part)) ? ag.partial_be() : '1;
    if (!we) r.be = be_t'(rng.next());
    return r;
  endfunction

  // Start of cycle: maybe take a new beat
  function void take_beat();
    int unsigned i;
    int unsigned b;
    bit          we;
    if (!rng.chance(cfg.p_beat)) return;
    i  = ag.idx();
    we = rng.chance(cfg.p_slv_write);
    if (IsItcm) begin
      // A burst continues at the next line (the other bank) or starts at a random line
      if (cfg.free_bank || rng.chance(700)) begin
        seq_idx  = (seq_bank == NB - 1) ? (seq_idx + 1) % Words : seq_idx;
        seq_bank = (seq_bank + 1) % NB;
      end else begin
        seq_idx  = i;
        seq_bank = rng.below(NB);
      end
      b = seq_bank;
      i = seq_idx;
      if (q[b].size() >= QDepth) return;
      q[b].push_back(word(b, i, we));
    end else if (rng.chance(cfg.p_slv_narrow)) begin
      b = rng.below(NB);
      if (q[b].size() >= QDepth) return;
      q[b].push_back(word(b, i, we));
    end else begin
      if (q[0].size() >= QDepth || q[1].size() >= QDepth) return;
      q[0].push_back(word(0, i, we));
      q[1].push_back(word(1, i, we));
    end
    beats++;
  endfunction

  function req_t next(int unsigned b);
    req_t r;
    if (!pres[b] && q[b].size() > 0 && !rng.chance(cfg.p_slv_delay)) pres[b] = 1'b1;
    if (pres[b]) return q[b][0];
    r      = word(b, ag.idx(), 1'b1);
    r.valid = 1'b0;
    return r;
  endfunction

  function void done(int unsigned b, bit granted);
    if (granted) begin
      void'(q[b].pop_front());
      pres[b] = 1'b0;
    end
  endfunction
endclass
