// od_irq_stim: stimulus of the interrupt-controller testbench: external pins (short pulses or
// long levels, a level dropped soon after its source is claimed, as a handler clears its device),
// register traffic (control words, intervals, pending set and clear, reads of every register,
// unmapped offsets, timer and software-interrupt programming, bus-error clears, partial byte
// enables), bus errors, threshold, level and mie changes. In latency mode it runs directed trials
// instead: one source at a time from a quiet controller, for od_irq_latency to measure. With
// cfg.ladder_gap it also builds, every ladder_gap cycles, a full stack and one request above it
// (nesting ladder, below).
class od_irq_stim;
  od_irq_rng   rng;
  od_irq_cfg   cfg;
  int unsigned n_ext;
  int unsigned nsrc;
  int unsigned nw;
  bit   [31:0] base;

  bit          pins[];
  int unsigned hold[];
  bit          pulse_kind[];
  od_irq_in_t  ops[$];  // queued register requests (one per cycle)
  bit          msie;
  bit          mtie;
  bit          meie;
  int unsigned thresh;

  // directed latency trials
  typedef enum {
    T_SETUP,
    T_WAIT,
    T_FIRE,
    T_OBSERVE,
    T_CLEAN
  } trial_e;
  trial_e      tstate;
  int unsigned tcount;
  int unsigned tsrc;
  int unsigned n_trials;
  bit          fire_now;  // the trial's request is made in the cycle being prepared

  // nesting ladder
  typedef enum {
    L_OFF,
    L_ARMED,
    L_PROG,
    L_SETTLE,
    L_CLIMB
  } ladder_e;
  ladder_e     lstate;
  int unsigned lcount;
  int unsigned lids[$];  // the ladder's sources, in rising priority
  int unsigned lfull0;  // the agent's refused takes when the climb started
  int unsigned n_ladders;  // ladders that ended in a refused take

  function new(od_irq_rng rng_i, od_irq_cfg cfg_i, int unsigned n_ext_i, bit [31:0] base_i);
    rng        = rng_i;
    cfg        = cfg_i;
    n_ext      = n_ext_i;
    nsrc       = n_ext_i + 5;
    nw         = (nsrc + 31) / 32;
    base       = base_i;
    pins       = new[n_ext];
    hold       = new[n_ext];
    pulse_kind = new[n_ext];
    for (int unsigned p = 0; p < n_ext; p++) begin
      pulse_kind[p] = rng.chance(cfg.pulse_frac);
    end
    n_trials  = 0;
    n_ladders = 0;
    reset();
  endfunction

  // Controller reset: the programming starts again (pins keep their state, they are outside)
  function void reset();
    ops    = {};
    msie   = 1;
    mtie   = 1;
    meie   = 1;
    thresh = 0;
    tstate = T_SETUP;
    tcount = 0;
    lstate = L_OFF;
    lcount = 0;
    lids   = {};
    if (!cfg.latency_mode) begin
      for (int unsigned k = 0; k < nsrc; k++) begin
        ops.push_back(ctrl_op(k));
        if (rng.chance(500)) ops.push_back(mint_op(k));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Register requests
  // ---------------------------------------------------------------------------------------------
  function od_irq_in_t req(bit we, int unsigned off, bit [31:0] wdata, bit [3:0] be);
    od_irq_in_t r;
    r           = '{default: 0};
    r.req_valid = 1;
    r.req_we    = we;
    r.req_addr  = base + off;
    r.req_be    = be;
    r.req_wdata = wdata;
    return r;
  endfunction

  function bit [3:0] rand_be();
    return rng.chance(cfg.p_full_be) ? 4'hF : 4'(rng.range(1, 15));
  endfunction

  function od_irq_in_t ctrl_op(int unsigned k);
    bit [31:0] w;
    w        = 0;
    w[0]     = rng.chance(cfg.p_en);
    w[1]     = rng.chance(cfg.p_edge);
    w[7:4]   = rng.chance(900) ? 4'(rng.range(1, 15)) : 4'd0;
    w[8]     = rng.chance(cfg.p_men);
    w[9]     = rng.chance(cfg.p_mdown);
    w[15:12] = 4'(rng.below(16));
    w[31:16] = 16'(rng.next());  // read-only and unused bits: ignored
    return req(1, 4 * k, w, rand_be());
  endfunction

  function od_irq_in_t mint_op(int unsigned k);
    bit [31:0] v;
    if (rng.chance(cfg.p_mint_small)) v = rng.range(1, 6);
    else if (rng.chance(300)) v = 0;
    else if (rng.chance(600)) v = rng.range(7, 40);
    else v = rng.next();
    return req(1, 'h400 + 4 * k, v, rand_be());
  endfunction

  function bit [31:0] sparse();
    bit [31:0] v;
    for (int i = 0; i < 32; i++) v[i] = rng.chance(60);
    return v;
  endfunction

  function int unsigned read_off();
    case (rng.below(12))
      0, 1, 2: return 4 * rng.below(nsrc);
      3:       return 'h400 + 4 * rng.below(nsrc);
      4:       return 'h800 + 4 * rng.below(nw);
      5:       return 'h880 + 4 * rng.below(nw);
      6:       return 'h900 + 4 * rng.below(nw);
      7:       return rng.chance(500) ? 'hC00 : 'hC04;
      8:       return rng.chance(300) ? 'h3000 : (rng.chance(500) ? 'h1000 : 'h1004);
      9:       return 'h2000;
      10:      return rng.chance(500) ? 'h2008 : 'h200C;
      default: return rng.chance(500) ? 'h2010 : 'h2014;
    endcase
  endfunction

  function int unsigned unmapped_off(od_irq_model m);
    int unsigned off;
    for (int tries = 0; tries < 20; tries++) begin
      case (rng.below(8))
        0:       off = 4 * rng.range(nsrc, 255);
        1:       off = 'h400 + 4 * rng.range(nsrc, 255);
        2:       off = 'h800 + 4 * rng.range(nw, 31);
        3:       off = 'h0C08 + 4 * rng.below(16);
        4:       off = 'h2004;
        5:       off = 'h2018 + 4 * rng.below(64);
        6:       off = 'h3000 + 4 * rng.below(1024);
        default: off = rng.next() & (m.periph_bytes - 1) & 32'hFFFF_FFFC;
      endcase
      if (!m.mapped(off)) return off;
    end
    return 'hFFFC;
  endfunction

  function void timer_ops(od_irq_model m);
    bit [63:0] t;
    case (rng.below(6))
      0, 1, 2: begin
        // compare value a little ahead of mtime: high word first, then low word
        t = m.mtime + 64'(rng.range(4, 80));
        ops.push_back(req(1, 'h200C, t[63:32], 4'hF));
        ops.push_back(req(1, 'h2008, t[31:0], 4'hF));
      end
      3: ops.push_back(req(1, rng.chance(500) ? 'h2008 : 'h200C, 32'hFFFF_FFFF, 4'hF));
      4: ops.push_back(req(1, 'h2010, 32'hFFFF_FFF0 + rng.below(16), rand_be()));
      default: ops.push_back(req(1, 'h2014, rng.below(3), rand_be()));
    endcase
  endfunction

  function void random_op(od_irq_model m);
    int unsigned total;
    int unsigned pick;
    total = cfg.w_ctrl + cfg.w_mint + cfg.w_pend + cfg.w_pclr + cfg.w_read + cfg.w_unmapped +
        cfg.w_msip + cfg.w_timer + cfg.w_berrst + cfg.w_starve;
    pick = rng.below(total);
    if (pick < cfg.w_ctrl) begin
      ops.push_back(ctrl_op(rng.below(nsrc)));
      return;
    end
    pick -= cfg.w_ctrl;
    if (pick < cfg.w_mint) begin
      ops.push_back(mint_op(rng.below(nsrc)));
      return;
    end
    pick -= cfg.w_mint;
    if (pick < cfg.w_pend) begin
      ops.push_back(req(1, 'h800 + 4 * rng.below(nw), sparse(), rand_be()));
      return;
    end
    pick -= cfg.w_pend;
    if (pick < cfg.w_pclr) begin
      ops.push_back(req(1, 'h880 + 4 * rng.below(nw), sparse(), rand_be()));
      return;
    end
    pick -= cfg.w_pclr;
    if (pick < cfg.w_read) begin
      ops.push_back(req(0, read_off(), rng.next(), 4'(rng.below(16))));
      return;
    end
    pick -= cfg.w_read;
    if (pick < cfg.w_unmapped) begin
      ops.push_back(req(rng.chance(500), unmapped_off(m), rng.next(), rand_be()));
      return;
    end
    pick -= cfg.w_unmapped;
    if (pick < cfg.w_msip) begin
      ops.push_back(req(1, 'h2000, 32'(rng.chance(500)), rand_be()));
      return;
    end
    pick -= cfg.w_msip;
    if (pick < cfg.w_timer) begin
      timer_ops(m);
      return;
    end
    pick -= cfg.w_timer;
    if (pick < cfg.w_starve) begin
      ops.push_back(req(1, 'h3000, 32'(rng.below(24)) | (rng.chance(200) ? rng.next() : 0),
                        rng.chance(800) ? 4'h1 : rand_be()));
      return;
    end
    ops.push_back(req(1, 'h1000, 32'(rng.below(4)), rng.chance(800) ? 4'h1 : rand_be()));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Pins
  // ---------------------------------------------------------------------------------------------
  function void pins_next(od_irq_in_t cur);
    for (int unsigned p = 0; p < n_ext; p++) begin
      if (ladder_busy() && (p inside {lids})) continue;  // held by the ladder
      if (pins[p]) begin
        if (cur.claim && cur.claim_id == p && !pulse_kind[p] && hold[p] > 12) begin
          hold[p] = rng.range(1, 12);
        end
        if (hold[p] <= 1) pins[p] = 0;
        else hold[p]--;
      end else if (rng.chance(cfg.p_rise)) begin
        pins[p] = 1;
        hold[p] = pulse_kind[p] ? rng.range(1, 3) : rng.range(cfg.hold_min, cfg.hold_max);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Nesting ladder. Random traffic reaches a full stack only by chance: the levels of nested
  // entries climb to 15 within a few preemptions, and a refused take needs Cfg.shadow_depth
  // entries below 15 plus a request above the last. The ladder builds that state by
  // construction: it masks takes (mstatus.MIE) and stops the random traffic; when the trap unit
  // is idle (empty stack, no entry, no return), it writes en = 0 into every other source and
  // gives depth + 1 external level sources the base priorities 15 - depth .. 15 (no morphing),
  // their pins low; then, with MIE, meie set, threshold and level 0 and the handlers held from
  // returning, it raises the pin of ladder source j when the stack holds j entries and no entry
  // is in progress. Each one preempts the one below (priority one above the level), so the
  // stack fills in order and the last source requests above the full stack's level: the take
  // is refused. Then the pins drop, returns are allowed again and every source is programmed
  // anew at random, as after a reset.
  // ---------------------------------------------------------------------------------------------
  function bit ladder_busy();
    return lstate != L_OFF;
  endfunction

  function void ladder_end(od_irq_trap_agent a);
    a.hold_return = 0;
    foreach (lids[i]) begin
      pins[lids[i]] = 0;
      hold[lids[i]] = 0;
    end
    lids = {};
    for (int unsigned k = 0; k < nsrc; k++) ops.push_back(ctrl_op(k));
    lstate = L_OFF;
    lcount = 0;
  endfunction

  function void ladder_next(od_irq_trap_agent a);
    int unsigned depth;
    int unsigned r;
    bit [31:0]   w;
    depth = a.depth_max;
    lcount++;
    unique case (lstate)
      L_OFF: begin
        if (cfg.ladder_gap != 0 && depth + 1 <= n_ext && lcount >= cfg.ladder_gap) begin
          lstate = L_ARMED;
        end
      end
      L_ARMED: begin
        // takes masked (mstatus.MIE = 0, no random traffic): the handlers return and the stack
        // empties
        a.mie_global = 0;
        if (ops.size() == 0 && !a.in_entry && !a.complete_sent && a.id_stack.size() == 0) begin
          lids = {};
          while (lids.size() < depth + 1) begin
            r = rng.below(n_ext);
            if (!(r inside {lids})) lids.push_back(r);
          end
          foreach (lids[i]) pins[lids[i]] = 0;  // low until its step (a level may be held)
          for (int unsigned k = 0; k < nsrc; k++) begin
            w = 0;
            foreach (lids[j]) begin
              if (lids[j] == k) begin
                w[0]   = 1'b1;
                w[7:4] = 4'(15 - depth + j);
              end
            end
            ops.push_back(req(1, 4 * k, w, 4'hF));
          end
          lstate = L_PROG;
          lcount = 0;
        end
      end
      L_PROG: begin
        if (ops.size() == 0) begin
          lstate = L_SETTLE;
          lcount = 0;
        end
      end
      L_SETTLE: begin
        // the last write is in the cycle just driven; the candidate pipeline empties
        if (lcount > 4) begin
          a.mie_global  = 1;
          a.hold_return = 1;
          a.write_level(0);
          thresh = 0;
          meie   = 1;
          lfull0 = a.n_full;
          lstate = L_CLIMB;
          lcount = 0;
        end
      end
      L_CLIMB: begin
        r = a.id_stack.size();
        if (a.n_full != lfull0) begin
          n_ladders++;
          ladder_end(a);
        end else if (lcount > cfg.ladder_gap) begin
          ladder_end(a);  // not reached: the test's need_full reports it
        end else if (!a.in_entry && r <= depth) begin
          pins[lids[r]] = 1;
          hold[lids[r]] = 1;
        end
      end
      default: lstate = L_OFF;
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Directed latency trials: one source, quiet controller, level 0, threshold 0
  // ---------------------------------------------------------------------------------------------
  function void trial_next(od_irq_model m, od_irq_trap_agent a);
    bit [31:0] w;
    fire_now = 0;
    tcount++;
    unique case (tstate)
      T_SETUP: begin
        tsrc = (n_trials % 4 == 0) ? n_ext + (n_trials / 4) % 3 : rng.below(n_ext);
        w    = 0;
        w[0] = 1;
        w[1] = (tsrc < n_ext) ? rng.chance(500) : 1'b0;
        w[7:4] = 4'(rng.range(1, 15));
        ops.push_back(req(1, 4 * tsrc, w, 4'hF));
        tstate = T_WAIT;
        tcount = 0;
      end
      T_WAIT: begin
        if (tcount > 8 && ops.size() == 0 && !a.in_entry && a.id_stack.size() == 0) begin
          tstate = T_FIRE;
        end
      end
      T_FIRE: begin
        fire_now = 1;
        if (tsrc < n_ext) begin
          pins[tsrc] = 1;
          hold[tsrc] = 60;
        end else if (tsrc == n_ext + 2) begin
          ops.push_back(req(1, 'h2000, 1, 4'hF));
        end else if (tsrc == n_ext + 1) begin
          w = m.mtime[31:0] + 20;
          ops.push_back(req(1, 'h200C, m.mtime[63:32], 4'hF));
          ops.push_back(req(1, 'h2008, w, 4'hF));
        end
        tstate = T_OBSERVE;
        tcount = 0;
      end
      T_OBSERVE: begin
        if (tcount == 50) begin
          // clean up: source off, internal requests withdrawn
          ops.push_back(req(1, 4 * tsrc, 0, 4'hF));
          if (tsrc == n_ext) ops.push_back(req(1, 'h1000, 3, 4'hF));
          if (tsrc == n_ext + 1) ops.push_back(req(1, 'h200C, 32'hFFFF_FFFF, 4'hF));
          if (tsrc == n_ext + 2) ops.push_back(req(1, 'h2000, 0, 4'hF));
          tstate = T_CLEAN;
          tcount = 0;
        end
      end
      default: begin
        if (tcount > 20 && !a.in_entry && a.id_stack.size() == 0) begin
          n_trials++;
          tstate = T_SETUP;
        end
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------------
  // End of a cycle: sets pins, register request, bus error, threshold and mie of the next cycle
  // ---------------------------------------------------------------------------------------------
  function void next(od_irq_model m, od_irq_trap_agent a, od_irq_in_t cur, ref od_irq_in_t nxt);
    od_irq_in_t r;
    bit         berr_fire;
    berr_fire = 0;
    if (cfg.latency_mode) begin
      for (int unsigned p = 0; p < n_ext; p++) begin
        if (pins[p] && hold[p] <= 1) pins[p] = 0;
        else if (pins[p]) hold[p]--;
      end
      trial_next(m, a);
      berr_fire = fire_now && (tsrc == n_ext);
    end else begin
      if (cfg.ladder_gap != 0) ladder_next(a);
      pins_next(cur);
      if (!ladder_busy()) begin
        if (ops.size() == 0 && rng.chance(cfg.p_reg)) random_op(m);
        if (rng.chance(cfg.p_thresh)) thresh = rng.chance(700) ? rng.below(4) : rng.below(16);
        if (rng.chance(cfg.p_mie)) begin
          case (rng.below(3))
            0:       msie = !msie || rng.chance(300);
            1:       mtie = !mtie || rng.chance(300);
            default: meie = !meie || rng.chance(300);
          endcase
        end
        if (rng.chance(cfg.p_mie_global)) a.mie_global = !a.mie_global || rng.chance(300);
        if (rng.chance(cfg.p_level)) begin
          a.write_level(rng.chance(700) ? rng.below(3) : rng.below(16));
        end
      end
      berr_fire = rng.chance(cfg.p_berr);
    end
    nxt.req_valid = 0;
    nxt.req_we    = 0;
    nxt.req_addr  = 0;
    nxt.req_be    = 0;
    nxt.req_wdata = 0;
    if (ops.size() != 0) begin
      r             = ops.pop_front();
      nxt.req_valid = 1;
      nxt.req_we    = r.req_we;
      nxt.req_addr  = r.req_addr;
      nxt.req_be    = r.req_be;
      nxt.req_wdata = r.req_wdata;
    end
    for (int unsigned p = 0; p < 64; p++) nxt.irq[p] = (p < n_ext) ? pins[p] : 1'b0;
    nxt.bus_err      = berr_fire;
    nxt.bus_err_addr = berr_fire ? rng.next() : 0;
    nxt.thresh       = thresh;
    nxt.msie         = msie;
    nxt.mtie         = mtie;
    nxt.meie         = meie;
  endfunction
endclass
