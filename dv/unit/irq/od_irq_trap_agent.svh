// od_irq_trap_agent: stand-in for the trap unit, following the protocol of doc/irq.rst (Entry,
// late arrival and tail-chaining): take on irq_req_o when interrupts are enabled and the stack
// has room, re-latch on a late arrival, claim after the entry time with the level written at the
// end of the claim cycle, ignore irq_req_o in the claim cycle, complete and restore the level on
// a return, and enter the candidate directly when it is above the restored level (tail chain).
// In raw mode it also claims and completes IDs outside the protocol, as the controller allows.
// hold_return (set by the stimulus) keeps the handlers from returning: the stack can only grow.
class od_irq_trap_agent;
  od_irq_rng   rng;
  od_irq_cfg   cfg;
  int unsigned nsrc;
  int unsigned n_ext;
  int unsigned depth_max;

  int unsigned level;
  bit          mie_global;
  bit          hold_return;  // no return while set (the stimulus's nesting ladder)
  int unsigned lvl_stack[$];
  int unsigned id_stack[$];
  bit          in_entry;
  bit          claim_sent;
  int unsigned ent_id;
  int unsigned ent_prio;
  int unsigned ent_count;
  bit          raw_ins[];
  bit          next_claim_raw;
  bit          next_complete_raw;
  bit          cur_claim_raw;
  bit          cur_complete_raw;
  bit          complete_sent;

  int unsigned n_takes;
  int unsigned n_nest;
  int unsigned n_claims;
  int unsigned n_completes;
  int unsigned n_late;
  int unsigned n_tail;
  int unsigned n_full;
  int unsigned n_raw;

  function new(od_irq_rng rng_i, od_irq_cfg cfg_i, int unsigned n_ext_i, int unsigned depth_i);
    rng       = rng_i;
    cfg       = cfg_i;
    n_ext     = n_ext_i;
    nsrc      = n_ext_i + 5;
    depth_max = depth_i;
    raw_ins   = new[nsrc];
    reset();
  endfunction

  function void reset();
    level             = 0;
    mie_global        = 1;
    hold_return       = 0;
    lvl_stack         = {};
    id_stack          = {};
    in_entry          = 0;
    claim_sent        = 0;
    complete_sent     = 0;
    next_claim_raw    = 0;
    next_complete_raw = 0;
    cur_claim_raw     = 0;
    cur_complete_raw  = 0;
    for (int unsigned k = 0; k < nsrc; k++) raw_ins[k] = 0;
  endfunction

  function bit cls_en(int unsigned id, od_irq_in_t in);
    if (id == n_ext + 1) return in.mtie;
    if (id == n_ext + 2) return in.msie;
    return in.meie;
  endfunction

  function bit agent_ins(int unsigned id);
    foreach (id_stack[i]) if (id_stack[i] == id) return 1;
    return raw_ins[id];
  endfunction

  // The candidate may be taken unless this cycle claims it (the claim acts at the cycle's end;
  // the trap unit ignores irq_req_o in its own claim cycles)
  function bit takeable(od_irq_out_t o, od_irq_in_t cur);
    return !agent_ins(o.cand_id) && !(cur.claim && (cur.claim_id == o.cand_id));
  endfunction

  function void start_entry(od_irq_out_t o);
    in_entry   = 1;
    claim_sent = 0;
    ent_id     = o.cand_id;
    ent_prio   = o.cand_prio;
    ent_count  = rng.range(cfg.entry_min, cfg.entry_max);
  endfunction

  // Software write of odlevel (outside an entry sequence)
  function void write_level(int unsigned v);
    if (!in_entry && !complete_sent) level = v;
  endfunction

  // End of a cycle: o and cur are that cycle's outputs and inputs; sets the trap-unit inputs of
  // the next cycle in nxt.
  function void next(od_irq_out_t o, od_irq_in_t cur, ref od_irq_in_t nxt);
    bit claimed_now;
    bit returned_now;
    claimed_now  = 0;
    returned_now = 0;
    cur_claim_raw    = next_claim_raw;
    cur_complete_raw = next_complete_raw;
    next_claim_raw    = 0;
    next_complete_raw = 0;

    // effects of this cycle's claim and complete
    if (cur.claim) begin
      if (cur_claim_raw) begin
        raw_ins[cur.claim_id] = 1;
      end else begin
        lvl_stack.push_back(level);
        id_stack.push_back(cur.claim_id);
        level       = ent_prio;
        in_entry    = 0;
        claim_sent  = 0;
        claimed_now = 1;
        n_claims++;
      end
    end
    if (cur.complete) begin
      if (cur_complete_raw) begin
        raw_ins[cur.complete_id] = 0;
      end else begin
        level = lvl_stack.pop_back();
        void'(id_stack.pop_back());
        complete_sent = 0;
        returned_now  = 1;
        n_completes++;
      end
    end

    nxt.claim    = 0;
    nxt.complete = 0;
    if (in_entry) begin
      if (!claim_sent) begin
        if (o.irq_req && (o.cand_id != ent_id) && (o.cand_prio > ent_prio) && takeable(o, cur))
        begin
          ent_id    = o.cand_id;
          ent_prio  = o.cand_prio;
          ent_count = rng.range(cfg.entry_min, cfg.entry_max);
          n_late++;
        end else if (ent_count <= 1) begin
          nxt.claim    = 1;
          nxt.claim_id = ent_id;
          claim_sent   = 1;
        end else begin
          ent_count--;
        end
      end
    end else if (!claimed_now && !complete_sent) begin
      if (returned_now && o.cand_valid && mie_global && (o.cand_prio > level) &&
          (o.cand_prio > cur.thresh) && cls_en(o.cand_id, cur) && (id_stack.size() < depth_max) &&
          takeable(o, cur)) begin
        start_entry(o);
        n_tail++;
      end else if ((id_stack.size() != 0) && !hold_return && rng.chance(cfg.p_return)) begin
        nxt.complete    = 1;
        nxt.complete_id = id_stack[$];
        complete_sent   = 1;
      end else if (o.irq_req && mie_global && !returned_now && takeable(o, cur) &&
                   rng.chance(cfg.p_take)) begin
        if (id_stack.size() < depth_max) begin
          start_entry(o);
          n_takes++;
          if (id_stack.size() != 0) n_nest++;
        end else begin
          n_full++;
        end
      end
    end

    // claims and completes outside the protocol
    if (rng.chance(cfg.p_raw)) begin
      int unsigned id;
      id = rng.below(nsrc);
      if (!nxt.claim && !agent_ins(id) && !(in_entry && id == ent_id) &&
          !(cur.claim && cur.claim_id == id)) begin
        nxt.claim      = 1;
        nxt.claim_id   = id;
        next_claim_raw = 1;
        n_raw++;
      end
    end
    if (rng.chance(cfg.p_raw)) begin
      int unsigned id;
      id = rng.below(nsrc);
      if (!nxt.complete && raw_ins[id] && !(nxt.claim && nxt.claim_id == id)) begin
        nxt.complete      = 1;
        nxt.complete_id   = id;
        next_complete_raw = 1;
        n_raw++;
      end
    end
    nxt.level = level;
  endfunction
endclass
