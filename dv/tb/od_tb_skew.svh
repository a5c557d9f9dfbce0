// od_tb_skew.svh: the synchronizer skew hook of the top-level test bench, included in tb_top.
// The two first-stage flops of a two-bit od_sync sample an asynchronous input independently, so
// in silicon a change of both bits can reach the receiver in two different cycles (doc/common.rst,
// od_sync: sampling uncertainty of one cycle per bit). With +sync_skew=NAME one output bit of a
// synchronizer reaches its receiver one core cycle after the other (a force on the receiver's
// net; the synchronizer and its assertions are untouched); without the plusarg nothing is forced.
//   op_tag     u_dbg.u_core.u_op_hs.u_sync_req: the operation tag late against the start
//   op_start   u_dbg.u_core.u_op_hs.u_sync_req: the start late against the tag
//   apb_tag    u_trace.u_apb_hs.u_sync_req: the access tag late against the request
//   apb_valid  u_trace.u_apb_hs.u_sync_req: the request late against the tag
// The late bit is the synchronizer's output of the cycle before, reset with the synchronizer.
// tb_if.skew_armed shows that a hook is armed; tb_if.skew_cycles counts the core cycles in which
// the receiver saw the late bit differ from the synchronizer's output (the skew took effect),
// from the last time both resets were asserted.
  typedef enum int unsigned {
    SKEW_NONE,
    SKEW_OP_TAG,
    SKEW_OP_START,
    SKEW_APB_TAG,
    SKEW_APB_VALID
  } skew_sel_e;

  localparam int unsigned SkewTagBit = 0;  // {start or request, tag} at both synchronizers
  localparam int unsigned SkewReqBit = 1;

  skew_sel_e   skew_sel;
  logic        skew_op_rst_n;   // reset of u_op_hs.u_sync_req
  logic        skew_apb_rst_n;  // reset of u_apb_hs.u_sync_req
  logic [1:0]  skew_op_s;       // u_op_hs.u_sync_req output
  logic [1:0]  skew_apb_s;      // u_apb_hs.u_sync_req output
  logic [1:0]  skew_op_q;       // ... one core cycle later
  logic [1:0]  skew_apb_q;
  logic        skew_seen;       // the forced bit differs from the synchronizer's output
  logic [31:0] skew_cycles_q;  // reset only with both resets

  assign skew_op_rst_n  = dut.u_dbg.u_core.u_op_hs.u_sync_req.rst_ni;
  assign skew_apb_rst_n = dut.u_trace.u_apb_hs.u_sync_req.rst_ni;
  assign skew_op_s      = dut.u_dbg.u_core.u_op_hs.u_sync_req.q_o;
  assign skew_apb_s     = dut.u_trace.u_apb_hs.u_sync_req.q_o;

  always_ff @(posedge clk or negedge skew_op_rst_n) begin
    if (!skew_op_rst_n) begin
      skew_op_q <= '0;
    end else begin
      skew_op_q <= skew_op_s;
    end
  end

  always_ff @(posedge clk or negedge skew_apb_rst_n) begin
    if (!skew_apb_rst_n) begin
      skew_apb_q <= '0;
    end else begin
      skew_apb_q <= skew_apb_s;
    end
  end

  always_comb begin
    case (skew_sel)
      SKEW_OP_TAG:    skew_seen = dut.u_dbg.u_core.u_op_hs.tag_s != skew_op_s[SkewTagBit];
      SKEW_OP_START:  skew_seen = dut.u_dbg.u_core.u_op_hs.start_s != skew_op_s[SkewReqBit];
      SKEW_APB_TAG:   skew_seen = dut.u_trace.u_apb_hs.tag_s != skew_apb_s[SkewTagBit];
      SKEW_APB_VALID: skew_seen = dut.u_trace.u_apb_hs.start_s != skew_apb_s[SkewReqBit];
      default:        skew_seen = 1'b0;
    endcase
  end

  always_ff @(posedge clk or negedge skew_op_rst_n) begin
    if (!skew_op_rst_n) begin
      skew_cycles_q <= '0;
    end else if (skew_seen) begin
      skew_cycles_q <= skew_cycles_q + 32'd1;
    end
  end

  assign tb_if.skew_armed  = skew_sel != SKEW_NONE;
  assign tb_if.skew_cycles = skew_cycles_q;

  initial begin
    string name;
    skew_sel = SKEW_NONE;
    if ($value$plusargs("sync_skew=%s", name)) begin
      case (name)
        "op_tag": begin
          skew_sel = SKEW_OP_TAG;
          force dut.u_dbg.u_core.u_op_hs.tag_s = skew_op_q[SkewTagBit];
        end
        "op_start": begin
          skew_sel = SKEW_OP_START;
          force dut.u_dbg.u_core.u_op_hs.start_s = skew_op_q[SkewReqBit];
        end
        "apb_tag": begin
          skew_sel = SKEW_APB_TAG;
          force dut.u_trace.u_apb_hs.tag_s = skew_apb_q[SkewTagBit];
        end
        "apb_valid": begin
          skew_sel = SKEW_APB_VALID;
          force dut.u_trace.u_apb_hs.start_s = skew_apb_q[SkewReqBit];
        end
        default: $fatal(1, "od_tb_skew: unknown +sync_skew=%s", name);
      endcase
      $display("od_tb_skew: +sync_skew=%s armed", name);
    end
  end
