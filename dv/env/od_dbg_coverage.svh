// od_dbg_coverage: functional coverage of the debug port (doc/testplan.rst, Debug), sampled
// from the APB monitor (an od_apb_listener) at every completed transfer, with the core state of
// the core before the transfer (halted_o and the core reset pin of od_tb_if when the previous
// transfer completed: a command's effect is visible at its own completion):
//   cg_dbg_cmd     run command written to CMD (HALT, RESUME, STEP, CLR_RESET, two run commands)
//                  x core state (running, halted, in reset)
//   cg_dbg_err     error code read from ERR (NOT_HALTED, ILLEGAL, ACCESS, RESET, DECODE, ALIGN)
//   cg_dbg_window  register window of the address x direction, and the outcome (OKAY, PSLVERR)
//   cg_dbg_halt    halt cause read from CAUSE while the core is halted
//   cg_dbg_mem     MEM_DATA access size x direction (from the last MEM_CTRL write)
// Covergroups go to the coverage file (--coverage-user); the same bins are counted by name for
// the summary line printed at the end of the test.
class od_dbg_coverage extends od_apb_listener;

  virtual od_tb_if vif;
  int              hits[string];
  bit [1:0]        mem_size;
  int              prev_state;

  // The simulator declares the sample arguments at class scope as well, and members of its own per
  // covergroup that the class does not use
  /* verilator lint_off VARHIDDEN */
  /* verilator lint_off UNUSEDSIGNAL */
  covergroup cg_dbg_cmd with function sample(int cmd_kind, int cmd_state);
    cp_cmd: coverpoint cmd_kind {
      bins halt = {0};
      bins resume = {1};
      bins step = {2};
      bins clr_reset = {3};
      bins two_run_cmds = {4};
    }
    cp_state: coverpoint cmd_state {
      bins running = {0};
      bins halted = {1};
      bins in_reset = {2};
    }
    x_cmd_state: cross cp_cmd, cp_state;
  endgroup

  covergroup cg_dbg_err with function sample(int err_code);
    cp_code: coverpoint err_code {
      bins not_halted = {1};
      bins illegal = {2};
      bins access = {3};
      bins reset = {4};
      bins decode = {5};
      bins align = {6};
    }
  endgroup

  covergroup cg_dbg_window with function sample(int win, int win_write, int win_err);
    cp_win: coverpoint win {
      bins id = {0};
      bins status = {1};
      bins cmd = {2};
      bins ctrl = {3};
      bins cause = {4};
      bins err = {5};
      bins mem_addr = {6};
      bins mem_ctrl = {7};
      bins mem_data = {8};
      bins bp = {9};
      bins wp = {10};
      bins gpr = {11};
      bins fpr = {12};
      bins dpc = {13};
      bins lb = {14};
      bins csr = {15};
      bins undefined = {16};
    }
    cp_dir: coverpoint win_write {
      bins read = {0};
      bins write = {1};
    }
    cp_outcome: coverpoint win_err {
      bins okay = {0};
      bins slverr = {1};
    }
    x_win_dir: cross cp_win, cp_dir;
  endgroup

  covergroup cg_dbg_halt with function sample(int halt_cause);
    cp_cause: coverpoint halt_cause {
      bins halt = {1};
      bins step = {2};
      bins breakpoint = {3};
      bins watchpoint = {4};
      bins reset = {5};
      bins ebreak = {6};
    }
  endgroup

  covergroup cg_dbg_mem with function sample(int mem_sz, int mem_write);
    cp_size: coverpoint mem_sz {
      bins byte_ = {0};
      bins half = {1};
      bins word = {2};
    }
    cp_dir: coverpoint mem_write {
      bins read = {0};
      bins write = {1};
    }
    x_size_dir: cross cp_size, cp_dir;
  endgroup
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on VARHIDDEN */

  function new(virtual od_tb_if v);
    vif = v;
    mem_size = 2'd2;
    prev_state = 2;
    cg_dbg_cmd = new();
    cg_dbg_err = new();
    cg_dbg_window = new();
    cg_dbg_halt = new();
    cg_dbg_mem = new();
  endfunction

  local function void hit(string name);
    if (hits.exists(name)) hits[name]++;
    else hits[name] = 1;
  endfunction

  // Register window of an address (doc/debug.rst, Register map); 16 is an undefined address
  static function int window(bit [15:0] a);
    if (a[1:0] != 2'b00) return 16;
    case (a)
      16'h0000: return 0;
      16'h0004: return 1;
      16'h0008: return 2;
      16'h000C: return 3;
      16'h0010: return 4;
      16'h0014: return 5;
      16'h0020: return 6;
      16'h0024: return 7;
      16'h0028: return 8;
      default: ;
    endcase
    if (a >= 16'h0100 && a < 16'h0110) return 9;
    if (a >= 16'h0200 && a < 16'h0220 && a[3:2] != 2'b11) return 10;
    if (a >= 16'h1000 && a < 16'h1080) return 11;
    if (a >= 16'h1080 && a < 16'h1100) return 12;
    if (a == 16'h1100) return 13;
    if (a >= 16'h2000 && a < 16'h2200 && a[3:2] != 2'b11) return 14;
    if (a >= 16'h4000 && a < 16'h8000) return 15;
    return 16;
  endfunction

  virtual function void write_apb(od_apb_txn t);
    string wnames[17] = '{"id", "status", "cmd", "ctrl", "cause", "err", "mem_addr", "mem_ctrl",
                          "mem_data", "bp", "wp", "gpr", "fpr", "dpc", "lb", "csr", "undefined"};
    string cnames[5] = '{"halt", "resume", "step", "clr_reset", "two_run_cmds"};
    string snames[3] = '{"running", "halted", "in_reset"};
    string enames[7] = '{"none", "not_halted", "illegal", "access", "reset", "decode", "align"};
    string hnames[7] = '{"none", "halt", "step", "breakpoint", "watchpoint", "reset", "ebreak"};
    int w;
    int state;
    w = window(t.addr);
    state = prev_state;
    prev_state = (vif.rst_n !== 1'b1) ? 2 : (vif.halted === 1'b1) ? 1 : 0;
    cg_dbg_window.sample(w, int'(t.write), int'(t.slverr));
    hit($sformatf("cg_dbg_window.%s_%s", wnames[w], t.write ? "w" : "r"));
    if (t.slverr) hit($sformatf("cg_dbg_window.%s_slverr", wnames[w]));
    if (w == 2 && t.write) begin
      int c;
      c = -1;
      case (t.wdata[3:0])
        4'h1: c = 0;
        4'h2: c = 1;
        4'h4: c = 2;
        4'h8: c = 3;
        default: if ($countones(t.wdata[2:0]) > 1) c = 4;
      endcase
      if (c >= 0) begin
        cg_dbg_cmd.sample(c, state);
        hit($sformatf("cg_dbg_cmd.%s_%s", cnames[c], snames[state]));
      end
    end
    if (w == 5 && !t.write && !t.slverr && t.rdata[2:0] != 3'd0 && t.rdata[2:0] != 3'd7) begin
      cg_dbg_err.sample(int'(t.rdata[2:0]));
      hit({"cg_dbg_err.", enames[t.rdata[2:0]]});
    end
    if (w == 4 && !t.write && !t.slverr && vif.halted === 1'b1 && t.rdata[2:0] != 3'd0 &&
        t.rdata[2:0] != 3'd7) begin
      cg_dbg_halt.sample(int'(t.rdata[2:0]));
      hit({"cg_dbg_halt.", hnames[t.rdata[2:0]]});
    end
    if (w == 7 && t.write && !t.slverr && t.wdata[1:0] != 2'd3) mem_size = t.wdata[1:0];
    if (w == 8 && !t.slverr) begin
      cg_dbg_mem.sample(int'(mem_size), int'(t.write));
      hit($sformatf("cg_dbg_mem.size%0d_%s", mem_size, t.write ? "w" : "r"));
    end
  endfunction

  function void report();
    string s;
    s = "";
    foreach (hits[k]) s = {s, $sformatf(" %s=%0d", k, hits[k])};
    $display("COVERAGE dbg:%s", (s == "") ? " (no debug transfer)" : s);
  endfunction

endclass
