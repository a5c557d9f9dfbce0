// od_irq_ctrl_checker: checks the interrupt controller of the top level (od_dsp_top u_irq)
// cycle by cycle against the cycle model of doc/irq.rst (od_irq_model, the model of the unit
// test bench dv/unit/irq, reused unchanged). Every cycle it gives the model the controller's
// inputs as probed (the synchronized external inputs, the trap unit's level, threshold, mie bits,
// claim and complete, the BIU's bus-error pulse, the LSU's register request) and compares every
// output: the candidate (valid, and ID and priority when valid), irq_req_o, msip/mtip/meip,
// bus_err_o and the register response (valid, err, read data; TCMSTARVE included).
// It also checks the synchronizer: the synchronized input of cycle t is the pin of cycle t-2.
// In reset every output must be inactive. The first mismatch fails the test with the cycle,
// the field, both values and the inputs of the cycle. A request to the trace encoder's offsets
// (0x3300 .. 0x33FF and the RAM window 0x8000 .. 0x9FFF, doc/trace.rst, Integration) or to the
// instruction cache's block (0x3200 .. 0x32FF, doc/icache.rst, Register and CSR map) is not the
// controller's: the model does not see it, and the response of the next cycle (registers) or of
// the cycle after (RAM window) is not checked here (the trace checker, the reference model's
// access rules and the cache tests check those accesses).
class od_irq_ctrl_checker;

  virtual od_tb_if   vif;
  od_tb_cfg          cfg;
  od_test_status     st;
  od_irq_model       model;
  int unsigned       n_ext;
  int unsigned       nsrc;
  longint unsigned   cycle;
  bit [63:0]         pin_q1;
  bit [63:0]         pin_q2;
  od_irq_in_t        in;
  od_irq_out_t       exp;
  longint unsigned   n_checked;
  longint unsigned   n_reg;
  longint unsigned   n_claims;
  longint unsigned   n_completes;
  bit [2:0]          trace_skip;   // [0]: this cycle's response may be the trace encoder's
  longint unsigned   n_trace;

  function new(virtual od_tb_if v, od_tb_cfg c, od_test_status s);
    vif = v;
    cfg = c;
    st = s;
    n_ext = c.dut_cfg.irq_sources;
    nsrc = n_ext + 5;
    model = new(n_ext, c.dut_cfg.periph_bytes);
    cycle = 0;
    n_checked = 0;
    n_reg = 0;
    n_claims = 0;
    n_completes = 0;
    n_trace = 0;
    reset();
  endfunction

  function void reset();
    model.reset();
    trace_skip = '0;
    pin_q1 = '0;
    pin_q2 = '0;
  endfunction

  local function string inputs();
    return $sformatf({"level %0d thresh %0d mie s/t/e %0b%0b%0b claim %0b/%0d complete %0b/%0d ",
                      "req v%0b we%0b addr %08h be %04b wdata %08h berr %0b/%08h pins %016h"},
                     in.level, in.thresh, in.msie, in.mtie, in.meie, in.claim, in.claim_id,
                     in.complete, in.complete_id, in.req_valid, in.req_we, in.req_addr, in.req_be,
                     in.req_wdata, in.bus_err, in.bus_err_addr, in.irq);
  endfunction

  local function void mismatch(string field, longint unsigned e, longint unsigned a);
    st.fail("irq checker", $sformatf("cycle %0d: %s expected %0h, design %0h; inputs: %s", cycle,
                                     field, e, a, inputs()));
  endfunction

  // One cycle, sampled on the agents' strobe (the values the next clock edge captures)
  function void sample();
    bit [63:0] ext_mask;
    cycle++;
    ext_mask = (n_ext >= 64) ? '1 : ((64'd1 << n_ext) - 1);
    if (vif.irq_rst_n !== 1'b1) begin
      reset();
      if (vif.irq_cand_valid || vif.irq_req || vif.irq_rsp_valid) begin
        st.fail("irq checker", $sformatf("cycle %0d: candidate, request or response in reset",
                                         cycle));
      end
      return;
    end
    // synchronizer: two flops from the pin
    if ((vif.irq_sync & ext_mask) != (pin_q2 & ext_mask)) begin
      mismatch("synchronized inputs", 64'(pin_q2 & ext_mask), 64'(vif.irq_sync & ext_mask));
    end
    pin_q2 = pin_q1;
    pin_q1 = vif.irq & ext_mask;

    in.rst          = 1'b0;
    in.irq          = vif.irq & ext_mask;
    in.level        = 32'(vif.irq_level);
    in.thresh       = 32'(vif.irq_thresh);
    in.msie         = vif.irq_msie;
    in.mtie         = vif.irq_mtie;
    in.meie         = vif.irq_meie;
    in.claim        = vif.irq_claim;
    in.claim_id     = 32'(vif.irq_claim_id);
    in.complete     = vif.irq_complete;
    in.complete_id  = 32'(vif.irq_complete_id);
    in.bus_err      = vif.irq_berr_in;
    in.bus_err_addr = vif.irq_berr_addr;
    in.ecc_rdata    = vif.irq_ecc_rdata;
    in.ecc_ce       = vif.irq_ecc_ce;
    in.ecc_ue       = vif.irq_ecc_ue;
    in.req_valid    = vif.irq_reg_valid;
    in.req_we       = vif.irq_reg_we;
    in.req_addr     = vif.irq_reg_addr;
    in.req_be       = vif.irq_reg_be;
    in.req_wdata    = vif.irq_reg_wdata;
    // trace encoder's and instruction cache's offsets: not a controller access
    begin
      bit [15:0] off;
      bit        trc;
      bit        win;
      off = 16'(vif.irq_reg_addr);
      trc = (off >= 16'h3300 && off < 16'h3400) ||
            (cfg.dut_cfg.icache_bytes != 0 && off >= 16'h3200 && off < 16'h3300);
      win = off >= 16'h8000 && off < 16'hA000;
      trace_skip = trace_skip >> 1;
      if (in.req_valid && (trc || win)) begin
        in.req_valid = 1'b0;
        n_trace++;
      end
      if (vif.irq_reg_valid && trc) trace_skip[1] = 1'b1;
      if (vif.irq_reg_valid && win) trace_skip[2:1] = 2'b11;
    end

    exp = model.eval(in);
    n_checked++;
    if (vif.irq_cand_valid != exp.cand_valid) begin
      mismatch("cand_valid", 64'(exp.cand_valid), 64'(vif.irq_cand_valid));
    end else if (exp.cand_valid && (32'(vif.irq_cand_id) != exp.cand_id ||
                                    32'(vif.irq_cand_prio) != exp.cand_prio)) begin
      mismatch("candidate {id, prio}", 64'({exp.cand_id[7:0], exp.cand_prio[7:0]}),
               64'({1'b0, vif.irq_cand_id, 4'h0, vif.irq_cand_prio}));
    end
    if (vif.irq_req != exp.irq_req) mismatch("irq_req", 64'(exp.irq_req), 64'(vif.irq_req));
    if (vif.irq_msip != exp.msip) mismatch("msip", 64'(exp.msip), 64'(vif.irq_msip));
    if (vif.irq_mtip != exp.mtip) mismatch("mtip", 64'(exp.mtip), 64'(vif.irq_mtip));
    if (vif.irq_meip != exp.meip) mismatch("meip", 64'(exp.meip), 64'(vif.irq_meip));
    if (vif.irq_berr_out != exp.bus_err) begin
      mismatch("bus_err", 64'(exp.bus_err), 64'(vif.irq_berr_out));
    end
    if (trace_skip[0] && !exp.rsp_valid) begin
      // the trace encoder's response (checked elsewhere)
    end else if (vif.irq_rsp_valid != exp.rsp_valid) begin
      mismatch("rsp_valid", 64'(exp.rsp_valid), 64'(vif.irq_rsp_valid));
    end else if (exp.rsp_valid && (vif.irq_rsp_err != exp.rsp_err ||
                                   vif.irq_rsp_rdata != exp.rsp_rdata)) begin
      mismatch("response {err, rdata}", 64'({exp.rsp_err, exp.rsp_rdata}),
               64'({vif.irq_rsp_err, vif.irq_rsp_rdata}));
    end
    if (vif.irq_claim) n_claims++;
    if (vif.irq_complete) n_completes++;
    if (vif.irq_reg_valid) n_reg++;
    model.step(in);
  endfunction

  function string summary();
    return $sformatf({"%0d cycles checked against the controller model, %0d register ",
                      "accesses, %0d claims, %0d completes"}, n_checked, n_reg, n_claims,
                     n_completes);
  endfunction

endclass
