// od_eot: end of test. Watches committed stores: a store to tohost ends the test (1 passes,
// (code << 1) | 1 fails with code); every store to result is a measured figure, printed and
// checked against its limits (+result_min / +result_max, +resultK_min / +resultK_max); a test
// with limits that stores fewer figures than it has limits for fails.
class od_eot extends od_retire_listener;

  od_tb_cfg      cfg;
  od_test_status st;
  longint        results[$];

  function new(od_tb_cfg c, od_test_status s);
    cfg = c;
    st = s;
  endfunction

  virtual function void write(od_retire_txn t);
    bit [31:0] v;
    bit        has_min;
    bit        has_max;
    longint    min_v;
    longint    max_v;
    int        k;
    if (cfg.has_result && t.is_store_to(cfg.result_addr)) begin
      v = t.rec.mem[0].wdata;
      k = results.size();
      results.push_back(longint'(int'(v)));
      cfg.limits(k, has_min, min_v, has_max, max_v);
      $display("RESULT %s %s #%0d = %0d (limits %s .. %s)", cfg.test_name, cfg.cfg_name, k,
               int'(v), has_min ? $sformatf("%0d", min_v) : "-",
               has_max ? $sformatf("%0d", max_v) : "-");
      if (has_min && longint'(int'(v)) < min_v) begin
        st.fail("result", $sformatf("figure #%0d = %0d is below the limit %0d", k, int'(v),
                                    min_v));
      end
      if (has_max && longint'(int'(v)) > max_v) begin
        st.fail("result", $sformatf("figure #%0d = %0d is above the limit %0d", k, int'(v),
                                    max_v));
      end
    end
    if (t.is_store_to(cfg.tohost_addr)) begin
      v = t.rec.mem[0].wdata;
      if (v == 32'd1) begin
        if (cfg.any_limit() && results.size() < needed())
          st.fail("result", $sformatf({"the program stored %0d figures to result, ",
                                       "the limits ask for %0d"}, results.size(), needed()));
        else st.pass("tohost = 1");
      end else begin
        st.fail("program", $sformatf("tohost = %08h: failure code %0d", v, v >> 1));
      end
    end
  endfunction

  // Number of figures the limits refer to
  function int needed();
    int n;
    n = (cfg.has_result_min || cfg.has_result_max) ? 1 : 0;
    for (int k = 0; k < 8; k++) if (cfg.has_idx_min[k] || cfg.has_idx_max[k]) n = k + 1;
    return n;
  endfunction

  function void clear();
    results.delete();
  endfunction

endclass
