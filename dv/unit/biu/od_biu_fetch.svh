// od_biu_fetch: the fetch unit's side of the line-request interface. It presents a line request
// when it has room for the response (at most Cfg.axim_rd_outstanding outstanding, as the fetch
// unit counts them; perf_fetch drops that limit to measure the BIU alone), changes or drops a
// request that was not accepted (allowed by the interface), and checks every response in order:
// the slave saw the same line address, err is the slave's answer, and the data is the line's
// content (the instruction window is never written).
class od_biu_fetch;
  virtual od_biu_if vif;
  od_biu_cfg        cfg;
  od_biu_rng        rng;
  od_biu_status     st;
  od_biu_slave      slv;
  bit               valid;
  bit        [31:3] addr;
  bit        [31:3] exp_q   [$];  // accepted line addresses, oldest first
  int unsigned      accepted;
  int unsigned      answered;
  int unsigned      win_accepted;

  function new(virtual od_biu_if vif, od_biu_cfg cfg, od_biu_rng rng, od_biu_status st,
               od_biu_slave slv);
    this.vif = vif;
    this.cfg = cfg;
    this.rng = rng;
    this.st  = st;
    this.slv = slv;
    on_reset();
  endfunction

  function void on_reset();
    valid = 1'b0;
    exp_q.delete();
    accepted = 0;
    answered = 0;
  endfunction

  function bit [31:3] new_addr();
    bit [31:0] a;
    if (rng.chance(cfg.fetch_err_p)) begin
      a = (rng.below(2) != 0 ? SlvErrBase : DecErrBase) + (rng.below(ErrBytes) & ~32'd7);
    end else begin
      a = InstrBase + (rng.below(InstrBytes) & ~32'd7);
    end
    return a[31:3];
  endfunction

  function int unsigned outstanding();
    return accepted - answered;
  endfunction

  function void drive(bit gen);
    if (valid && rng.chance(cfg.fetch_change_p)) begin
      st.count("fetch_change");
      if (rng.below(2) != 0) valid = 1'b0;
      else addr = new_addr();
    end else if (!valid && gen && rng.chance(cfg.fetch_p) &&
                 (cfg.fetch_unbounded || outstanding() < RdMax)) begin
      valid = 1'b1;
      addr  = new_addr();
    end
    vif.line_req.valid = valid;
    vif.line_req.addr  = valid ? addr : 29'(rng.next());
  endfunction

  function void sample(bit measure);
    od_biu_slave::rd_t l;
    bit [63:0]         exp;
    if (vif.line_rsp.valid) begin
      if (exp_q.size() == 0 || slv.fetch_log.size() == 0) begin
        st.error("line response without an outstanding line request");
      end else begin
        l = slv.fetch_log.pop_front();
        if (l.addr[31:3] != exp_q[0]) begin
          st.error($sformatf("line %08h answered while the slave read %08h first",
                             {exp_q[0], 3'b000}, l.addr));
        end
        if (vif.line_rsp.err != (l.resp != 2'b00)) begin
          st.error($sformatf("line %08h err %0b, slave answered %0d", {exp_q[0], 3'b000},
                             vif.line_rsp.err, l.resp));
        end
        if (l.resp != 2'b00) begin
          st.count("fetch_err");
        end else begin
          for (int k = 0; k < 8; k++) exp[8*k+:8] = init_byte({exp_q[0], 3'(k)});
          if (vif.line_rsp.data != exp) begin
            st.error($sformatf("line %08h data %016h, expected %016h", {exp_q[0], 3'b000},
                               vif.line_rsp.data, exp));
          end
        end
        void'(exp_q.pop_front());
        answered++;
        st.count("fetch_rsp");
      end
    end
    if (valid && vif.line_req_ready) begin
      if (vif.ld_req.valid) st.error("line request accepted while a load waits for AR");
      exp_q.push_back(addr);
      accepted++;
      valid = 1'b0;
      if (measure) win_accepted++;
    end
  endfunction
endclass
