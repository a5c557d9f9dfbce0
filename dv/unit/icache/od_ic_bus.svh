// od_ic_bus: the BIU's fetch port and the AXI read slave behind it, as one agent of the
// instruction-cache unit bench (doc/biu.rst, Instruction cache fill port). It takes a fill
// request when a read credit is free (Outst requests in flight) and its ready draw allows;
// with L the slave's AR-to-first-R latency, the first beat of a request taken in cycle c is on
// fill_rsp_i in cycle c + 2 + L (AR in c + 1, R in c + 1 + L, the BIU's R register), later
// beats follow one per cycle or after random gaps, every request after the earlier ones (ID 0,
// in order). A burst's beats wrap from the critical fetch line. Data and SLVERR/DECERR come from
// od_ic_mem. Checks (doc/icache.rst, Interfaces): a burst held until taken (valid, address,
// burst); a single read not yet taken held until taken, except that it may give the port to a
// burst in any cycle (it is shown again, before any other single read, when no kill comes
// between) and is withdrawn in a kill cycle (never for another single read: every request
// behind it is killed too); at most NumLfb bursts receiving beats; dup_line tells the
// environment that a burst repeats a line in flight; n_withdrawn counts the single reads
// withdrawn in a kill cycle, n_yield those that gave the port to a burst. hold_line (set by a
// sequence) holds back the beats after the first of every burst of the lines it lists, until
// the line is removed from it (the slave stalls that burst; later reads stay behind it).
class od_ic_bus;
  typedef struct {
    int unsigned id;
    fl_t         addr;
    bit          burst;
    int unsigned beats;  // delivered
    int unsigned due;    // cycle of the next beat
    int unsigned fv;     // cycle the request became valid
    int unsigned take;   // cycle the BIU took it
  } rd_t;

  local od_ic_rng rng;
  local od_ic_mem mem;
  rd_t            q[$];
  // knobs
  int unsigned    lat_min;
  int unsigned    lat_max;
  int unsigned    p_ready;  // 1/1000
  int unsigned    p_gap;    // 1/1000 per beat
  int unsigned    gap_max;
  // state of the current cycle
  bit             ready;
  bit             beat_v;
  rd_t            beat_rd;
  fl_t            beat_addr;
  data_t          beat_data;
  bit             beat_err;
  local bit       prev_v;
  local fl_t      prev_addr;
  local bit       prev_burst;
  local bit       prev_taken;
  local int unsigned next_id;
  local int unsigned last_due;
  local int unsigned fv_cycle;
  int unsigned    beat_cycle[fl_t];  // cycle of the latest beat of each fetch line
  // measurements
  int unsigned    n_burst;
  int unsigned    n_single;
  int unsigned    n_err_beats;
  int unsigned    max_inflight;
  int unsigned    last_take_cycle;
  int unsigned    last_take_lat;
  int unsigned    n_withdrawn;
  int unsigned    n_yield;    // single reads not yet taken that gave the port to a burst
  local bit       yielded;    // one of them, outside a kill, not shown again yet
  local fl_t      yield_addr;
  bit             dup_line;   // the burst taken now is for a line whose burst is in flight
  string          errs[$];
  bit             hold_line[ln_t];  // lines whose bursts stop after their first beat

  function new(od_ic_rng rng, od_ic_mem mem);
    this.rng = rng;
    this.mem = mem;
    lat_min  = 0;
    lat_max  = 0;
    p_ready  = 1000;
    p_gap    = 0;
    gap_max  = 0;
    reset();
  endfunction

  function void reset();
    q.delete();
    prev_v     = 1'b0;
    prev_taken = 1'b0;
    next_id    = 1;
    last_due   = 0;
    n_withdrawn = 0;
    n_yield    = 0;
    yielded    = 1'b0;
    hold_line.delete();
    ready      = 1'b0;
    beat_v     = 1'b0;
  endfunction

  function bit idle();
    return q.size() == 0;
  endfunction

  // Inputs of cycle c (one step after the edge)
  function void drive(int unsigned c);
    ready  = (q.size() < Outst) && rng.chance(p_ready);
    beat_v = 1'b0;
    if (q.size() != 0 && q[0].due <= c &&
        !(q[0].burst && q[0].beats != 0 && hold_line.exists(q[0].addr[31:5]))) begin
      beat_v    = 1'b1;
      beat_rd   = q[0];
      beat_addr = q[0].burst ? {q[0].addr[31:5], 2'(q[0].addr[4:3] + q[0].beats)} : q[0].addr;
      beat_data = mem.read(beat_addr);
      beat_err  = mem.err(beat_addr);
      if (beat_err) n_err_beats++;
    end
  endfunction

  // Outputs of cycle c (two steps later), kill: fetch's kill_i in c. Returns 1 when a request
  // is taken; rd is it.
  function bit sample(int unsigned c, bit v, fl_t a, bit burst, bit kill, output rd_t rd);
    int unsigned inflight;
    bit          taken;
    bit          same;
    dup_line = 1'b0;
    same     = v && a == prev_addr && burst == prev_burst;
    // a kill discards the request of a single read that gave the port to a burst
    if (kill) yielded = 1'b0;
    if (prev_v && !prev_taken && !same) begin
      if (prev_burst) begin
        errs.push_back($sformatf("cycle %0d: burst request not held until taken (was %h)", c,
                                 {prev_addr, 3'b0}));
      end else if (v && burst) begin
        // a single read gives the port to a burst in any cycle; outside a kill it comes back
        n_yield++;
        if (!kill) begin
          yielded    = 1'b1;
          yield_addr = prev_addr;
        end
      end else if (!kill) begin
        errs.push_back($sformatf("cycle %0d: single read %h withdrawn outside a kill cycle%s", c,
                                 {prev_addr, 3'b0},
                                 v ? $sformatf(" for the single read %h", {a, 3'b0}) : ""));
      end else if (v) begin
        errs.push_back($sformatf("cycle %0d: single read %h withdrawn in a kill cycle for %s %h",
                                 c, {prev_addr, 3'b0}, "the single read of a killed request",
                                 {a, 3'b0}));
      end else begin
        n_withdrawn++;
      end
    end
    // the single read shown after a hand-over is the one that gave the port (request order)
    if (yielded && v && !burst) begin
      if (a != yield_addr) begin
        errs.push_back($sformatf("cycle %0d: single read %h gave the port to a burst and %s %h",
                                 c, {yield_addr, 3'b0}, "the next single read shown is",
                                 {a, 3'b0}));
      end
      yielded = 1'b0;
    end
    if (v && (!prev_v || prev_taken || !same)) fv_cycle = c;
    // the beat of this cycle leaves the queue
    if (beat_v) begin
      beat_cycle[beat_addr] = c;
      q[0].beats++;
      if (q[0].beats == (q[0].burst ? 4 : 1)) begin
        last_due = c;
        q.pop_front();
      end else begin
        q[0].due = c + 1 + (rng.chance(p_gap) ? rng.range(1, gap_max) : 0);
      end
    end
    taken      = v && ready;
    prev_v     = v;
    prev_addr  = a;
    prev_burst = burst;
    prev_taken = taken;
    if (!taken) return 1'b0;
    if (burst) begin
      inflight = 0;
      foreach (q[i]) begin
        if (q[i].burst) inflight++;
        if (q[i].burst && q[i].addr[31:5] == a[31:5]) dup_line = 1'b1;
      end
      if (inflight + 1 > NumLfb) begin
        errs.push_back($sformatf("cycle %0d: a burst with %0d line-fill bursts in flight", c,
                                 inflight));
      end
      n_burst++;
    end else begin
      n_single++;
    end
    rd.id    = next_id++;
    rd.addr  = a;
    rd.burst = burst;
    rd.beats = 0;
    rd.fv    = fv_cycle;
    rd.take  = c;
    last_take_lat = rng.range(lat_min, lat_max);
    rd.due   = c + 2 + last_take_lat;
    if (q.size() != 0 || last_due >= rd.due) begin
      int unsigned after;
      after = (q.size() != 0) ? q[q.size()-1].due + (q[q.size()-1].burst ? 4 : 1) : last_due + 1;
      if (rd.due < after) rd.due = after;
    end
    last_take_cycle = c;
    q.push_back(rd);
    if (q.size() > max_inflight) max_inflight = q.size();
    return 1'b1;
  endfunction
endclass
