// od_biu_cfg: the named tests of the BIU testbench and their stimulus knobs. Probabilities are
// per mille per cycle (or per transaction where stated).
class od_biu_cfg;
  string       name;
  int unsigned cycles = 20000;
  // slave
  int unsigned ar_ready_p = 700;  // ar_ready per cycle
  int unsigned aw_ready_p = 700;
  int unsigned w_ready_p = 700;
  int unsigned lat_min = 1;  // cycles from the (last) request handshake to the response
  int unsigned lat_max = 12;
  int unsigned resp_p = 800;  // a ready response is presented in a cycle
  int unsigned rd_err_p = 20;  // injected read error, per read
  int unsigned wr_err_p = 20;  // injected write error (the write still takes effect), per write
  // fetch requester
  int unsigned fetch_p = 500;  // a line request is presented
  int unsigned fetch_change_p = 300;  // a waiting request changes or drops
  int unsigned fetch_err_p = 30;  // the line is in an error window
  bit          fetch_unbounded = 1'b0;  // present requests without the requester's own limit
  // load-store side
  int unsigned op_p = 600;  // a new operation starts in a free cycle
  int unsigned load_p = 450;  // share of loads among operations
  int unsigned fence_p = 30;  // share of FENCE drains
  int unsigned hot_p = 600;  // the address is one of HotWords words (overlaps)
  int unsigned hot_words = 4;
  int unsigned data_err_p = 30;  // the access is in an error window
  // debug requester
  int unsigned dbg_p = 40;  // a new debug access starts in a free cycle
  int unsigned dbg_write_p = 500;  // share of writes
  int unsigned dbg_err_p = 60;  // the access is in an error window
  int unsigned dbg_abandon_p = 0;  // the request or access is abandoned (debug reset alone)
  // reset pulses under traffic: one in reset_gap cycles on average (0: none)
  int unsigned reset_gap = 0;
  // measurement: 0 none, 1 fetch throughput, 2 store throughput, 3 load latency,
  // 4 debug access latency
  int unsigned perf = 0;
  string       need[$];  // events the test must produce

  function new(string name);
    this.name = name;
    need = '{"fetch_rsp", "load_rsp", "store_b"};
  endfunction

  static function void names(ref string n[$]);
    n = '{"mix_a", "mix_b", "backpressure", "fetch_only", "data_only", "overlap_dense",
          "error_dense", "long_latency", "reset_traffic", "perf_fetch", "perf_store",
          "perf_load", "debug_mix", "debug_abandon", "perf_debug"};
  endfunction

  static function od_biu_cfg by_name(string name);
    od_biu_cfg c;
    c = new(name);
    case (name)
      "mix_a": begin
        c.need = '{"fetch_rsp", "load_rsp", "store_b", "rd_credit_full", "wr_credit_full",
                   "overlap_wait", "fetch_err", "load_err", "wr_err", "fence", "fetch_change",
                   "dbg_rd", "dbg_wr"};
      end
      "mix_b": begin
        c.ar_ready_p = 500;
        c.aw_ready_p = 400;
        c.w_ready_p  = 900;
        c.lat_min    = 1;
        c.lat_max    = 25;
        c.fetch_p    = 800;
        c.need = '{"fetch_rsp", "load_rsp", "store_b", "rd_credit_full", "wr_credit_full",
                   "overlap_wait", "rd_reorder", "fence"};
      end
      "backpressure": begin
        c.ar_ready_p = 150;
        c.aw_ready_p = 150;
        c.w_ready_p  = 150;
        c.resp_p     = 300;
        c.need = '{"fetch_rsp", "load_rsp", "store_b", "ar_stall", "aw_stall", "w_stall",
                   "w_before_aw", "aw_before_w", "ld_blocked_by_fetch_credits"};
      end
      "fetch_only": begin
        c.op_p    = 0;
        c.fetch_p = 900;
        c.need    = '{"fetch_rsp", "rd_credit_full", "fetch_err"};
      end
      "data_only": begin
        c.fetch_p = 0;
        c.op_p    = 900;
        c.need = '{"load_rsp", "store_b", "wr_credit_full", "overlap_wait", "load_err",
                   "wr_err", "fence"};
      end
      "overlap_dense": begin
        c.hot_words = 2;
        c.hot_p     = 950;
        c.load_p    = 500;
        c.lat_min   = 5;
        c.lat_max   = 30;
        c.need      = '{"load_rsp", "store_b", "overlap_wait", "overlap_sb_wait", "fence"};
      end
      "error_dense": begin
        c.rd_err_p    = 200;
        c.wr_err_p    = 200;
        c.data_err_p  = 200;
        c.fetch_err_p = 200;
        c.need = '{"fetch_err", "load_err", "wr_err"};
      end
      "long_latency": begin
        c.lat_min = 20;
        c.lat_max = 80;
        c.fetch_p = 900;
        c.need    = '{"fetch_rsp", "load_rsp", "store_b", "rd_credit_full", "wr_credit_full",
                      "rd_reorder"};
      end
      "reset_traffic": begin
        c.reset_gap = 700;
        c.dbg_p     = 200;
        c.need      = '{"fetch_rsp", "load_rsp", "store_b", "reset", "dbg_rd", "dbg_wr"};
      end
      "perf_fetch": begin
        c.cycles          = 3000;
        c.ar_ready_p      = 1000;
        c.resp_p          = 1000;
        c.lat_min         = 1;
        c.lat_max         = 1;
        c.rd_err_p        = 0;
        c.fetch_err_p     = 0;
        c.fetch_p         = 1000;
        c.fetch_change_p  = 0;
        c.fetch_unbounded = 1'b1;
        c.op_p            = 0;
        c.perf            = 1;
        c.dbg_p           = 0;
        c.need            = '{"fetch_rsp"};
      end
      "perf_store": begin
        c.cycles     = 3000;
        c.aw_ready_p = 1000;
        c.w_ready_p  = 1000;
        c.resp_p     = 1000;
        c.lat_min    = 1;
        c.lat_max    = 1;
        c.wr_err_p   = 0;
        c.fetch_p    = 0;
        c.op_p       = 1000;
        c.load_p     = 0;
        c.fence_p    = 0;
        c.hot_p      = 0;
        c.data_err_p = 0;
        c.perf       = 2;
        c.dbg_p      = 0;
        c.need       = '{"store_b"};
      end
      "perf_load": begin
        c.cycles     = 3000;
        c.ar_ready_p = 1000;
        c.resp_p     = 1000;
        c.lat_min    = 1;
        c.lat_max    = 1;
        c.rd_err_p   = 0;
        c.fetch_p    = 0;
        c.op_p       = 1000;
        c.load_p     = 1000;
        c.fence_p    = 0;
        c.data_err_p = 0;
        c.perf       = 3;
        c.dbg_p      = 0;
        c.need       = '{"load_rsp"};
      end
      "debug_mix": begin
        c.fetch_p    = 800;
        c.op_p       = 800;
        c.load_p     = 400;
        c.dbg_p      = 400;
        c.rd_err_p   = 60;
        c.wr_err_p   = 60;
        c.lat_min    = 1;
        c.lat_max    = 20;
        c.need = '{"fetch_rsp", "load_rsp", "store_b", "dbg_rd", "dbg_wr", "dbg_rd_err",
                   "dbg_wr_err", "dbg_over_fetch", "dbg_over_store", "dbg_behind_load",
                   "dbg_wait", "dbg_rd_overtakes", "dbg_b_overtakes", "rd_credit_full",
                   "wr_credit_full", "wr_err"};
      end
      "debug_abandon": begin
        c.dbg_p         = 500;
        c.dbg_abandon_p = 60;
        c.lat_min       = 5;
        c.lat_max       = 40;
        c.need = '{"fetch_rsp", "load_rsp", "store_b", "dbg_rd", "dbg_wr", "dbg_abandon",
                   "dbg_stale_rsp", "dbg_wait_stale"};
      end
      "perf_debug": begin
        c.cycles     = 3000;
        c.ar_ready_p = 1000;
        c.aw_ready_p = 1000;
        c.w_ready_p  = 1000;
        c.resp_p     = 1000;
        c.lat_min    = 1;
        c.lat_max    = 1;
        c.rd_err_p   = 0;
        c.wr_err_p   = 0;
        c.fetch_p    = 0;
        c.op_p       = 0;
        c.dbg_p      = 1000;
        c.dbg_err_p  = 0;
        c.perf       = 4;
        c.need       = '{"dbg_rd", "dbg_wr"};
      end
      default: c = null;
    endcase
    return c;
  endfunction
endclass
