// od_axi_checker: AXI4 handshake rules of one port, sampled once per cycle (at the bus agents'
// strobe, the values the next clock edge captures) for the five channels AW, W, B, AR, R:
//   * valid and ready are never unknown (X or Z) outside reset, and valid is never unknown in
//     reset (a 4-state simulator sees X; Verilator is 2-state, where the reset rule below
//     catches a valid driven from an unreset flop, which starts at a random value);
//   * every valid is low while the port's reset is asserted;
//   * once valid is high without ready, valid stays high and the payload stays unchanged up to
//     and including the handshake cycle.
// The side that drives each channel's valid is named in the messages ("design" or "agent").
class od_axi_checker;

  localparam int NUM_CH = 5;

  string           port;
  string           drv[NUM_CH];     // who drives valid on each channel
  od_test_status   st;
  bit              pend[NUM_CH];    // valid without ready in the previous sampled cycle
  logic [127:0]    held[NUM_CH];    // payload of that cycle
  longint unsigned handshakes[NUM_CH];
  int              errors;

  static function string ch_name(int ch);
    case (ch)
      0: return "AW";
      1: return "W";
      2: return "B";
      3: return "AR";
      default: return "R";
    endcase
  endfunction

  // mst_side: the agent is the master of this port (it drives AW, W, AR), else the design is
  function new(string p, bit mst_side, od_test_status s);
    port = p;
    st = s;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      bit req_ch;
      req_ch = (ch == 0 || ch == 1 || ch == 3);
      drv[ch] = (req_ch == mst_side) ? "agent" : "design";
      pend[ch] = 1'b0;
      held[ch] = '0;
      handshakes[ch] = 0;
    end
    errors = 0;
  endfunction

  function void clear();
    for (int ch = 0; ch < NUM_CH; ch++) pend[ch] = 1'b0;
  endfunction

  local function void err(int ch, string msg);
    errors++;
    st.fail({"axi checker ", port}, $sformatf("%s channel (valid driven by the %s): %s",
                                             ch_name(ch), drv[ch], msg));
  endfunction

  // One channel in one cycle; in_reset: the port's reset is asserted
  function void sample(int ch, logic valid, logic ready, logic [127:0] payload, bit in_reset,
                       longint unsigned cycle);
    if ($isunknown(valid)) begin
      err(ch, $sformatf("valid is unknown (cycle %0d)", cycle));
      return;
    end
    if (in_reset) begin
      if (valid) err(ch, $sformatf("valid high during reset (cycle %0d)", cycle));
      pend[ch] = 1'b0;
      return;
    end
    if ($isunknown(ready)) err(ch, $sformatf("ready is unknown (cycle %0d)", cycle));
    if (pend[ch]) begin
      if (!valid) err(ch, $sformatf("valid dropped before ready (cycle %0d)", cycle));
      else if (payload !== held[ch]) begin
        err(ch, $sformatf("payload changed while valid waited for ready (cycle %0d): %0h -> %0h",
                          cycle, held[ch], payload));
      end
    end
    if (valid && ready) handshakes[ch]++;
    pend[ch] = valid && !ready;
    held[ch] = payload;
  endfunction

  function string summary();
    return $sformatf("AW %0d, W %0d, B %0d, AR %0d, R %0d handshakes", handshakes[0],
                     handshakes[1], handshakes[2], handshakes[3], handshakes[4]);
  endfunction

endclass
