// od_tcm_fetch_agent: the F1 line request of od_fetch on the ITCM. A request that is not granted
// may stay, change or disappear in the next cycle. Sequential mode walks consecutive lines, so
// it alternates banks. About one request in three is a loop-buffer hit (lb_hit).
class od_tcm_fetch_agent;
  od_tcm_rng                  rng;
  od_tcm_cfg                  cfg;
  od_tcm_addr                 ag;
  od_pkg::od_itcm_fetch_req_t req;
  od_pkg::line_addr_t         seq;

  function new(od_tcm_rng rng, od_tcm_cfg cfg, od_tcm_addr ag);
    this.rng = rng;
    this.cfg = cfg;
    this.ag  = ag;
    clear();
  endfunction

  function void clear();
    req = '0;
    seq = line_of(addr_of(0, ag.idx(), 0));
  endfunction

  static function od_pkg::line_addr_t line_of(od_tcm_pkg::tcm_addr_t off);
    logic [31:0] a;
    a = Base + 32'(off);
    return a[31:3];
  endfunction

  function od_pkg::od_itcm_fetch_req_t next();
    if (!IsItcm) return '0;
    if (req.req && rng.chance(700)) return req;
    req = '0;
    if (rng.chance(cfg.p_fetch)) begin
      req.req  = 1'b1;
      req.addr = (cfg.fetch_seq || rng.chance(500)) ? seq : line_of(ag.any(rng.below(NB)));
      // a line the loop buffer holds: arbitrated and presented to the bank as a read, no data
      req.lb_hit = rng.chance(300);
    end
    return req;
  endfunction

  function void done(bit granted);
    if (granted) begin
      // Next line, wrapping inside the ITCM
      seq = line_of(od_tcm_pkg::tcm_addr_t'(32'(fetch_offset(req.addr)) + 8) &
                    od_tcm_pkg::tcm_addr_t'(2 * Words * BEW - 1));
      req = '0;
    end
  endfunction
endclass
