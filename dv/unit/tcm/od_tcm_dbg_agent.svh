// od_tcm_dbg_agent: the debug unit's memory access on the TCM: one read or write at a time
// (byte, halfword or full-word writes), held until granted. Debug has the starvation guarantee
// of the slave.
class od_tcm_dbg_agent;
  od_tcm_rng   rng;
  od_tcm_cfg   cfg;
  od_tcm_addr  ag;
  req_t        req;

  function new(od_tcm_rng rng, od_tcm_cfg cfg, od_tcm_addr ag);
    this.rng = rng;
    this.cfg = cfg;
    this.ag  = ag;
    clear();
  endfunction

  function void clear();
    req = '0;
  endfunction

  function req_t next();
    if (req.valid) return req;
    req = '0;
    if (rng.chance(cfg.p_dbg)) begin
      req.valid = 1'b1;
      req.we    = rng.chance(cfg.p_dbg_write);
      req.addr  = ag.any(cfg.core_one_bank ? 0 : rng.below(NB));
      req.wdata = ag.data();
      req.be    = (req.we && rng.chance(cfg.p_dbg_part)) ? ag.partial_be() : '1;
    end
    return req;
  endfunction

  function void done(bit granted);
    if (granted) req = '0;
  endfunction
endclass
