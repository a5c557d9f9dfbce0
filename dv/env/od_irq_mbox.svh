// od_irq_mbox: the command channel from a test program to the interrupt agent. Like the AXI
// tests' mailbox (od_axi_mbox), a program writes mscratch (CSR 0x340); the committed write is in
// the retire record, so the model sees an ordinary CSR write. An interrupt command has the tag
// 0xA in bits [31:28] and a code 0x50..0x5F in bits [7:0] (any other mscratch value, such as a
// handler's saved register, is not a command); bits [27:8] are the argument. Delays count agent
// cycles from the cycle in which the command's retire record is seen, which is a fixed number of
// cycles after the command left W, so a program can place a request at any cycle offset from
// its own instructions.
//   0x50 RAISE   [14:8] pin, [27:15] delay: the pin goes high and stays high
//   0x51 LOWER   [14:8] pin, [27:15] delay: the pin goes low
//   0x52 PULSE   [14:8] pin, [27:15] delay: a pulse of the current width (default 2 cycles)
//   0x53 WIDTH   [27:8] pulse width in cycles
//   0x54 PHASE   [27:8] phase of the next changes in ps after the clock edge; 0 is random
//   0x55 STORM   [27:8] mean cycles between random pin events (od_irq_storm); 0 stops
//   0x56 EMASK   [27:8] edge pins 0..19 of the storm
//   0x57 LMASK   [27:8] level pins 0..19 of the storm
//   0x58 LOWALL  every pin low, the storm's held levels included
//   0x59 EXPECT  [27:8] the program expects at least this many interrupt entries by the end of
//                the test (checked against the monitor's count)
//   0x5A PAIR    [14:8] pin A, [21:15] pin B, [27:22] gap: a pulse on A 16 cycles after the
//                command (or the PBASE delay) and one on B `gap` cycles after that (two
//                requests at a fixed distance)
//   0x5B PBASE   [27:8] the delay of pin A in the PAIR commands that follow; 0 restores 16
//   0x5C PSKEW   [27:8] cycles added to the gap of the PAIR commands that follow (default 0)
class od_irq_mbox extends od_retire_listener;

  localparam bit [11:0] CSR_MSCRATCH = 12'h340;
  localparam bit [3:0] TAG = 4'hA;
  localparam bit [7:0] CMD_RAISE = 8'h50;
  localparam bit [7:0] CMD_LOWER = 8'h51;
  localparam bit [7:0] CMD_PULSE = 8'h52;
  localparam bit [7:0] CMD_WIDTH = 8'h53;
  localparam bit [7:0] CMD_PHASE = 8'h54;
  localparam bit [7:0] CMD_STORM = 8'h55;
  localparam bit [7:0] CMD_EMASK = 8'h56;
  localparam bit [7:0] CMD_LMASK = 8'h57;
  localparam bit [7:0] CMD_LOWALL = 8'h58;
  localparam bit [7:0] CMD_EXPECT = 8'h59;
  localparam bit [7:0] CMD_PAIR = 8'h5A;
  localparam bit [7:0] CMD_PBASE = 8'h5B;
  localparam bit [7:0] CMD_PSKEW = 8'h5C;
  localparam longint unsigned PairDelay = 16;

  od_test_status   st;
  od_irq_driver    drv;
  od_irq_storm     storm;
  int unsigned     width;
  int              phase_ps;
  longint unsigned n_cmds;
  int unsigned     expect_entries;
  longint unsigned pair_delay;
  longint unsigned pair_skew;

  function new(od_test_status s, od_irq_driver d, od_irq_storm r);
    st = s;
    drv = d;
    storm = r;
    width = 2;
    phase_ps = -1;
    n_cmds = 0;
    expect_entries = 0;
    pair_delay = PairDelay;
    pair_skew = 0;
  endfunction

  static function bit is_cmd(bit [31:0] v);
    return v[31:28] == TAG && v[7:4] == 4'h5;
  endfunction

  virtual function void write(od_retire_txn t);
    bit [31:0] v;
    bit [19:0] arg;
    int unsigned pin;
    longint unsigned delay;
    if (t.rec.trap || t.rec.pred_off || !t.rec.csr_we || t.rec.csr_addr != CSR_MSCRATCH) return;
    v = t.rec.csr_wdata;
    if (!is_cmd(v)) return;
    arg = v[27:8];
    pin = 32'(arg[6:0]);
    delay = longint'(arg[19:7]);
    n_cmds++;
    case (v[7:0])
      CMD_RAISE: drv.set_at(pin, delay, 1'b1, phase_ps);
      CMD_LOWER: drv.set_at(pin, delay, 1'b0, phase_ps);
      CMD_PULSE: drv.pulse_at(pin, delay, width, phase_ps);
      CMD_WIDTH: width = (arg == 0) ? 1 : 32'(arg);
      CMD_PHASE: phase_ps = (arg == 0) ? -1 : int'(arg);
      CMD_STORM: begin
        if (arg == 0) storm.stop();
        else storm.start(32'(arg));
      end
      CMD_EMASK: storm.edge_mask = 64'(arg);
      CMD_LMASK: storm.level_mask = 64'(arg);
      CMD_LOWALL: begin
        storm.stop();
        storm.clear();
        for (int unsigned i = 0; i < drv.n_ext; i++) drv.set_at(i, 0, 1'b0, phase_ps);
      end
      CMD_EXPECT: expect_entries = 32'(arg);
      CMD_PAIR: begin
        drv.pulse_at(pin, pair_delay, width, phase_ps);
        drv.pulse_at(32'(arg[13:7]), pair_delay + pair_skew + longint'(arg[19:14]), width,
                     phase_ps);
      end
      CMD_PBASE: pair_delay = (arg == 0) ? PairDelay : longint'(arg);
      CMD_PSKEW: pair_skew = longint'(arg);
      default: st.fail("irq mailbox", $sformatf("unknown interrupt command %08h", v));
    endcase
  endfunction

endclass
