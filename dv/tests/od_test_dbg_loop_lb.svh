// od_test_dbg_loop_lb: one reading of the whole loop buffer through the LB window of the debug
// port (doc/debug.rst, Register map: LB[i].TAG = {line address [31:3], L, E, V}, LB[i].LO and
// LB[i].HI the line data; line i is set i mod sets, way i / sets) and its comparison with
// another reading.
// Two readings are the same when every set holds the same valid lines with the same E and L
// bits, whatever way each line sits in: an invalidation clears V only and keeps the fill
// pointers (doc/loop_buffer.rst, Updates), so two passes that start from an invalidated buffer
// fill the same lines into ways that depend on the earlier history of the set. Invalid lines
// are not compared (their tags and data are left from earlier allocations). check_data()
// compares the data of every valid line with the ITCM contents of the reference model.
class od_test_dbg_loop_lb;

  int unsigned lines;
  int unsigned sets;
  bit [31:0]   tag[$];
  bit [31:0]   lo[$];
  bit [31:0]   hi[$];
  /* verilator lint_off UNUSEDSIGNAL */
  // read by the sequences that take the reading
  bit          err;          // a window read ended with PSLVERR
  /* verilator lint_on UNUSEDSIGNAL */

  function new(int unsigned n_lines, int unsigned n_ways);
    lines = n_lines;
    sets = n_lines / n_ways;
    err = 1'b0;
  endfunction

  task read(od_env_pkg::od_dbg_api dbg);
    bit [31:0] t;
    bit [31:0] l;
    bit [31:0] h;
    tag.delete();
    lo.delete();
    hi.delete();
    for (int unsigned i = 0; i < lines; i++) begin
      dbg.lb_read(i, t, l, h);
      if (dbg.last_err) err = 1'b1;
      tag.push_back(t);
      lo.push_back(l);
      hi.push_back(h);
    end
  endtask

  function int unsigned n_valid();
    n_valid = 0;
    foreach (tag[i]) if (tag[i][0]) n_valid++;
  endfunction

  // Sorted descriptions of the valid lines of set s
  function void set_lines(int unsigned s, ref string q[$]);
    q.delete();
    for (int unsigned i = s; i < lines; i += sets) begin
      if (tag[i][0]) q.push_back($sformatf("%08h E%0d L%0d", {tag[i][31:3], 3'b000}, tag[i][1],
                                           tag[i][2]));
    end
    q.sort();
  endfunction

  // "" when both readings hold the same valid lines per set, else the first difference
  function string diff(od_test_dbg_loop_lb o);
    string a[$];
    string b[$];
    for (int unsigned s = 0; s < sets; s++) begin
      set_lines(s, a);
      o.set_lines(s, b);
      if (a.size() != b.size()) begin
        return $sformatf("set %0d holds %0d valid lines, the other reading %0d (%s)", s,
                         a.size(), b.size(), describe_set(s));
      end
      foreach (a[i]) begin
        if (a[i] != b[i]) return $sformatf("set %0d: line %s, the other reading %s", s, a[i], b[i]);
      end
    end
    return "";
  endfunction

  function string describe_set(int unsigned s);
    string q[$];
    string r;
    set_lines(s, q);
    r = "";
    foreach (q[i]) begin
      if (i != 0) r = {r, ", "};
      r = {r, q[i]};
    end
    return r;
  endfunction

  // "" when every valid line holds the model's ITCM line at its address
  function string check_data(od_env_pkg::od_ref_adapter m);
    foreach (tag[i]) begin
      bit [31:0] a;
      bit [31:0] el;
      bit [31:0] eh;
      if (!tag[i][0]) continue;
      a = {tag[i][31:3], 3'b000};
      el = m.mem_read(a, 2'd2);
      eh = m.mem_read(a + 4, 2'd2);
      if (lo[i] != el || hi[i] != eh) begin
        return $sformatf("line %0d (%08h): data %08h_%08h, the ITCM holds %08h_%08h", i, a, hi[i],
                         lo[i], eh, el);
      end
    end
    return "";
  endfunction

  function string sprint();
    string r;
    r = $sformatf("%0d valid lines:", n_valid());
    for (int unsigned s = 0; s < sets; s++) r = {r, $sformatf(" [%0d] %s;", s, describe_set(s))};
    return r;
  endfunction

endclass
