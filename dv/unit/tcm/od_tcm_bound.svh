// od_tcm_bound: the guarantees of the TCM page's starvation and forced-slot section, checked at
// the ports independently of the cycle reference:
// * a slave request is granted within limit + 1 cycles of being presented (it loses at most
//   limit cycles), unless its bank was busy in a forced cycle during the wait (the stated
//   exception) or the limit changed during the wait; limit 0 has no bound;
// * forced cycles are at least limit + 1 cycles apart, so the core loses at most one cycle in
//   limit + 1;
// * a forced cycle is announced one cycle ahead: force_o follows a cycle with starve_o (or the
//   other arbiters' starve_o) and never follows a forced cycle;
// * in a forced cycle core_gnt_o and the fetch grant are 0; outside forced cycles core_gnt_o is
//   0 only while a full store buffer drains.
class od_tcm_bound;
  int unsigned age[NB];
  bit          excused[NB];
  int unsigned lim_start[NB];
  bit          have_force;
  int unsigned last_force;
  int unsigned lim_force;
  bit          prev_force;
  bit          prev_starve;
  bit          prev_ext;
  int unsigned max_age[NB];
  string       msg[$];

  function new();
    clear();
  endfunction

  function void clear();
    for (int b = 0; b < NB; b++) begin
      age[b]     = 0;
      excused[b] = 1'b0;
    end
    have_force  = 1'b0;
    prev_force  = 1'b0;
    prev_starve = 1'b0;
    prev_ext    = 1'b0;
  endfunction

  // One cycle of observed port values; returns messages of violated guarantees in msg
  function void cycle(int unsigned t, bit slv_valid[NB], bit slv_gnt[NB], bit busy[NB],
                      bit force_o, bit starve_o, bit ext_force, int unsigned lim,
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
    for (int b = 0; b < NB; b++) begin
      if (!slv_valid[b]) begin
        age[b] = 0;
        continue;
      end
      if (age[b] == 0) begin
        excused[b]   = 1'b0;
        lim_start[b] = lim;
      end
      age[b]++;
      if (force_o && busy[b]) excused[b] = 1'b1;
      if (lim != lim_start[b]) excused[b] = 1'b1;
      if (!excused[b] && lim != 0 && age[b] > lim + 1) begin
        msg.push_back($sformatf("slave request of bank %0d not granted in %0d cycles, limit %0d",
                                b, age[b], lim));
        excused[b] = 1'b1;
      end
      if (!excused[b] && age[b] > max_age[b]) max_age[b] = age[b];
      if (slv_gnt[b]) age[b] = 0;
    end
    prev_force  = force_o;
    prev_starve = starve_o;
    prev_ext    = ext_force;
  endfunction
endclass
