// od_tcm_drain_agent: the store buffer (Cfg.sb_entries committed stores) draining its head on
// the drain port in program order; drain_first_i is its registered "full". Stores are sub-word
// or full-word on a DTCM; on the ITCM a store sits in its half of the line (at most four byte
// enables of eight), so every ITCM drain is a partial write. The address's low bits are those of
// the lowest enabled byte.
class od_tcm_drain_agent;
  od_tcm_rng   rng;
  od_tcm_cfg   cfg;
  od_tcm_addr  ag;
  req_t        sb[$];

  function new(od_tcm_rng rng, od_tcm_cfg cfg, od_tcm_addr ag);
    this.rng = rng;
    this.cfg = cfg;
    this.ag  = ag;
  endfunction

  function void clear();
    sb.delete();
  endfunction

  function bit full();
    return sb.size() == SbDepth;
  endfunction

  function req_t head();
    req_t r;
    if (sb.size() > 0) return sb[0];
    r       = '0;
    r.addr  = ag.any(0);
    r.wdata = ag.data();
    return r;
  endfunction

  function req_t new_store();
    req_t        r;
    int unsigned lane;
    logic [3:0]  be4;
    r       = '0;
    r.valid = 1'b1;
    r.we    = 1'b1;
    r.wdata = ag.data();
    case (rng.below(3))
      0:       be4 = 4'b0001 << rng.below(4);
      1:       be4 = rng.chance(500) ? 4'b0011 : 4'b1100;
      default: be4 = 4'b1111;
    endcase
    if (IsItcm) begin
      lane = rng.below(2);
      r.be = be_t'(32'(be4) << (4 * lane));
    end else begin
      lane = 0;
      r.be = be_t'(be4);
      if (rng.chance(cfg.p_store_full)) r.be = '1;
    end
    r.addr = ag.any(rng.below(NB));
    for (int i = 0; i < BEW; i++) begin
      if (r.be[i]) begin
        r.addr = od_tcm_pkg::tcm_addr_t'((32'(r.addr) & ~(BEW - 1)) | i);
        break;
      end
    end
    return r;
  endfunction

  // End of cycle: retire the granted head; a store may enter
  function void done(bit granted);
    if (granted) void'(sb.pop_front());
    if (sb.size() < SbDepth && rng.chance(cfg.p_store)) sb.push_back(new_store());
  endfunction
endclass
