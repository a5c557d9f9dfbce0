// od_pmp_events: counts of the situations the PMP testbench was written to produce. A test fails
// when a required situation never occurred, so a change of the stimulus cannot leave a test that
// checks nothing.
class od_pmp_events;
  typedef enum int {
    EV_NA4_DECIDES,         // an NA4 entry decided a checked access
    EV_TOR_DECIDES,         // a TOR entry decided
    EV_TOR0_DECIDES,        // TOR entry 0 (lower bound 0) decided
    EV_TOR_ABOVE_4G,        // a TOR entry with its top above 4 GB decided
    EV_TOR_EMPTY,           // an access lay between the bounds of an inverted (empty) TOR entry
    EV_PRIORITY,            // a lower-numbered entry decided against a higher one that matched
    EV_M_LOCK_DENY,         // machine mode denied by a locked entry
    EV_M_LOCK_ALLOW,        // machine mode allowed by a locked entry
    EV_M_UNLOCKED_ALLOW,    // machine mode allowed by an unlocked entry without the permission
    EV_M_NOMATCH_ALLOW,     // machine mode, no entry matches: allowed
    EV_U_NOMATCH_DENY,      // user mode, no entry matches: denied
    EV_U_ALLOW,             // user mode allowed by an entry
    EV_U_DENY,              // user mode denied by an entry
    EV_STORE_DENY_READ_OK,  // a store denied where a load of the same address is allowed
    EV_FETCH_SPLIT,         // the two words of a fetch line got different answers
    EV_FETCH_DENY,          // a fetch word denied
    EV_WR_CFG_LOCKED,       // a pmpcfg byte write ignored: entry locked
    EV_WR_ADDR_LOCKED,      // a pmpaddr write ignored: entry locked
    EV_WR_ADDR_TOR_LOCKED,  // a pmpaddr write ignored: the next entry is a locked TOR
    EV_WR_RW01,             // a pmpcfg byte written with R = 0, W = 1 (stored with W cleared)
    EV_WR_UNIMPL,           // a write to an entry that is not implemented
    EV_RD_UNIMPL,           // a read of an entry that is not implemented
    EV_RD_OTHER,            // a read of a CSR number the PMP does not own
    EV_RESET_TRAFFIC,       // a reset asserted while requests and writes were driven
    EV_COUNT
  } ev_e;

  int unsigned count[EV_COUNT];
  int unsigned napot_size[33];  // deciding NAPOT entries by trailing ones of pmpaddr

  function new();
    foreach (count[i]) count[i] = 0;
    foreach (napot_size[i]) napot_size[i] = 0;
  endfunction

  function void hit(ev_e e);
    count[e]++;
  endfunction

  // Empty string when every required situation occurred, else the list of missing ones
  function string missing(bit need_reset, bit need_all_napot);
    string s;
    s = "";
    for (int i = 0; i < EV_COUNT; i++) begin
      ev_e e;
      e = ev_e'(i);
      if (e == EV_RESET_TRAFFIC && !need_reset) continue;
      if (count[i] == 0) s = {s, " ", e.name()};
    end
    if (need_all_napot) begin
      for (int t = 0; t < 33; t++) begin
        if (napot_size[t] == 0) s = {s, $sformatf(" NAPOT_ONES_%0d", t)};
      end
    end
    return s;
  endfunction

  function string summary();
    string s;
    int    napot_bins;
    napot_bins = 0;
    foreach (napot_size[t]) if (napot_size[t] != 0) napot_bins++;
    s = $sformatf("napot_sizes=%0d/33", napot_bins);
    for (int i = 0; i < EV_COUNT; i++) begin
      ev_e e;
      e = ev_e'(i);
      s = {s, $sformatf(" %s=%0d", e.name(), count[i])};
    end
    return s;
  endfunction
endclass
