// od_trace_coverage: functional coverage of the instruction trace encoder (doc/testplan.rst,
// Instruction trace), sampled by the trace checker (od_trace_checker) at the end of the test:
//   cg_trc_pkt   packet kinds in a decoded stream (one sample per kind present in the stream)
//   cg_trc_mode  for each TRCTRL value that enabled the trace: the sink (port, RAM circular,
//                RAM stop when full), the loss case (none; packets lost without stall mode;
//                stall mode with the port blocked for a window of cycles and nothing lost), the
//                address filter (none, range, trigger) and the privilege filter (machine and
//                user, machine only, user only)
// Covergroups go to the coverage file (--coverage-user); the same bins are counted by name for
// the summary line printed at the end of the test.
class od_trace_coverage;

  int hits[string];

  // The simulator declares the sample arguments at class scope as well, and members of its own per
  // covergroup that the class does not use
  /* verilator lint_off VARHIDDEN */
  /* verilator lint_off UNUSEDSIGNAL */
  covergroup cg_trc_pkt with function sample(int pkt_kind);
    cp_kind: coverpoint pkt_kind {
      bins pad = {0};
      bins bmap = {1};
      bins itgt = {2};
      bins exc = {3};
      bins intr = {4};
      bins ret = {5};
      bins chain = {6};
      bins sync = {7};
      bins ovf = {8};
      bins halt = {9};
      bins resume = {10};
      bins off = {11};
      bins lctx = {12};
      bins ts = {13};
    }
  endgroup

  covergroup cg_trc_mode with function sample(int sink_kind, int loss_kind, int filt_kind,
                                              int priv_kind);
    cp_sink: coverpoint sink_kind {
      bins port = {0};
      bins ram_circular = {1};
      bins ram_stop = {2};
    }
    cp_loss: coverpoint loss_kind {
      bins none = {0};
      bins lost_no_stall = {1};
      bins stall_blocked = {2};
    }
    cp_filt: coverpoint filt_kind {
      bins none = {0};
      bins range = {1};
      bins trigger = {2};
    }
    cp_priv: coverpoint priv_kind {
      bins m_and_u = {0};
      bins m_only = {1};
      bins u_only = {2};
    }
  endgroup
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on VARHIDDEN */

  function new();
    cg_trc_pkt = new();
    cg_trc_mode = new();
  endfunction

  local function void hit(string name);
    if (hits.exists(name)) hits[name]++;
    else hits[name] = 1;
  endfunction

  // One decoded stream: counts[t] packets of kind t (the decoder's order, PAD .. TS)
  function void sample_packets(int unsigned counts[14]);
    string names[14] = '{"pad", "bmap", "itgt", "exc", "intr", "ret", "chain", "sync", "ovf",
                         "halt", "resume", "off", "lctx", "ts"};
    for (int t = 0; t < 14; t++) begin
      if (counts[t] != 0) begin
        cg_trc_pkt.sample(t);
        hit({"cg_trc_pkt.", names[t]});
      end
    end
  endfunction

  // One enabling TRCTRL value (doc/trace.rst, Registers); lost: TRLOST or TRSTAT.OVF at the
  // end; blocked: the port agent held ready low for a window of cycles
  function void sample_mode(bit [31:0] ctrl, bit lost, bit blocked);
    string snames[3] = '{"port", "ram_circular", "ram_stop"};
    string lnames[3] = '{"none", "lost_no_stall", "stall_blocked"};
    string fnames[3] = '{"none", "range", "trigger"};
    string pnames[3] = '{"m_and_u", "m_only", "u_only"};
    int s;
    int l;
    int f;
    int p;
    s = ctrl[1] ? 0 : ctrl[2] ? 2 : 1;
    l = -1;
    if (!ctrl[3] && lost) l = 1;
    else if (ctrl[3] && ctrl[1] && blocked && !lost) l = 2;
    else if (!lost) l = 0;
    f = (ctrl[9:8] == 2'd1) ? 1 : (ctrl[9:8] == 2'd2) ? 2 : 0;
    p = (ctrl[12] && ctrl[13]) ? 0 : ctrl[12] ? 1 : ctrl[13] ? 2 : -1;
    if (l < 0 || p < 0) return;   // a loss in stall mode fails the check; no privilege traces
    cg_trc_mode.sample(s, l, f, p);
    hit({"cg_trc_mode.", snames[s]});
    hit({"cg_trc_mode.", lnames[l]});
    hit({"cg_trc_mode.filt_", fnames[f]});
    hit({"cg_trc_mode.priv_", pnames[p]});
  endfunction

  function void report();
    string s;
    s = "";
    foreach (hits[k]) s = {s, $sformatf(" %s=%0d", k, hits[k])};
    $display("COVERAGE trace:%s", (s == "") ? " (no trace)" : s);
  endfunction

endclass
