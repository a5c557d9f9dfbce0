// od_tcm_bound: the guarantees of the TCM page's starvation and forced-slot section, checked at
// the ports independently of the cycle reference, for the slave port of each bank and for debug:
// * every request, reads, full and partial writes alike, is granted within limit + 1 cycles of
//   being presented: a slave request with a limit of at least NeedMax (within NeedMax + 1 below),
//   a debug request with a limit of at least NeedMax + 1 (within NeedMax + 2 below: its first
//   cycle is in the arbiter's debug register); a change of the limit during the wait excuses the
//   request; limit 0 has no bound;
// * a forced cycle is announced one cycle ahead: force_o follows a cycle with starve_o (or the
//   other arbiters' starve_o);
// * in a forced cycle core_gnt_o and the fetch grant are 0; outside forced cycles core_gnt_o is
//   0 only while a full store buffer drains.
// It also measures the core's side: the longest run of consecutive forced cycles and the most
// forced cycles in any window of limit + 1 cycles, both at the reset limit 10, over stretches
// without the other arbiters' starve_o (which forces cycles of its own) and a limit change.
class od_tcm_bound;
  localparam int unsigned NR = NB + 1;  // requesters: slave port of each bank, then debug
  localparam int unsigned NeedMax = 4;  // TCM page: the largest need of a candidate
  int unsigned age[NR];
  bit          excused[NR];
  int unsigned lim_start[NR];
  bit          prev_starve;
  bit          prev_ext;
  int unsigned max_age[NR];
  // core side
  bit          hist[$];  // forced flags of the last limit + 1 cycles of a clean stretch
  int unsigned hist_lim;
  int unsigned run;
  int unsigned max_run;
  int unsigned max_window;
  string       msg[$];

  function new();
    clear();
  endfunction

  function void clear();
    for (int r = 0; r < NR; r++) begin
      age[r]     = 0;
      excused[r] = 1'b0;
    end
    prev_starve = 1'b0;
    prev_ext    = 1'b0;
    hist.delete();
    run = 0;
  endfunction

  // One cycle of observed port values; returns messages of violated guarantees in msg
  function void cycle(int unsigned t, bit slv_valid[NB], bit slv_gnt[NB], bit dbg_valid,
                      int unsigned dbg_bank, bit dbg_gnt, bit force_o, bit starve_o,
                      bit ext_force, int unsigned lim,
                      bit core_gnt, bit fetch_gnt, bit drain_first_valid);
    int unsigned n;
    msg.delete();
    if (force_o && !(prev_starve || prev_ext)) begin
      msg.push_back("forced cycle without starve_o in the cycle before");
    end
    if (force_o && (core_gnt || fetch_gnt)) begin
      msg.push_back("core or fetch grant in a forced cycle");
    end
    if (!core_gnt && !force_o && !drain_first_valid) begin
      msg.push_back("core_gnt_o low outside forced cycles and full-buffer drains");
    end
    // Core side: a clean stretch has no external force and one limit
    if (prev_ext || ext_force || lim != hist_lim || lim != 10) begin
      hist.delete();
      run      = 0;
      hist_lim = lim;
    end else begin
      hist.push_back(force_o);
      if (hist.size() > lim + 1) void'(hist.pop_front());
      run = force_o ? run + 1 : 0;
      if (run > max_run) max_run = run;
      if (hist.size() == lim + 1) begin
        n = 0;
        foreach (hist[i]) n += hist[i];
        if (n > max_window) max_window = n;
      end
    end
    for (int r = 0; r < NR; r++) begin
      bit          v;
      bit          gnt;
      int unsigned allowed;
      string       who;
      v   = (r < NB) ? slv_valid[r] : dbg_valid;
      gnt = (r < NB) ? slv_gnt[r] : dbg_gnt;
      who = (r < NB) ? $sformatf("slave request of bank %0d", r) : "debug request";
      if (!v) begin
        age[r] = 0;
        continue;
      end
      if (age[r] == 0) begin
        excused[r]   = 1'b0;
        lim_start[r] = lim;
      end
      age[r]++;
      if (lim != lim_start[r]) excused[r] = 1'b1;
      if (r < NB) allowed = (lim >= NeedMax) ? lim + 1 : NeedMax + 1;
      else allowed = (lim >= NeedMax + 1) ? lim + 1 : NeedMax + 2;
      if (!excused[r] && lim != 0 && age[r] > allowed) begin
        msg.push_back($sformatf("%s not granted in %0d cycles, limit %0d (bound %0d)", who,
                                age[r], lim, allowed));
        excused[r] = 1'b1;
      end
      if (!excused[r] && lim == 10 && age[r] > max_age[r]) max_age[r] = age[r];
      if (gnt) age[r] = 0;
    end
    prev_starve = starve_o;
    prev_ext    = ext_force;
  endfunction
endclass
