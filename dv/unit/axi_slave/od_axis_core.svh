// od_axis_core: core-class traffic on the arbiters: X and Y DTCM loads on the core ports and
// ITCM line fetches on the fetch port. A DTCM load is presented only in a cycle with core_gnt_o
// (the load-store unit's rule); a cycle in which the core wants a load and core_gnt_o is low is
// a lost core cycle, and the load waits. Loads and fetches read the top CoreWin bytes of each
// TCM, which the AXI master never writes; their data is checked against the reference memory
// one cycle after the grant.
class od_axis_core;
  localparam int unsigned CoreWin = 256;

  virtual od_axis_if vif;
  od_axis_cfg        cfg;
  od_axis_rng        rng;
  od_axis_model      model;
  od_axis_status     st;
  bit                enable;
  // Per DTCM (index 1 X, 2 Y): stream position, a load waiting, the read of last cycle
  int unsigned       pos[NumTcm];
  bit                want[NumTcm];
  bit                exp_v[NumTcm];
  int unsigned       exp_off[NumTcm];
  int unsigned       wanted[NumTcm];
  int unsigned       lost[NumTcm];
  int unsigned       granted[NumTcm];

  function new(virtual od_axis_if vif, od_axis_cfg cfg, od_axis_rng rng, od_axis_model model,
               od_axis_status st);
    this.vif   = vif;
    this.cfg   = cfg;
    this.rng   = rng;
    this.model = model;
    this.st    = st;
    clear();
  endfunction

  function void clear();
    for (int t = 0; t < NumTcm; t++) begin
      want[t]  = 1'b0;
      exp_v[t] = 1'b0;
    end
  endfunction

  function void clear_counts();
    for (int t = 0; t < NumTcm; t++) begin
      wanted[t]  = 0;
      lost[t]    = 0;
      granted[t] = 0;
    end
  endfunction

  // Offset of window word i of TCM t (consecutive words alternate banks)
  static function int unsigned win_off(int unsigned t, int unsigned i);
    return tcm_size(t) - CoreWin + (i * word_bytes(t)) % CoreWin;
  endfunction

  function od_axis_cfg::core_mode_e mode(int unsigned t);
    return (t == 1) ? cfg.x_mode : cfg.y_mode;
  endfunction

  // Before the rising edge: present this cycle's requests
  function void drive();
    dtcm_req_t r;
    for (int t = 1; t < NumTcm; t++) begin
      r = '0;
      if (enable && !want[t]) begin
        case (mode(t))
          od_axis_cfg::CoreAlt: begin
            want[t] = 1'b1;
            pos[t]++;
          end
          od_axis_cfg::CoreOne: begin
            want[t] = 1'b1;
            pos[t] += 2;
          end
          od_axis_cfg::CoreRand: begin
            want[t] = rng.chance(cfg.p_core);
            pos[t]  = rng.next();
          end
          default: want[t] = 1'b0;
        endcase
      end
      if (want[t]) begin
        wanted[t]++;
        if ((t == 1) ? vif.x_core_gnt : vif.y_core_gnt) begin
          r.valid = 1'b1;
          r.addr  = od_tcm_pkg::tcm_addr_t'(win_off(t, pos[t]));
          want[t] = 1'b0;
          granted[t]++;
        end else begin
          lost[t]++;
        end
      end
      if (t == 1) vif.x_core_req = r;
      else vif.y_core_req = r;
    end
    // ITCM fetch: presented or not each cycle, granted by registered state only
    vif.fetch_req = '0;
    if (enable && rng.chance(cfg.p_fetch)) begin
      pos[0]++;
      vif.fetch_req.req  = 1'b1;
      vif.fetch_req.addr = od_pkg::line_addr_t'((tcm_base(0) + win_off(0, pos[0])) >> 3);
    end
  endfunction

  // After the inputs settle: check last cycle's read data, note this cycle's grants
  function void sample();
    bit [63:0] d;
    string     m;
    for (int t = 0; t < NumTcm; t++) begin
      if (exp_v[t]) begin
        d = (t == 0) ? vif.fetch_rsp.rdata : (t == 1) ? 64'(vif.x_core_rsp.rdata) :
            64'(vif.y_core_rsp.rdata);
        if (t != 0 && !((t == 1) ? vif.x_core_rsp.rvalid : vif.y_core_rsp.rvalid)) begin
          st.error($sformatf("core load of TCM %0d without rvalid", t));
        end
        m = model.check_word(t, exp_off[t], d, word_bytes(t));
        if (m != "") st.error({"core read: ", m});
      end
    end
    exp_v[0]   = vif.fetch_req.req && vif.fetch_rsp.gnt;
    exp_off[0] = 32'({vif.fetch_req.addr, 3'b000}) - tcm_base(0);
    exp_v[1]   = vif.x_core_req.valid;
    exp_off[1] = 32'(vif.x_core_req.addr);
    exp_v[2]   = vif.y_core_req.valid;
    exp_off[2] = 32'(vif.y_core_req.addr);
  endfunction
endclass
