// od_axi_mbox: the command channel from a test program to the AXI tests. A program writes
// mscratch (CSR 0x340) with a command in bits [7:0] and an argument in bits [31:8]; the
// committed write appears in the retire record (csr_we, csr_addr, csr_wdata), so the channel
// needs no memory address and no access the reference model does not see:
//   0x01 REGION   argument << 8 = base of a region reserved for the AXI agent (256-byte aligned)
//   0x02 SIZE     argument << 8 = size in bytes of the last region announced
//   0x10 START    start the test's traffic of phase "argument"
//   0x11 STOP     stop issuing bursts (bursts in flight complete)
//   0x20 BEGIN    start of a measured window "argument"
//   0x21 END      end of the measured window "argument"
//   0x30 FIGURES  the figures the test bench prepared since the last FIGURES go to the result
//                 list now, after the program's figures stored so far
//   0x40 PHASE    the program starts its run "argument" (corner-case aiming)
//   0x41 MODBASE  argument << 8 = base of the modulo buffer the Y pointer walks
//   0x42 MODCFG   argument = {length in bytes [23:12], signed step [11:0]} of that walk
// Each command is recorded with the retire cycle and a snapshot of the AXI master monitor's
// beat counts. FIGURES is handled at once, inside the retire callback, so that the figures
// take their place in the result list before the next program store to result: each prepared
// figure is printed and checked against its limits exactly as od_eot does for stored ones.
class od_axi_mbox extends od_retire_listener;

  localparam bit [11:0] CSR_MSCRATCH = 12'h340;
  localparam bit [7:0] CMD_REGION = 8'h01;
  localparam bit [7:0] CMD_SIZE = 8'h02;
  localparam bit [7:0] CMD_START = 8'h10;
  localparam bit [7:0] CMD_STOP = 8'h11;
  localparam bit [7:0] CMD_BEGIN = 8'h20;
  localparam bit [7:0] CMD_END = 8'h21;
  localparam bit [7:0] CMD_FIGURES = 8'h30;
  localparam bit [7:0] CMD_PHASE = 8'h40;
  localparam bit [7:0] CMD_MODBASE = 8'h41;
  localparam bit [7:0] CMD_MODCFG = 8'h42;

  od_tb_cfg          cfg;
  od_test_status     st;
  od_eot             eot;
  od_axi_mst_agent   axi;
  od_axi_cmd         cmds[$];      // every command, in program order
  int unsigned       next_cmd;     // first command not yet taken by the test
  longint            figures[$];   // prepared by the test for the next FIGURES
  string             fig_names[$];
  int unsigned       n_emitted;

  function new(od_tb_cfg c, od_test_status s, od_eot e, od_axi_mst_agent a);
    cfg = c;
    st = s;
    eot = e;
    axi = a;
    next_cmd = 0;
    n_emitted = 0;
  endfunction

  function void clear();
    cmds.delete();
    next_cmd = 0;
  endfunction

  function void add_figure(string name, longint v);
    figures.push_back(v);
    fig_names.push_back(name);
  endfunction

  local function void emit_figures();
    foreach (figures[i]) begin
      int     k;
      bit     has_min;
      bit     has_max;
      longint min_v;
      longint max_v;
      k = eot.results.size();
      eot.results.push_back(figures[i]);
      cfg.limits(k, has_min, min_v, has_max, max_v);
      $display("RESULT %s %s #%0d = %0d (limits %s .. %s) [test bench: %s]", cfg.test_name,
               cfg.cfg_name, k, figures[i], has_min ? $sformatf("%0d", min_v) : "-",
               has_max ? $sformatf("%0d", max_v) : "-", fig_names[i]);
      if (has_min && figures[i] < min_v) begin
        st.fail("result", $sformatf("figure #%0d (%s) = %0d is below the limit %0d", k,
                                    fig_names[i], figures[i], min_v));
      end
      if (has_max && figures[i] > max_v) begin
        st.fail("result", $sformatf("figure #%0d (%s) = %0d is above the limit %0d", k,
                                    fig_names[i], figures[i], max_v));
      end
    end
    n_emitted += figures.size();
    figures.delete();
    fig_names.delete();
  endfunction

  virtual function void write(od_retire_txn t);
    od_axi_cmd c;
    bit [31:0] v;
    if (t.rec.trap || t.rec.pred_off || !t.rec.csr_we || t.rec.csr_addr != CSR_MSCRATCH) return;
    // copied to a local first: Verilator 5.052 passes a packed-struct member select as a
    // constructor argument with the wrong width
    v = t.rec.csr_wdata;
    c = new(v[7:0], v[31:8]);
    c.cycle = t.cycle;
    c.axi_cycle = axi.cycle;
    for (int i = 0; i < 4; i++) begin
      c.w_beats[i] = axi.mon.w_beats[i];
      c.r_beats[i] = axi.mon.r_beats[i];
    end
    cmds.push_back(c);
    if (c.cmd == CMD_FIGURES) begin
      if (figures.size() == 0) begin
        st.fail("axi mailbox", "FIGURES before the test bench prepared any figure");
      end else begin
        emit_figures();
      end
    end
  endfunction

  // Waits for the next command of the program (blocking; the test's own process)
  task next(output od_axi_cmd c);
    wait (next_cmd < cmds.size() || st.done);
    if (next_cmd < cmds.size()) begin
      c = cmds[next_cmd];
      next_cmd++;
    end else begin
      c = new(8'h00, 24'h0);
    end
  endtask

  // Waits for the next command, which must be `cmd`; 0 (and a failure) otherwise
  task expect_cmd(bit [7:0] cmd, output od_axi_cmd c, output bit ok);
    next(c);
    ok = (c.cmd == cmd);
    // after the end of the program there is no command: the test stops without a new failure
    if (!ok && !st.done) begin
      st.fail("axi mailbox", $sformatf("program command %02h where %02h was expected", c.cmd, cmd));
    end
  endtask

endclass
