// od_ic_sb: response scoreboard of the instruction-cache unit bench. Every accepted request is
// an entry, in order; a response is checked against the head: data and err of each part from
// the model's prediction (arrays: the model's way data, err 0; a fill buffer or a bypass read:
// the memory image and its error mark; stress mode: the memory image), and its cycle against
// the expected latency when the entry is timed. A kill discards every entry accepted before
// its cycle (a response in the kill cycle is still checked: fetch drops it).
class od_ic_sb;
  local od_ic_model model;
  local od_ic_mem   mem;
  entry_t           q[$];
  string            errs[$];
  int unsigned      n_rsp;
  int unsigned      n_killed;
  int unsigned      n_timed;
  int unsigned      last_rsp_cycle;
  int unsigned      last_lat;

  function new(od_ic_model model, od_ic_mem mem);
    this.model = model;
    this.mem   = mem;
  endfunction

  function void push(entry_t e);
    q.push_back(e);
  endfunction

  local function void check_part(int unsigned c, entry_t e, int k, data_t d, bit err);
    fl_t   a;
    data_t xd;
    bit    xe;
    a = e.addr + fl_t'(k);
    if (e.part[k].src == SRC_HIT) begin
      xd = model.dat[e.part[k].way][od_ic_model::set_of(a[31:5])][a[4:3]];
      xe = 1'b0;
    end else begin
      xd = mem.read(a);
      xe = mem.err(a);
    end
    if (err !== xe || d !== xd) begin
      errs.push_back($sformatf(
          "cycle %0d: response %0d of %h part %0d (src %s): data %h err %0d, expected %h err %0d",
          c, n_rsp, {a, 3'b0}, k, e.part[k].src.name(), d, err, xd, xe));
    end
  endfunction

  function void response(int unsigned c, bit v, data_t d, bit err, data_t d2, bit err2);
    entry_t e;
    if (!v) return;
    if (q.size() == 0) begin
      errs.push_back($sformatf("cycle %0d: response with no request outstanding", c));
      return;
    end
    e = q.pop_front();
    if (c <= e.acc) errs.push_back($sformatf("cycle %0d: response in its request's cycle", c));
    check_part(c, e, 0, d, err);
    if (e.pair) check_part(c, e, 1, d2, err2);
    last_rsp_cycle = c;
    last_lat       = c - e.acc;
    if (e.timed) begin
      n_timed++;
      if (int'(c - e.acc) != e.lat) begin
        errs.push_back($sformatf("cycle %0d: request %h (pair %0d) answered after %0d, %s %0d",
                                 c, {e.addr, 3'b0}, e.pair, c - e.acc, "the page gives",
                                 e.lat));
      end
    end
    n_rsp++;
  endfunction

  // kill in cycle c: every entry accepted before c is discarded
  function void kill(int unsigned c);
    while (q.size() != 0 && q[0].acc < c) begin
      void'(q.pop_front());
      n_killed++;
    end
  endfunction
endclass
