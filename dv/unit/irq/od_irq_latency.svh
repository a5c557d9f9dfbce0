// od_irq_latency: measures the request-to-candidate latency in cycles and checks it against the
// figure of doc/irq.rst: 2 cycles from the synchronized request (the first cycle the source's
// input shows it, taken from the model) to irq_req_o with that source as the candidate, 4 from
// an external pin. Two measurements:
// * directed trials (latency test): one source from a quiet controller, every trial measured;
// * random traffic: a source that starts requesting in cycle s must not be the candidate in s and
//   s+1; when it is the winner over all sources in s and s+1 it must be the candidate in s+2
//   unless it is dropped in s+1 (the model says which). Each such case is measured.
class od_irq_latency;
  localparam int unsigned CandLatency = 2;  // doc/irq.rst, Arbitration and the candidate
  localparam int unsigned SyncCycles = 2;  // od_sync stages in front of an external source

  int unsigned nsrc;
  // directed trial
  bit          armed;
  int unsigned a_id;
  bit          a_ext;
  longint      t_fire;
  longint      t_sync;
  bit          sync_seen;
  // random traffic: per source, the cycle its request started and whether it has been the winner
  bit          req_q[];
  bit          open[];
  longint      start[];
  bit          won[];
  // results
  int unsigned n_directed;
  int unsigned n_runs;
  int unsigned lat_min;
  int unsigned lat_max;
  int unsigned pin_min;
  int unsigned pin_max;
  int unsigned errors;
  string       first_error;

  function new(int unsigned nsrc_i);
    nsrc       = nsrc_i;
    req_q      = new[nsrc];
    open       = new[nsrc];
    start      = new[nsrc];
    won        = new[nsrc];
    n_directed = 0;
    n_runs     = 0;
    lat_min    = '1;
    lat_max    = 0;
    pin_min    = '1;
    pin_max    = 0;
    errors     = 0;
    reset();
  endfunction

  function void reset();
    armed = 0;
    for (int unsigned k = 0; k < nsrc; k++) begin
      req_q[k] = 0;
      open[k]  = 0;
    end
  endfunction

  function void arm(int unsigned id, bit ext, longint t);
    armed     = 1;
    a_id      = id;
    a_ext     = ext;
    t_fire    = t;
    sync_seen = 0;
  endfunction

  function void fail(string msg);
    if (errors == 0) first_error = msg;
    errors++;
  endfunction

  function void record(int unsigned lat);
    if (lat < lat_min) lat_min = lat;
    if (lat > lat_max) lat_max = lat;
    if (lat != CandLatency) begin
      fail($sformatf("latency %0d cycles, documented %0d", lat, CandLatency));
    end
  endfunction

  // Once per cycle, after the model's eval of cycle t
  function void observe(longint t, od_irq_model m, od_irq_out_t o);
    // directed trial
    if (armed) begin
      if (!sync_seen && m.s[a_id]) begin
        sync_seen = 1;
        t_sync    = t;
      end
      if (sync_seen && o.irq_req && o.cand_id == a_id) begin
        record(int'(t - t_sync));
        n_directed++;
        if (a_ext) begin
          int unsigned pin;
          pin = int'(t - t_fire);
          if (pin < pin_min) pin_min = pin;
          if (pin > pin_max) pin_max = pin;
          if (pin != CandLatency + SyncCycles) begin
            fail($sformatf("pin-to-request latency %0d, documented %0d", pin,
                           CandLatency + SyncCycles));
          end
        end
        armed = 0;
      end else if (t - t_fire > 40) begin
        fail($sformatf("no request within 40 cycles of the trial of ID %0d", a_id));
        armed = 0;
      end
    end

    // random traffic
    for (int unsigned k = 0; k < nsrc; k++) begin
      if (open[k]) begin
        longint d;
        bit     shown;
        d     = t - start[k];
        shown = o.cand_valid && (o.cand_id == k);
        if (d < CandLatency) begin
          if (shown) fail($sformatf("ID %0d candidate %0d cycles after its request", k, d));
          won[k] = won[k] && m.win_valid && (m.win_id == k);
        end else begin
          if (shown) begin
            record(CandLatency);
            n_runs++;
          end else if (won[k] && m.rc_valid && (m.rc_id == k)) begin
            fail($sformatf("ID %0d not the candidate %0d cycles after its request", k, d));
          end
          open[k] = 0;
        end
      end
      if (m.req[k] && !req_q[k]) begin
        open[k]  = 1;
        start[k] = t;
        won[k]   = m.win_valid && (m.win_id == k);
      end
      req_q[k] = m.req[k];
    end
  endfunction
endclass
