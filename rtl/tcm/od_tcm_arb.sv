// od_tcm_arb: bank arbiter of one TCM (two banks) with the starvation counters of the AXI slave
// and debug requesters and the forced slot.
// Function: each bank is arbitrated independently every cycle: core port and fetch (core-class
// reads) first; a busy bank (held merged word) grants nothing else, except a forced read; then
// the forced candidate in a forced cycle, the drain when the store buffer is full, a starving
// candidate, the drain, the slave, debug. The candidates of a bank are its slave port and the
// debug port; a contest of both alternates. A slave or debug request refused for limit cycles
// raises starve_o; the OR of all arbiters' starve_o (force_i) sets force_q for the next cycle, at
// least limit + 1 cycles after the previous forced cycle; a forced cycle refuses core_gnt_o and
// the fetch grant, so the core loses at most one cycle in limit + 1. A partial write of another
// requester is not granted at a bank whose candidate is near its limit or lost a forced cycle.
// Handshakes: requests with valid, grants combinational in the same cycle; core_gnt_o and the
// fetch grant depend on registered state only. Drain, slave and debug hold their request until
// granted.
// Latency: read data on the requester's response (rvalid) in the cycle after the grant.
// A DTCM arbiter does not read its fetch port, and only the ITCM reads the upper line-address
// bits of the fetch request: the waiver covers the port list.
/* verilator lint_off UNUSEDSIGNAL */
module od_tcm_arb
  import od_pkg::*;
  import od_tcm_pkg::*;
#(
    parameter  od_pkg::od_cfg_t     Cfg   = od_pkg::OD_CFG_NPU_CONTROL,
    parameter  od_tcm_pkg::od_tcm_e Tcm   = od_tcm_pkg::TCM_XDTCM,
    parameter  type                 req_t = od_tcm_pkg::od_dtcm_req_t,
    parameter  type                 rsp_t = od_tcm_pkg::od_dtcm_rsp_t,
    localparam int unsigned         NB    = od_tcm_pkg::TCM_NUM_BANKS
) (
    // Clock and reset
    input  logic                        clk_i,           // clock
    input  logic                        rst_ni,          // asynchronous reset, active low
    // Core port: LSU E1 loads (DTCM) or the data-side ITCM load (ITCM); reads only
    input  req_t                        core_req_i,      // core read
    output logic                        core_gnt_o,      // accepted (registered state only)
    output rsp_t                        core_rsp_o,      // read data, cycle after the grant
    // Fetch port (ITCM only; tied off on a DTCM)
    input  od_itcm_fetch_req_t          fetch_req_i,     // line request in F1
    output od_itcm_fetch_rsp_t          fetch_rsp_o,     // gnt (registered), rdata in F2
    // Store-buffer drain port (writes)
    input  req_t                        drain_req_i,     // store-buffer head
    input  logic                        drain_first_i,   // store buffer full: drain first
    output logic                        drain_gnt_o,     // drain accepted
    // AXI-slave ports, one per bank
    input  req_t               [NB-1:0] slv_req_i,       // request of bank b
    output logic               [NB-1:0] slv_gnt_o,       // accepted
    output rsp_t               [NB-1:0] slv_rsp_o,       // read data
    // Debug port
    input  req_t                        dbg_req_i,       // debug request
    output logic                        dbg_gnt_o,       // accepted
    output rsp_t                        dbg_rsp_o,       // read data
    // Bank controllers
    output req_t               [NB-1:0] bank_req_o,      // selected request per bank
    input  logic               [NB-1:0] bank_busy_i,     // partial write pending (registered)
    input  rsp_t               [NB-1:0] bank_rsp_i,      // bank read data
    // Forced slave slot
    output logic                        starve_o,        // a slave request reached its limit
    input  logic                        force_i,         // OR of starve_o of all arbiters
    output logic                        force_o,         // this cycle is a forced slot
    // Starvation limit
    input  od_tcm_limit_wr_t            limit_wr_i,      // write of the limit
    output starve_cnt_t                 limit_o,         // current limit
    // Events for the performance counters
    output logic                        evt_conflict_o,  // a request was refused
    output logic                        evt_stolen_o     // forced slot this cycle
);
  /* verilator lint_on UNUSEDSIGNAL */

  // -----------------------------------------------------------------------------------------------
  // Geometry and parameter checks
  // -----------------------------------------------------------------------------------------------
  localparam bit IsItcm = (Tcm == TCM_ITCM);
  localparam int unsigned DataW = tcm_data_w(Tcm);
  localparam int unsigned BeW = DataW / 8;
  localparam int unsigned BankBit = tcm_bank_bit(Tcm);
  localparam int unsigned Bytes = tcm_bytes(Cfg, Tcm);
  localparam int unsigned ReqW = 2 + TCM_AW + BeW + DataW;
  localparam int unsigned RspW = 1 + DataW;
  localparam int unsigned ReqBits = $bits(req_t);
  localparam int unsigned RspBits = $bits(rsp_t);

  if (NB != 2) begin : g_check_nb
    $error("od_tcm_arb: two banks per TCM");
  end
  if (!od_pkg::is_pow2(Bytes) || (Bytes > (1 << TCM_AW))) begin : g_check_size
    $error("od_tcm_arb: TCM size must be a power of two within the offset field");
  end
  if (ReqBits != ReqW) begin : g_check_req
    $error("od_tcm_arb: req_t does not match the bank word width");
  end
  if (RspBits != RspW) begin : g_check_rsp
    $error("od_tcm_arb: rsp_t does not match the bank word width");
  end
  if (IsItcm && (DataW != od_pkg::FETCH_W)) begin : g_check_fetch
    $error("od_tcm_arb: ITCM bank word must be one fetch line");
  end

  // Requesters of a bank, as one-hot select positions
  localparam int unsigned P_CORE = 0;
  localparam int unsigned P_FETCH = 1;
  localparam int unsigned P_DRAIN = 2;
  localparam int unsigned P_SLV = 3;
  localparam int unsigned P_DBG = 4;
  localparam int unsigned NumPorts = 5;

  typedef logic [NumPorts-1:0] port_sel_t;

  // -----------------------------------------------------------------------------------------------
  // Registered state
  // -----------------------------------------------------------------------------------------------
  logic                 force_q;  // this cycle is a forced slave slot
  logic                 force_d;
  starve_cnt_t          gap_q;  // cycles since the last forced cycle (saturating)
  starve_cnt_t          gap_d;
  starve_cnt_t          limit_q;  // starvation limit; 0 disables forcing
  starve_cnt_t          limit_d;
  starve_cnt_t [NB-1:0] wait_q;  // cycles the slave request of each bank has waited
  starve_cnt_t [NB-1:0] wait_d;
  starve_cnt_t          dwait_q;  // cycles the debug request has waited
  starve_cnt_t          dwait_d;
  logic        [NB-1:0] slost_q;  // the slave request of the bank was refused in a forced cycle
  logic        [NB-1:0] slost_d;
  logic                 dlost_q;  // the debug request was refused in a forced cycle
  logic                 dlost_d;
  logic        [NB-1:0] gprio_q;  // debug wins the next contest with the slave at the bank
  logic        [NB-1:0] gprio_d;
  port_sel_t   [NB-1:0] rd_sel_q;  // port whose read each bank did last cycle
  port_sel_t   [NB-1:0] rd_sel_d;

  // -----------------------------------------------------------------------------------------------
  // Fetch request as a TCM read (ITCM); on a DTCM the fetch port is unused
  // -----------------------------------------------------------------------------------------------
  // A loop-buffer hit arbitrates exactly like a read (the bank stays with fetch, so the drain and
  // the slave see the same cycles whatever the buffer holds) and only the bank's read is
  // suppressed: fetch_bank_req is the request the bank sees.
  req_t                 fetch_req;
  req_t                 fetch_bank_req;
  logic                 fetch_gnt;

  always_comb begin
    fetch_req            = '0;
    fetch_req.valid      = IsItcm & fetch_req_i.req;
    fetch_req.addr       = tcm_addr_t'({fetch_req_i.addr, 3'b000}) & tcm_addr_t'(Bytes - 1);
    fetch_bank_req       = fetch_req;
    fetch_bank_req.valid = fetch_req.valid & ~fetch_req_i.lb_hit;
  end

  // -----------------------------------------------------------------------------------------------
  // Core-class grants: registered state only
  // -----------------------------------------------------------------------------------------------
  logic drain_urgent;  // full store buffer with a drain request at this TCM

  assign drain_urgent = drain_first_i & drain_req_i.valid;
  assign core_gnt_o   = ~force_q & ~drain_urgent;
  assign fetch_gnt    = IsItcm & ~force_q & ~drain_urgent & ~core_req_i.valid;

  // -----------------------------------------------------------------------------------------------
  // Per-bank requests
  // -----------------------------------------------------------------------------------------------
  function automatic logic on_bank(tcm_addr_t a, logic b);
    return a[BankBit] == b;
  endfunction

  logic [NB-1:0] c_req;  // core read to the bank, accepted
  logic [NB-1:0] f_req;  // fetch read to the bank, accepted
  logic [NB-1:0] d_req;  // drain to the bank
  logic [NB-1:0] s_req;  // slave request of the bank
  logic [NB-1:0] g_req;  // debug to the bank
  logic [NB-1:0] s_near;  // slave of the bank near its limit (or it lost a forced cycle)
  logic [NB-1:0] g_near;  // debug, at its bank, near its limit (or it lost a forced cycle)
  logic [NB-1:0] s_starv;  // slave of the bank has waited its limit
  logic [NB-1:0] g_starv;  // debug, at its bank, has waited its limit
  logic          lim_on;  // forcing enabled (limit not 0)
  logic          d_part;  // the drain's write is partial (read-modify-write)
  logic          g_part;  // the debug request is a partial write
  logic [NB-1:0] s_part;  // the slave request of the bank is a partial write

  function automatic logic is_part(logic we, logic [BeW-1:0] be);
    return we & (be != '1);
  endfunction

  assign lim_on = (limit_q != '0);
  assign d_part = is_part(drain_req_i.we, drain_req_i.be);
  assign g_part = is_part(dbg_req_i.we, dbg_req_i.be);

  always_comb begin
    for (int unsigned b = 0; b < NB; b++) begin
      c_req[b]   = core_req_i.valid & core_gnt_o & on_bank(core_req_i.addr, 1'(b));
      f_req[b]   = fetch_req.valid & fetch_gnt & on_bank(fetch_req.addr, 1'(b));
      d_req[b]   = drain_req_i.valid & on_bank(drain_req_i.addr, 1'(b));
      s_req[b]   = slv_req_i[b].valid;
      g_req[b]   = dbg_req_i.valid & on_bank(dbg_req_i.addr, 1'(b));
      s_part[b]  = is_part(slv_req_i[b].we, slv_req_i[b].be);
      s_near[b]  = s_req[b] & lim_on & (({1'b0, wait_q[b]} + 9'd1 >= {1'b0, limit_q}) | slost_q[b]);
      g_near[b]  = g_req[b] & lim_on & (({1'b0, dwait_q} + 9'd1 >= {1'b0, limit_q}) | dlost_q);
      s_starv[b] = s_req[b] & lim_on & (wait_q[b] >= limit_q);
      g_starv[b] = g_req[b] & lim_on & (dwait_q >= limit_q);
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Selection per bank. The non-core choice depends on early or registered inputs only; the core
  // request (late, from the AGU) enters last, through one priority level.
  // -----------------------------------------------------------------------------------------------
  // The forced slot gives each bank one cycle for its candidates (slave port, debug). A partial
  // write takes two bank cycles (read, then the merged write in a cycle without a read), so
  // a bank the core reads in every cycle finishes a held merged word only in a forced cycle: the
  // forced cycle writes it unless every candidate is a read (reads are served while busy). To
  // keep that case rare, a partial write of another requester is not started at a bank whose
  // candidate is near its limit or lost a forced cycle (so such a bank is idle at the next
  // forced cycle), and a contest of slave and debug alternates (gprio_q).
  logic      [NB-1:0] d_ok;  // drain may be granted at the bank
  logic      [NB-1:0] s_ok;  // slave may be granted (outside a forced or starving choice)
  logic      [NB-1:0] g_ok;  // debug may be granted
  logic      [NB-1:0] s_elig;  // slave may take the forced cycle (bank idle or a read)
  logic      [NB-1:0] g_elig;  // debug may take the forced cycle
  logic      [NB-1:0] all_rd;  // every candidate of a busy bank is a read
  logic      [NB-1:0] fw_s;  // forced winner: slave
  logic      [NB-1:0] fw_g;  // forced winner: debug
  logic      [NB-1:0] sw_s;  // starving winner: slave
  logic      [NB-1:0] sw_g;  // starving winner: debug
  port_sel_t [NB-1:0] other_sel;  // choice among drain, slave and debug
  port_sel_t [NB-1:0] sel;  // final choice

  always_comb begin
    for (int unsigned b = 0; b < NB; b++) begin
      d_ok[b]   = d_req[b] & ~(d_part & (s_near[b] | g_near[b]));
      s_ok[b]   = s_req[b] & ~(s_part[b] & g_near[b]);
      g_ok[b]   = g_req[b] & ~(g_part & s_near[b]);
      all_rd[b] = ~(s_req[b] & slv_req_i[b].we) & ~(g_req[b] & dbg_req_i.we);
      s_elig[b] = s_req[b] & (~bank_busy_i[b] | all_rd[b]);
      g_elig[b] = g_req[b] & (~bank_busy_i[b] | all_rd[b]);
      fw_s[b]   = s_elig[b] & ~(g_elig[b] & gprio_q[b]);
      fw_g[b]   = g_elig[b] & ~fw_s[b];
      sw_s[b]   = s_starv[b] & ~(g_starv[b] & gprio_q[b]);
      sw_g[b]   = g_starv[b] & ~sw_s[b];
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < NB; b++) begin
      other_sel[b] = '0;
      if (force_q && fw_s[b]) begin
        other_sel[b][P_SLV] = 1'b1;
      end else if (force_q && fw_g[b]) begin
        other_sel[b][P_DBG] = 1'b1;
      end else if (bank_busy_i[b]) begin
        other_sel[b] = '0;
      end else if (drain_first_i && d_ok[b]) begin
        other_sel[b][P_DRAIN] = 1'b1;
      end else if (sw_s[b]) begin
        other_sel[b][P_SLV] = 1'b1;
      end else if (sw_g[b]) begin
        other_sel[b][P_DBG] = 1'b1;
      end else if (d_ok[b]) begin
        other_sel[b][P_DRAIN] = 1'b1;
      end else if (s_ok[b]) begin
        other_sel[b][P_SLV] = 1'b1;
      end else if (g_ok[b]) begin
        other_sel[b][P_DBG] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < NB; b++) begin
      sel[b] = other_sel[b];
      if (c_req[b]) begin
        sel[b]         = '0;
        sel[b][P_CORE] = 1'b1;
      end else if (f_req[b]) begin
        sel[b]          = '0;
        sel[b][P_FETCH] = 1'b1;
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Bank requests and grants
  // -----------------------------------------------------------------------------------------------
  // The non-core request is an AND-OR multiplexer on the early one-hot choice; the core and fetch
  // requests are added last through 2:1 multiplexers, so the late core request (AGU address)
  // passes one multiplexer level to the RAM.
  req_t [NB-1:0] other_req;

  always_comb begin
    for (int unsigned b = 0; b < NB; b++) begin
      other_req[b] = req_t'(({ReqW{other_sel[b][P_DRAIN]}} & ReqW'(drain_req_i)) |
                            ({ReqW{other_sel[b][P_SLV]}} & ReqW'(slv_req_i[b])) |
                            ({ReqW{other_sel[b][P_DBG]}} & ReqW'(dbg_req_i)));
      if (c_req[b]) begin
        bank_req_o[b] = core_req_i;
      end else if (f_req[b]) begin
        bank_req_o[b] = fetch_bank_req;
      end else begin
        bank_req_o[b] = other_req[b];
      end
    end
  end

  always_comb begin
    drain_gnt_o = 1'b0;
    dbg_gnt_o   = 1'b0;
    for (int unsigned b = 0; b < NB; b++) begin
      drain_gnt_o  = drain_gnt_o | sel[b][P_DRAIN];
      dbg_gnt_o    = dbg_gnt_o | sel[b][P_DBG];
      slv_gnt_o[b] = sel[b][P_SLV];
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Read responses: the port that read a bank last cycle receives its data
  // -----------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned b = 0; b < NB; b++) begin
      rd_sel_d[b] = '0;
      if (!bank_req_o[b].we) begin
        rd_sel_d[b] = sel[b];
      end
    end
  end

  always_comb begin
    core_rsp_o = '0;
    dbg_rsp_o  = '0;
    for (int unsigned b = 0; b < NB; b++) begin
      slv_rsp_o[b]        = '0;
      slv_rsp_o[b].rvalid = rd_sel_q[b][P_SLV];
      slv_rsp_o[b].rdata  = bank_rsp_i[b].rdata;
      if (rd_sel_q[b][P_CORE]) begin
        core_rsp_o.rvalid = 1'b1;
        core_rsp_o.rdata  = bank_rsp_i[b].rdata;
      end
      if (rd_sel_q[b][P_DBG]) begin
        dbg_rsp_o.rvalid = 1'b1;
        dbg_rsp_o.rdata  = bank_rsp_i[b].rdata;
      end
    end
  end

  if (IsItcm) begin : g_fetch_rsp
    always_comb begin
      fetch_rsp_o       = '0;
      fetch_rsp_o.gnt   = fetch_gnt;
      fetch_rsp_o.rdata = rd_sel_q[1][P_FETCH] ? bank_rsp_i[1].rdata : bank_rsp_i[0].rdata;
    end
  end else begin : g_no_fetch
    assign fetch_rsp_o = '0;
  end

  // -----------------------------------------------------------------------------------------------
  // Starvation counters and the forced slot
  // -----------------------------------------------------------------------------------------------
  logic [NB-1:0] starve_bank;  // slave of the bank refused in at least its limit-th cycle
  logic          starve_dbg;  // debug refused in at least its limit-th cycle
  logic          dbg_req;  // debug request present
  logic          dbg_sel;  // debug granted at its bank

  assign dbg_req = dbg_req_i.valid;
  assign dbg_sel = dbg_gnt_o;

  always_comb begin
    for (int unsigned b = 0; b < NB; b++) begin
      if (!s_req[b] || sel[b][P_SLV]) begin
        wait_d[b] = '0;
      end else if (wait_q[b] >= limit_q) begin
        wait_d[b] = limit_q;
      end else begin
        wait_d[b] = wait_q[b] + starve_cnt_t'(1);
      end
      starve_bank[b] = lim_on & s_req[b] & ~sel[b][P_SLV] &
                       ({1'b0, wait_q[b]} + 9'd1 >= {1'b0, limit_q});
      // Refused in a forced cycle: near from now on, until granted
      slost_d[b] = s_req[b] & ~sel[b][P_SLV] & (slost_q[b] | force_q);
      // A contest decided at the bank hands the next one to the other requester
      if (s_req[b] && g_req[b] && sel[b][P_SLV]) begin
        gprio_d[b] = 1'b1;
      end else if (s_req[b] && g_req[b] && sel[b][P_DBG]) begin
        gprio_d[b] = 1'b0;
      end else begin
        gprio_d[b] = gprio_q[b];
      end
    end
  end

  always_comb begin
    if (!dbg_req || dbg_sel) begin
      dwait_d = '0;
    end else if (dwait_q >= limit_q) begin
      dwait_d = limit_q;
    end else begin
      dwait_d = dwait_q + starve_cnt_t'(1);
    end
  end

  assign starve_dbg = lim_on & dbg_req & ~dbg_sel & ({1'b0, dwait_q} + 9'd1 >= {1'b0, limit_q});
  assign dlost_d = dbg_req & ~dbg_sel & (dlost_q | force_q);
  assign starve_o = (|starve_bank) | starve_dbg;

  // Forced cycles are at least limit + 1 cycles apart: gap_q counts the cycles since the last.
  assign force_d = force_i & ~force_q & (limit_q != '0) & ({1'b0, gap_q} + 9'd1 >= {1'b0, limit_q});
  assign gap_d = force_q ? '0 : ((gap_q == '1) ? gap_q : gap_q + starve_cnt_t'(1));
  assign limit_d = limit_wr_i.we ? limit_wr_i.limit : limit_q;

  assign force_o = force_q;
  assign limit_o = limit_q;
  assign evt_stolen_o = force_q;

  // -----------------------------------------------------------------------------------------------
  // Bank-conflict event: a presented request was refused
  // -----------------------------------------------------------------------------------------------
  logic slv_refused;

  always_comb begin
    slv_refused = 1'b0;
    for (int unsigned b = 0; b < NB; b++) begin
      slv_refused = slv_refused | (s_req[b] & ~sel[b][P_SLV]);
    end
  end

  assign evt_conflict_o = (core_req_i.valid & ~core_gnt_o) | (fetch_req.valid & ~fetch_gnt) |
                          (drain_req_i.valid & ~drain_gnt_o) | slv_refused |
                          (dbg_req_i.valid & ~dbg_gnt_o);

  // -----------------------------------------------------------------------------------------------
  // Registers
  // -----------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      force_q  <= 1'b0;
      gap_q    <= '1;
      limit_q  <= STARVE_LIMIT_RST;
      wait_q   <= '0;
      rd_sel_q <= '0;
      dwait_q  <= '0;
      slost_q  <= '0;
      dlost_q  <= 1'b0;
      gprio_q  <= '0;
    end else begin
      force_q  <= force_d;
      gap_q    <= gap_d;
      limit_q  <= limit_d;
      wait_q   <= wait_d;
      rd_sel_q <= rd_sel_d;
      dwait_q  <= dwait_d;
      slost_q  <= slost_d;
      dlost_q  <= dlost_d;
      gprio_q  <= gprio_d;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  for (genvar b = 0; b < NB; b++) begin : g_sva_bank
    // At most one requester per bank.
    a_sel_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(sel[b]))
    else $error("od_tcm_arb: more than one grant at bank %0d", b);

    // A busy bank serves reads only: core-class reads, and candidate reads in a forced cycle.
    a_busy_reads_only :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      bank_busy_i[b] |-> !sel[b][P_DRAIN] &&
          (force_q || !(sel[b][P_SLV] || sel[b][P_DBG])) && !bank_req_o[b].we
    )
    else $error("od_tcm_arb: write or non-forced non-core grant at busy bank %0d", b);

    // In a forced cycle an idle bank with a candidate serves a candidate.
    a_force_serves :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      force_q && !bank_busy_i[b] && (s_req[b] || g_req[b]) |-> sel[b][P_SLV] || sel[b][P_DBG]
    )
    else $error("od_tcm_arb: forced cycle without a candidate grant at idle bank %0d", b);

    // No partial write of another requester starts while a candidate is near its limit.
    a_near_no_part :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      sel[b][P_DRAIN] && d_part |-> !s_near[b] && !g_near[b]
    )
    else $error("od_tcm_arb: drain partial write while a candidate of bank %0d is near", b);

    // A slave port addresses its own bank.
    a_slv_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni) slv_req_i[b].valid |-> on_bank(
        slv_req_i[b].addr, 1'(b)
    ))
    else $error("od_tcm_arb: slave request of port %0d for the other bank", b);

    // A slave request stays until granted.
    a_slv_stable :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      slv_req_i[b].valid && !slv_gnt_o[b] |=> slv_req_i[b].valid && $stable(
        slv_req_i[b]
    ))
    else $error("od_tcm_arb: slave request of bank %0d changed before its grant", b);

    a_slv_range :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      slv_req_i[b].valid |-> (32'(slv_req_i[b].addr) < Bytes)
    )
    else $error("od_tcm_arb: slave offset beyond the TCM size");
  end

  // The core port reads only.
  a_core_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) core_req_i.valid |-> !core_req_i.we)
  else $error("od_tcm_arb: core port write");

  a_core_range :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    core_req_i.valid |-> (32'(core_req_i.addr) < Bytes)
  )
  else $error("od_tcm_arb: core offset beyond the TCM size");

  // On a DTCM the core request is never refused: the LSU holds its load itself.
  if (!IsItcm) begin : g_sva_dtcm
    a_core_no_refuse :
    assert property (@(posedge clk_i) disable iff (!rst_ni) core_req_i.valid |-> core_gnt_o)
    else $error("od_tcm_arb: DTCM core request in a refused cycle");

    a_no_fetch :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !fetch_req_i.req)
    else $error("od_tcm_arb: fetch request to a DTCM");
  end

  // Drain and debug requests stay until granted.
  a_drain_stable :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    drain_req_i.valid && !drain_gnt_o |=> drain_req_i.valid && $stable(
      drain_req_i
  ))
  else $error("od_tcm_arb: drain request changed before its grant");

  a_drain_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_req_i.valid |-> drain_req_i.we)
  else $error("od_tcm_arb: drain read");

  a_dbg_stable :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    dbg_req_i.valid && !dbg_gnt_o |=> dbg_req_i.valid && $stable(
      dbg_req_i
  ))
  else $error("od_tcm_arb: debug request changed before its grant");

  // Forced cycles are never adjacent, and a forced cycle refuses the core.
  a_force_gap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) force_q |=> !force_q)
  else $error("od_tcm_arb: adjacent forced cycles");

  a_force_core :
  assert property (@(posedge clk_i) disable iff (!rst_ni) force_q |-> !core_gnt_o && !fetch_gnt)
  else $error("od_tcm_arb: core-class grant in a forced cycle");
`endif

endmodule
