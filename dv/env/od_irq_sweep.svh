// od_irq_sweep: the request-phase coverage of the interrupt sweep tests (doc/testplan.rst,
// Interrupt sweeps). The monitor hands it every cycle's D stage, every rise of a source input
// and every take; at the end of the test `check` fails when a phase the test is written for was
// not reached. The pass limits of the entries and returns themselves stay the monitor's.
// Plusargs (none: the class records nothing and checks nothing):
//   +irq_sweep=rise|first|mret|ops   the kind of reference event
//   +irq_sweep_ref=ID                the source whose request starts each trial (request A)
//   +irq_sweep_lo=ID +irq_sweep_hi=ID  the probe sources (request B, at a lower and a higher
//                                    level than A)
//   +irq_sweep_win=LO:HI             offsets of B from the event to cover (default -4:12)
//   +irq_sweep_span=N                the longest distance of B from A (default 64)
//   +irq_sweep_at=PC                 the event instruction (program symbol sweep_at): first
//                                    cycle in D (first) or last cycle in D, its issue (mret)
//   +irq_sweep_op0=PC .. op2=PC  +irq_sweep_done=N0,N1,N2   the iterative operations of the
//                                    ops sweep and their done cycles (E1 cycles 1 to N)
// rise, first, mret: a trial is a request of A and at most one request of B within the span
// (the PAIR command): B belongs to the nearest request of A (rise, where B may come first) or to
// the latest one before it (first, mret). Trials without B calibrate: the distance from A's
// request to the event (0 for rise) must be the same in every calibration trial after the first
// two (the predictors are warm then). A trial with B at distance g from A covers offset g -
// distance, the phase of B against the event of an undisturbed trial. Every offset of the
// window must be covered for both probes.
// ops: at each take, the phase of each operation is the take cycle minus the last cycle its
// instruction was in D (0: killed in D); phases 1 to N must all be reached for each operation.
class od_irq_sweep;

  localparam int unsigned MaxPhase = 64;
  localparam longint EventSpan = 400;  // the latest event of a trial after A's request

  string       mode;
  int unsigned ref_id;
  int unsigned probe_id[2];
  int          win_lo;
  int          win_hi;
  bit [31:0]   at_pc;
  int unsigned n_op;
  bit [31:0]   op_pc[3];
  int unsigned op_done[3];
  longint      ref_rise[$];
  longint      probe_rise0[$];
  longint      probe_rise1[$];
  longint      events[$];
  bit          at_prev;
  bit          op_prev[3];
  longint      op_last[3];
  bit          op_hit[3][MaxPhase];
  int unsigned n_takes;
  longint      pair_span;              // the longest distance of B from A (+irq_sweep_span)

  function new();
    string s;
    int lo;
    int hi;
    mode = "";
    ref_id = '1;
    probe_id[0] = '1;
    probe_id[1] = '1;
    win_lo = -4;
    win_hi = 12;
    at_pc = '1;
    n_op = 0;
    n_takes = 0;
    at_prev = 1'b0;
    for (int k = 0; k < 3; k++) begin
      op_pc[k] = '1;
      op_done[k] = 0;
      op_prev[k] = 1'b0;
      op_last[k] = -1;
      for (int p = 0; p < MaxPhase; p++) op_hit[k][p] = 1'b0;
    end
    if (!$value$plusargs("irq_sweep=%s", mode)) mode = "";
    void'($value$plusargs("irq_sweep_ref=%d", ref_id));
    void'($value$plusargs("irq_sweep_lo=%d", probe_id[0]));
    void'($value$plusargs("irq_sweep_hi=%d", probe_id[1]));
    if ($value$plusargs("irq_sweep_win=%s", s) && $sscanf(s, "%d:%d", lo, hi) == 2) begin
      win_lo = lo;
      win_hi = hi;
    end
    pair_span = 64;
    void'($value$plusargs("irq_sweep_span=%d", pair_span));
    void'($value$plusargs("irq_sweep_at=%h", at_pc));
    if ($value$plusargs("irq_sweep_op0=%h", op_pc[0])) n_op = 1;
    if ($value$plusargs("irq_sweep_op1=%h", op_pc[1])) n_op = 2;
    if ($value$plusargs("irq_sweep_op2=%h", op_pc[2])) n_op = 3;
    if ($value$plusargs("irq_sweep_done=%s", s)) begin
      int unsigned d0;
      int unsigned d1;
      int unsigned d2;
      void'($sscanf(s, "%d,%d,%d", d0, d1, d2));
      op_done[0] = d0;
      op_done[1] = d1;
      op_done[2] = d2;
    end
  endfunction

  function bit active();
    return mode != "";
  endfunction

  function void clear();
    ref_rise.delete();
    probe_rise0.delete();
    probe_rise1.delete();
    events.delete();
    at_prev = 1'b0;
    for (int k = 0; k < 3; k++) begin
      op_prev[k] = 1'b0;
      op_last[k] = -1;
    end
  endfunction

  function void rise(int unsigned k, longint c);
    if (!active()) return;
    if (k == ref_id) ref_rise.push_back(c);
    if (k == probe_id[0]) probe_rise0.push_back(c);
    if (k == probe_id[1]) probe_rise1.push_back(c);
  endfunction

  // the D stage of cycle c (od_align bundle_o, both slots)
  function void d_stage(longint c, bit v0, bit [31:0] pc0, bit v1, bit [31:0] pc1);
    bit here;
    if (!active()) return;
    here = (v0 && pc0 == at_pc) || (v1 && pc1 == at_pc);
    if (mode == "first" && here && !at_prev) events.push_back(c);
    if (mode == "mret" && !here && at_prev) events.push_back(c - 1);
    at_prev = here;
    for (int unsigned k = 0; k < n_op; k++) begin
      bit op_here;
      op_here = (v0 && pc0 == op_pc[k]) || (v1 && pc1 == op_pc[k]);
      if (op_prev[k] && !op_here) op_last[k] = c - 1;
      op_prev[k] = op_here;
    end
  endfunction

  // a take in cycle c (after d_stage of the same cycle)
  function void take(longint c);
    if (!active()) return;
    n_takes++;
    for (int unsigned k = 0; k < n_op; k++) begin
      longint p;
      p = op_prev[k] ? 0 : (op_last[k] < 0 ? -1 : c - op_last[k]);
      if (p >= 0 && p < longint'(MaxPhase)) op_hit[k][int'(p)] = 1'b1;
    end
  endfunction

  local function string op_name(int unsigned k);
    return $sformatf("op%0d at %08h", k, op_pc[k]);
  endfunction

  // nearest request of A within the span of cycle b; -1: none
  local function longint ref_of(longint b);
    longint best;
    longint best_d;
    best = -1;
    best_d = 0;
    foreach (ref_rise[i]) begin
      longint d;
      d = (b > ref_rise[i]) ? b - ref_rise[i] : ref_rise[i] - b;
      // rise: the nearest request (B may come first); first, mret: the latest one before B
      if (mode != "rise" && ref_rise[i] > b) continue;
      if (d <= pair_span && (best < 0 || d < best_d)) begin
        best = ref_rise[i];
        best_d = d;
      end
    end
    return best;
  endfunction

  local function bit has_probe(longint a);
    foreach (probe_rise0[i]) if (ref_of(probe_rise0[i]) == a) return 1'b1;
    foreach (probe_rise1[i]) if (ref_of(probe_rise1[i]) == a) return 1'b1;
    return 1'b0;
  endfunction

  local function void check_probe(od_test_status st, string tname, longint rises[$],
                                  int unsigned id, longint ev_dist);
    bit hit[int];
    string miss;
    int n_hit;
    foreach (rises[i]) begin
      longint a;
      longint o;
      a = ref_of(rises[i]);
      if (a < 0) continue;
      o = rises[i] - a - ev_dist;
      if (o >= longint'(win_lo) && o <= longint'(win_hi)) hit[int'(o)] = 1'b1;
    end
    miss = "";
    n_hit = 0;
    for (int o = win_lo; o <= win_hi; o++) begin
      if (hit.exists(o)) n_hit++;
      else miss = {miss, $sformatf(" %0d", o)};
    end
    $display("%s", $sformatf({"IRQSWEEP %s: source %0d (%0d requests), offsets %0d..%0d ",
                              "from the %s event: %0d of %0d%s"},
             tname, id, rises.size(), win_lo, win_hi, mode, n_hit, win_hi - win_lo + 1,
             (miss == "") ? "" : {", missing", miss}));
    if (miss != "") begin
      st.fail("irq sweep", $sformatf("source %0d: offsets%s from the %s event not reached", id,
                                     miss, mode));
    end
  endfunction

  // End-of-test check of a sweep test
  function void check(od_test_status st, string tname);
    if (!active()) return;
    if (mode == "ops") begin
      if (n_op == 0) st.fail("irq sweep", "ops sweep without +irq_sweep_op0");
      for (int unsigned k = 0; k < n_op; k++) begin
        string miss;
        int n_hit;
        miss = "";
        n_hit = 0;
        if (op_done[k] == 0 || op_done[k] >= MaxPhase) begin
          st.fail("irq sweep", $sformatf("%s: no done cycle in +irq_sweep_done", op_name(k)));
          continue;
        end
        for (int unsigned p = 1; p <= op_done[k]; p++) begin
          if (op_hit[k][p]) n_hit++;
          else miss = {miss, $sformatf(" %0d", p)};
        end
        $display("IRQSWEEP %s: %s, takes in E1 cycles 1..%0d: %0d of %0d%s (%0d takes)", tname,
                 op_name(k), op_done[k], n_hit, op_done[k],
                 (miss == "") ? "" : {", missing", miss}, n_takes);
        if (miss != "") begin
          st.fail("irq sweep", $sformatf("%s: no take in E1 cycles%s", op_name(k), miss));
        end
      end
      return;
    end
    if (!(mode inside {"rise", "first", "mret"})) begin
      st.fail("irq sweep", {"unknown +irq_sweep=", mode});
      return;
    end
    begin
      longint ev_dist;
      longint cal[$];
      ev_dist = 0;
      if (mode != "rise") begin
        foreach (ref_rise[i]) begin
          longint a;
          a = ref_rise[i];
          if (has_probe(a)) continue;
          foreach (events[j]) begin
            if (events[j] >= a && events[j] - a <= EventSpan) begin
              cal.push_back(events[j] - a);
              break;
            end
          end
        end
        if (cal.size() < 3) begin
          st.fail("irq sweep", $sformatf({"%0d calibration trials (request A without B, ",
                                          "followed by the event), at least 3 needed"},
                                         cal.size()));
          return;
        end
        ev_dist = cal[cal.size() - 1];
        for (int i = 2; i < cal.size(); i++) begin
          if (cal[i] != ev_dist) begin
            st.fail("irq sweep", $sformatf({"calibration trial %0d: event %0d cycles after ",
                                            "request A, another trial %0d"}, i, cal[i], ev_dist));
          end
        end
        $display("IRQSWEEP %s: %0d calibration trials, %s event %0d cycles after request A",
                 tname, cal.size(), mode, ev_dist);
      end
      check_probe(st, tname, probe_rise0, probe_id[0], ev_dist);
      check_probe(st, tname, probe_rise1, probe_id[1], ev_dist);
    end
  endfunction

endclass
