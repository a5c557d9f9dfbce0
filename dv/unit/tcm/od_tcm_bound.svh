// od_tcm_bound: the guarantees of the TCM page's starvation and forced-slot section, checked at
// the ports independently of the cycle reference, for the slave port of each bank and for debug:
// * every forced cycle of a request's wait either grants it or is lost; a request that loses no
//   forced cycle is granted within limit + 1 cycles of being presented, and one that loses k
//   within (k + 1) (limit + 1);
// * a request loses at most one forced cycle (its bank wrote a held merged word), or at most three
//   when the other candidate of its bank (slave or debug) requested during the wait; a change of
//   the limit during the wait excuses the request; limit 0 has no bound;
// * forced cycles are at least limit + 1 cycles apart, so the core loses at most one cycle in
//   limit + 1;
// * a forced cycle is announced one cycle ahead: force_o follows a cycle with starve_o (or the
//   other arbiters' starve_o) and never follows a forced cycle;
// * in a forced cycle core_gnt_o and the fetch grant are 0; outside forced cycles core_gnt_o is
//   0 only while a full store buffer drains.
class od_tcm_bound;
  localparam int unsigned NR = NB + 1;  // requesters: slave port of each bank, then debug
  int unsigned age[NR];
  int unsigned lost[NR];
  bit          rival[NR];  // the other candidate of the bank requested during the wait
  bit          excused[NR];
  int unsigned lim_start[NR];
  bit          have_force;
  int unsigned last_force;
  int unsigned lim_force;
  bit          prev_force;
  bit          prev_starve;
  bit          prev_ext;
  int unsigned max_age[NR];
  int unsigned max_lost[NR];
  string       msg[$];

  function new();
    clear();
  endfunction

  function void clear();
    for (int r = 0; r < NR; r++) begin
      age[r]     = 0;
      lost[r]    = 0;
      rival[r]   = 1'b0;
      excused[r] = 1'b0;
    end
    have_force  = 1'b0;
    prev_force  = 1'b0;
    prev_starve = 1'b0;
    prev_ext    = 1'b0;
  endfunction

  // One cycle of observed port values; returns messages of violated guarantees in msg
  function void cycle(int unsigned t, bit slv_valid[NB], bit slv_gnt[NB], bit dbg_valid,
                      int unsigned dbg_bank, bit dbg_gnt, bit force_o, bit starve_o,
                      bit ext_force, int unsigned lim,
                      bit core_gnt, bit fetch_gnt, bit drain_first_valid);
    msg.delete();
    if (force_o && !(prev_starve || prev_ext)) begin
      msg.push_back("forced cycle without starve_o in the cycle before");
    end
    if (force_o && prev_force) begin
      msg.push_back("forced cycles adjacent");
    end
    if (force_o && (core_gnt || fetch_gnt)) begin
      msg.push_back("core or fetch grant in a forced cycle");
    end
    if (!core_gnt && !force_o && !drain_first_valid) begin
      msg.push_back("core_gnt_o low outside forced cycles and full-buffer drains");
    end
    if (force_o) begin
      if (have_force && lim_force == lim && lim != 0 && t - last_force < lim + 1) begin
        msg.push_back($sformatf("forced cycles %0d apart, limit %0d", t - last_force, lim));
      end
      have_force = 1'b1;
      last_force = t;
      lim_force  = lim;
    end
    for (int r = 0; r < NR; r++) begin
      bit          v;
      bit          gnt;
      bit          other;
      int unsigned allowed;
      string       who;
      v     = (r < NB) ? slv_valid[r] : dbg_valid;
      gnt   = (r < NB) ? slv_gnt[r] : dbg_gnt;
      other = (r < NB) ? (dbg_valid && dbg_bank == r) : slv_valid[dbg_bank];
      who   = (r < NB) ? $sformatf("slave request of bank %0d", r) : "debug request";
      if (!v) begin
        age[r] = 0;
        continue;
      end
      if (age[r] == 0) begin
        excused[r]   = 1'b0;
        lost[r]      = 0;
        rival[r]     = 1'b0;
        lim_start[r] = lim;
      end
      age[r]++;
      if (other) rival[r] = 1'b1;
      if (force_o && !gnt) lost[r]++;
      if (lim != lim_start[r]) excused[r] = 1'b1;
      allowed = rival[r] ? 3 : 1;
      if (!excused[r] && lim != 0 && lost[r] > allowed) begin
        msg.push_back($sformatf("%s lost %0d forced cycles (allowed %0d), limit %0d", who,
                                lost[r], allowed, lim));
        excused[r] = 1'b1;
      end
      if (!excused[r] && lim != 0 && age[r] > (lost[r] + 1) * (lim + 1)) begin
        msg.push_back($sformatf("%s not granted in %0d cycles after %0d lost forced cycles, limit %0d",
                                who, age[r], lost[r], lim));
        excused[r] = 1'b1;
      end
      if (!excused[r] && age[r] > max_age[r]) max_age[r] = age[r];
      if (!excused[r] && lost[r] > max_lost[r]) max_lost[r] = lost[r];
      if (gnt) age[r] = 0;
    end
    prev_force  = force_o;
    prev_starve = starve_o;
    prev_ext    = ext_force;
  endfunction
endclass
