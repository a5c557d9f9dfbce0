// od_tcm_core_agent: the load-store unit side of the core port. DTCM: an E1 load is presented
// only in a cycle whose core_gnt_o is set (the load-store unit holds its load itself in forced
// cycles and while the store buffer is full), so it is never refused. ITCM: the data-side load is
// presented from E2 registers and stays presented until granted. Reads only.
class od_tcm_core_agent;
  od_tcm_rng              rng;
  od_tcm_cfg              cfg;
  od_tcm_addr             ag;
  req_t                   req;
  od_tcm_pkg::tcm_addr_t  fir_ptr;

  function new(od_tcm_rng rng, od_tcm_cfg cfg, od_tcm_addr ag);
    this.rng = rng;
    this.cfg = cfg;
    this.ag  = ag;
    clear();
  endfunction

  function void clear();
    req     = '0;
    fir_ptr = addr_of(0, ag.idx(), 0);
  endfunction

  // Request of this cycle; core_gnt is the arbiter's core_gnt_o of this cycle
  function req_t next(bit core_gnt);
    if (IsItcm && req.valid) return req;
    req = '0;
    if ((IsItcm || core_gnt) && rng.chance(cfg.p_core)) begin
      req.valid = 1'b1;
      req.we    = 1'b0;
      req.be    = be_t'(rng.next());
      req.wdata = ag.data();
      if (cfg.core_fir) begin
        req.addr = fir_ptr;
        fir_ptr  = od_tcm_pkg::tcm_addr_t'(32'(fir_ptr) + BEW) & od_tcm_pkg::tcm_addr_t'(
                   2 * Words * BEW - 1);
      end else begin
        req.addr = ag.any(cfg.core_one_bank ? 0 : rng.below(NB));
      end
    end
    return req;
  endfunction

  function void done(bit granted);
    if (granted || !IsItcm) req = '0;
  endfunction
endclass
