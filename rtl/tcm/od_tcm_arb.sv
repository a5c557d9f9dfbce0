// od_tcm_arb: bank arbiter of one TCM (two banks), starvation counters and forced slots.
// Function: each bank is arbitrated independently every cycle: core port and fetch (core-class
// reads) first; in a forced cycle the older candidate (slave port or debug), unless the bank's
// write-back buffer is full and it is a partial write (then a word is written back); a busy
// bank grants nothing else; then the drain when the store buffer is full, a starving candidate,
// the drain, the slave, debug. A candidate's need counts the forced bank cycles it waits for;
// when wait plus need reaches the limit it raises starve_o, and the OR of all arbiters'
// starve_o (force_i) forces the next cycle, which refuses core_gnt_o and the fetch grant: every
// candidate is granted within limit + 1 cycles (debug: limit >= 5). Partial writes of others
// and scrubs (scrub_hold_o) are held back while they could make a candidate late. A loop-buffer
// hit is a fetch read for every decision; bank_lb_hit_o only turns off the bank's RAM read.
// Handshakes: requests with valid, grants combinational in the same cycle; core_gnt_o and the
// fetch grant depend on registered state only; the debug request is arbitrated from a register,
// so its grant comes at the earliest in the cycle after its presentation. A DTCM core port
// carries one read per bank, the ITCM's one. Drain, slave and debug hold requests until granted.
// Latency: read data (rvalid) in the cycle after the grant; err of a bank (ECC) goes to the port
// that read it, or whose partial write it merged, in that cycle. hold_i refuses every request.
// A DTCM arbiter does not read its fetch port, and only the ITCM reads the upper line-address
// bits of the fetch request: the waiver covers the port list.
/* verilator lint_off UNUSEDSIGNAL */
module od_tcm_arb
  import od_pkg::*;
  import od_tcm_pkg::*;
#(
    parameter  od_pkg::od_cfg_t     Cfg        = od_pkg::OD_CFG_NPU_CONTROL,
    parameter  od_tcm_pkg::od_tcm_e Tcm        = od_tcm_pkg::TCM_XDTCM,
    parameter  type                 req_t      = od_tcm_pkg::od_dtcm_req_t,
    parameter  type                 rsp_t      = od_tcm_pkg::od_dtcm_rsp_t,
    // Core port: req_t/rsp_t (one request, bank by address) or one per bank (DTCM core port)
    parameter  type                 core_req_t = req_t,
    parameter  type                 core_rsp_t = rsp_t,
    localparam int unsigned         NB         = od_tcm_pkg::TCM_NUM_BANKS
) (
    // Clock and reset
    input  logic                        clk_i,           // clock
    input  logic                        rst_ni,          // asynchronous reset, active low
    // Core port: LSU E1 loads (DTCM) or the data-side ITCM load (ITCM); reads only
    input  core_req_t                   core_req_i,      // core read(s)
    output logic                        core_gnt_o,      // accepted (registered state only)
    output core_rsp_t                   core_rsp_o,      // read data, cycle after the grant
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
    output od_tcm_src_e        [NB-1:0] bank_src_o,      // its requester (ECC record)
    output logic               [NB-1:0] bank_lb_hit_o,   // it is a loop-buffer hit: no RAM read
    input  logic               [NB-1:0] bank_busy_i,     // merged word not yet written (registered)
    input  rsp_t               [NB-1:0] bank_rsp_i,      // bank read data and ECC err
    output logic               [NB-1:0] scrub_hold_o,    // a candidate is near: no scrub
    input  logic                        hold_i,          // initialization: grant nothing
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
  localparam int unsigned NCw = DataW / ECC_DATA_W;  // ECC code words per bank word
  localparam int unsigned RspW = 1 + DataW + NCw;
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
  // Core requests: one, decoded by its bank bit, or one per bank
  localparam int unsigned CoreN = $bits(core_req_t) / ReqW;

  if (((CoreN != 1) && (CoreN != NB)) || ($bits(
          core_req_t
      ) != CoreN * ReqW) || ($bits(
          core_rsp_t
      ) != CoreN * RspW)) begin : g_check_core
    $error("od_tcm_arb: core_req_t/core_rsp_t must hold one request/response or one per bank");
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

  // Bank cycles a candidate may need from forced slots: the write of a held merged word, the
  // older candidate's grant and the write of its merged word, its own grant
  localparam int unsigned NeedMax = 4;
  localparam int unsigned NeedW = 3;
  localparam int unsigned SumW = $bits(starve_cnt_t) + 1;

  if ((1 << NeedW) <= NeedMax) begin : g_check_need
    $error("od_tcm_arb: need field too narrow");
  end

  typedef logic [NeedW-1:0] need_t;
  typedef logic [SumW-1:0] sum_t;

  // -----------------------------------------------------------------------------------------------
  // Registered state
  // -----------------------------------------------------------------------------------------------
  logic                 force_q;  // this cycle is a forced slave slot
  logic                 force_d;
  starve_cnt_t          limit_q;  // starvation limit; 0 disables forcing
  starve_cnt_t          limit_d;
  starve_cnt_t [NB-1:0] wait_q;  // cycles the slave request of each bank has waited
  starve_cnt_t [NB-1:0] wait_d;
  starve_cnt_t          dwait_q;  // cycles the debug request has waited in the arbitration
  starve_cnt_t          dwait_d;
  logic        [NB-1:0] gprio_q;  // debug goes first at the bank when both waited equally
  // The bank may hold two merged words (its write-back buffer is full): a partial write was
  // granted while it was busy, and it has had no cycle without a request since (in such a cycle
  // the bank writes one word, leaving at most one)
  logic        [NB-1:0] fill_q;
  logic        [NB-1:0] fill_d;
  logic        [NB-1:0] gprio_d;
  port_sel_t   [NB-1:0] rd_sel_q;  // port whose read each bank did last cycle
  port_sel_t   [NB-1:0] rd_sel_d;
  port_sel_t   [NB-1:0] pw_sel_q;  // port whose partial write each bank took last cycle
  port_sel_t   [NB-1:0] pw_sel_d;

  // -----------------------------------------------------------------------------------------------
  // Debug request register: the arbitration takes the debug request from here
  // -----------------------------------------------------------------------------------------------
  // The debug requester holds its request until granted, so from the cycle after its
  // presentation to its grant the register holds a copy of the port; dbg_req_i reaches only
  // this register, so no path runs from it to an output. A granted request is not taken again:
  // the next one is loaded in the cycle after the grant.
  // hold_i keeps the register empty, so a request that waits through an initialization enters
  // the arbitration in the cycle after it, as one presented then.
  // The presentation cycle counts as a waited cycle of the request (g_wait below); for the order
  // against the slave request the debug request counts from its first cycle in the arbitration.
  // The valid bit of dbg_data_q is not read (dbg_valid_q is the reset one): waiver
  /* verilator lint_off UNUSEDSIGNAL */
  req_t                 dbg_data_q;  // the request's fields
  /* verilator lint_on UNUSEDSIGNAL */
  logic                 dbg_valid_q;  // a debug request is in the arbitration
  logic                 dbg_valid_d;
  logic                 dbg_load;  // a new debug request is presented
  req_t                 dbg_arb;  // the debug request in the arbitration

  assign dbg_load    = dbg_req_i.valid & ~dbg_valid_q;
  assign dbg_valid_d = ~hold_i & (dbg_valid_q ? ~dbg_gnt_o : dbg_req_i.valid);

  always_comb begin
    dbg_arb       = dbg_data_q;
    dbg_arb.valid = dbg_valid_q;
  end

  // -----------------------------------------------------------------------------------------------
  // Fetch request as a TCM read (ITCM); on a DTCM the fetch port is unused
  // -----------------------------------------------------------------------------------------------
  // A loop-buffer hit is a read for the arbiter and for the bank: the bank is given the request
  // as for a miss, so its merges, write-backs and scrubs and the drain, slave and debug grants
  // take the same cycles whatever the buffer holds. bank_lb_hit_o only turns off the bank's RAM
  // read (the macro's chip enable). A pair holds the other bank too, for the second line
  // (addr2 = addr + 1 lies in the other bank), under the same grant.
  req_t fetch_req;
  req_t fetch_req2;  // second line of a pair
  logic fetch_gnt;
  // bank of the first line of the last granted fetch (read by the ITCM response only)
  /* verilator lint_off UNUSEDSIGNAL */
  logic fetch_bank_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    fetch_req        = '0;
    fetch_req.valid  = IsItcm & fetch_req_i.req;
    fetch_req.addr   = tcm_addr_t'({fetch_req_i.addr, 3'b000}) & tcm_addr_t'(Bytes - 1);
    fetch_req2       = '0;
    fetch_req2.valid = IsItcm & fetch_req_i.req & fetch_req_i.pair;
    fetch_req2.addr  = tcm_addr_t'({fetch_req_i.addr2, 3'b000}) & tcm_addr_t'(Bytes - 1);
  end

  // -----------------------------------------------------------------------------------------------
  // Core requests per bank: one request goes to the bank its address selects; a DTCM core port
  // holds one request per bank, and both banks may be read in the same cycle
  // -----------------------------------------------------------------------------------------------
  req_t [CoreN-1:0] core_vec;  // the core port as requests
  rsp_t [CoreN-1:0] core_rsp_vec;
  req_t [   NB-1:0] core_bank;  // the core request of each bank
  logic [   NB-1:0] core_valid;  // ... present
  logic             core_any;  // a core request is present

  assign core_vec   = core_req_i;
  assign core_rsp_o = core_rsp_vec;

  if (CoreN == 1) begin : g_core_one
    always_comb begin
      for (int unsigned b = 0; b < NB; b++) begin
        core_bank[b]  = core_vec[0];
        core_valid[b] = core_vec[0].valid & on_bank(core_vec[0].addr, 1'(b));
      end
    end
    assign core_any = core_vec[0].valid;
  end else begin : g_core_bank
    always_comb begin
      for (int unsigned b = 0; b < NB; b++) begin
        core_bank[b]  = core_vec[b];
        core_valid[b] = core_vec[b].valid;
      end
    end
    assign core_any = |core_valid;
  end

  // -----------------------------------------------------------------------------------------------
  // Core-class grants: registered state only
  // -----------------------------------------------------------------------------------------------
  logic drain_urgent;  // full store buffer with a drain request at this TCM

  assign drain_urgent = drain_first_i & drain_req_i.valid;
  assign core_gnt_o   = ~force_q & ~drain_urgent & ~hold_i;
  assign fetch_gnt    = IsItcm & ~force_q & ~drain_urgent & ~core_any & ~hold_i;

  // -----------------------------------------------------------------------------------------------
  // Per-bank requests
  // -----------------------------------------------------------------------------------------------
  function automatic logic on_bank(tcm_addr_t a, logic b);
    return a[BankBit] == b;
  endfunction

  logic [NB-1:0] c_req;  // core read to the bank, accepted
  logic [NB-1:0] f_req;  // fetch read to the bank, accepted
  logic [NB-1:0] f_req2;  // fetch read of a pair's second line to the bank, accepted
  logic [NB-1:0] d_at;  // drain request to the bank (hold_i not applied)
  logic [NB-1:0] s_req;  // slave request of the bank
  logic [NB-1:0] g_at;  // debug request to the bank (hold_i not applied)
  logic [NB-1:0] g_req;  // debug to the bank
  logic [NB-1:0] s_urg;  // the slave request needs the next cycle forced, unless granted now
  logic [NB-1:0] g_urg;  // the same for debug at its bank
  logic [NB-1:0] s_waited;  // the slave wait counter of the bank has reached the limit
  logic [NB-1:0] g_starv;  // debug, at its bank, has waited its limit (hold_i not applied)
  logic [NB-1:0] s_older;  // a slave request of the bank would go before the debug request
  logic          lim_on;  // forcing enabled (limit not 0)
  sum_t          g_wait;  // wait of the debug request: dwait_q and its presentation cycle
  logic          d_part;  // the drain's write is partial (read-modify-write)
  logic          g_part;  // the debug request is a partial write
  logic [NB-1:0] s_part;  // the slave request of the bank is a partial write

  function automatic logic is_part(logic we, logic [BeW-1:0] be);
    return we & (be != '1);
  endfunction

  assign lim_on = (limit_q != '0);
  assign g_wait = sum_t'(dwait_q) + sum_t'(1);
  assign d_part = is_part(drain_req_i.we, drain_req_i.be);
  assign g_part = is_part(dbg_arb.we, dbg_arb.be);

  always_comb begin
    for (int unsigned b = 0; b < NB; b++) begin
      c_req[b]    = core_valid[b] & core_gnt_o;
      f_req[b]    = fetch_req.valid & fetch_gnt & on_bank(fetch_req.addr, 1'(b));
      f_req2[b]   = fetch_req2.valid & fetch_gnt & ~on_bank(fetch_req.addr, 1'(b));
      d_at[b]     = drain_req_i.valid & on_bank(drain_req_i.addr, 1'(b));
      s_req[b]    = slv_req_i[b].valid & ~hold_i;
      g_at[b]     = dbg_arb.valid & on_bank(dbg_arb.addr, 1'(b));
      g_req[b]    = g_at[b] & ~hold_i;
      s_part[b]   = is_part(slv_req_i[b].we, slv_req_i[b].be);
      s_waited[b] = lim_on & (wait_q[b] >= limit_q);
      g_starv[b]  = g_at[b] & lim_on & (g_wait >= sum_t'(limit_q));
      // The order of the candidates (for a slave request): the one that has waited longer in
      // the arbitration goes first, on a tie the contest bit
      s_older[b]  = ~g_at[b] | (wait_q[b] > dwait_q) | ((wait_q[b] == dwait_q) & ~gprio_q[b]);
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Compares of wait plus need against the limit (registered inputs only)
  // -----------------------------------------------------------------------------------------------
  // For every value n of the need (near is need + 1), so that the need of the cycle selects one.
  localparam int unsigned NeedN = 1 << NeedW;

  typedef logic [NeedN-1:0] need_ge_t;

  need_ge_t [NB-1:0] s_ge;  // s_ge[b][n]: wait_q[b] + n >= limit
  need_ge_t          g_ge;  // g_ge[n]: g_wait + n >= limit

  always_comb begin
    for (int unsigned n = 0; n < NeedN; n++) begin
      for (int unsigned b = 0; b < NB; b++) begin
        s_ge[b][n] = (sum_t'(wait_q[b]) + sum_t'(n)) >= sum_t'(limit_q);
      end
      g_ge[n] = (g_wait + sum_t'(n)) >= sum_t'(limit_q);
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Decision of each bank, for every value of its three late inputs
  // -----------------------------------------------------------------------------------------------
  // The slave port's valid bit and partial-write bit (slv_req_i) and the bank's busy bit
  // (bank_busy_i) are input ports of the unit: the decision below is made for each of their
  // eight values (variant v: bit 0 slave request, bit 1 partial, bit 2 busy) from the early and
  // registered inputs, and the three bits select one variant through an 8:1 multiplexer. hold_i
  // refuses every request: it clears the selected choice and urgency.
  //
  // Order and need. The older candidate goes first (s_older). A forced cycle gives the bank to
  // the first candidate, or, when the bank's write-back buffer is full and the first candidate
  // is a partial write, to the write-back of a buffered word. The first candidate therefore
  // needs 1 + (full and partial) forced cycles; the second needs the first's cycles, its own
  // grant, and one more when it is a partial write and the buffer is full at its turn (full
  // already, or made full by the first one's partial write: the bank busy or a word already
  // buffered).
  //
  // Selection. A partial write takes two bank cycles (read, then the merged write in a cycle
  // without a read), so a bank the core reads in every cycle finishes a held merged word only in
  // a forced cycle; the need counts those cycles. A partial write that another requester starts
  // at the bank adds one to a candidate's need, so it is not granted while a candidate is near
  // (the drain's, or the second candidate's while the first is near); the first candidate's own
  // partial write only replaces the second one's need for it. A candidate of the bank that is
  // near its limit also holds the bank's scrubs back (scrub_hold_o).
  localparam int unsigned NVar = 8;
  localparam int unsigned VReq = 0;  // variant bit: the slave request is present
  localparam int unsigned VPart = 1;  // ... it is a partial write
  localparam int unsigned VBusy = 2;  // ... the bank is busy

  typedef logic [NVar-1:0] per_var_t;
  typedef need_t [NVar-1:0] need_var_t;
  typedef port_sel_t [NVar-1:0] sel_var_t;

  per_var_t  [NB-1:0] s_first_v;  // the slave request is the first candidate
  per_var_t  [NB-1:0] g_first_v;  // the debug request is the first candidate
  per_var_t  [NB-1:0] first_part_v;  // the first candidate is a partial write
  per_var_t  [NB-1:0] second_part_v;  // the second candidate (if any) is a partial write
  per_var_t  [NB-1:0] full_v;  // no room in the bank for another merged word
  per_var_t  [NB-1:0] wb_first_v;  // a buffered word is written back before the first candidate
  per_var_t  [NB-1:0] wb_second_v;  // a buffered word is written back before the second
  need_var_t [NB-1:0] need_first_v;
  need_var_t [NB-1:0] need_second_v;
  need_var_t [NB-1:0] s_need_v;  // forced bank cycles the slave request needs, its grant included
  need_var_t [NB-1:0] g_need_v;  // the same for the debug request at its bank
  per_var_t  [NB-1:0] s_urg_v;  // the slave request is urgent
  per_var_t  [NB-1:0] g_urg_v;  // the debug request is urgent
  per_var_t  [NB-1:0] s_near_v;  // one more needed cycle would make the slave request urgent
  per_var_t  [NB-1:0] g_near_v;  // the same for debug
  per_var_t  [NB-1:0] cand_near_v;  // a candidate is near: no drain partial write, no scrub

  always_comb begin
    for (int unsigned b = 0; b < NB; b++) begin
      for (int unsigned v = 0; v < NVar; v++) begin
        s_first_v[b][v] = v[VReq] & s_older[b];
        g_first_v[b][v] = g_at[b] & ~s_first_v[b][v];
        first_part_v[b][v] = s_first_v[b][v] ? v[VPart] : g_part;
        second_part_v[b][v] = s_first_v[b][v] ? g_part : v[VPart];
        full_v[b][v] = v[VBusy] & fill_q[b];
        wb_first_v[b][v] = full_v[b][v] & first_part_v[b][v];
        wb_second_v[b][v] = second_part_v[b][v] &
            (full_v[b][v] | ((v[VBusy] | fill_q[b]) & first_part_v[b][v]));
        need_first_v[b][v] = need_t'(1) + need_t'(wb_first_v[b][v]);
        need_second_v[b][v] = need_first_v[b][v] + need_t'(1) + need_t'(wb_second_v[b][v]);
        s_need_v[b][v] = s_first_v[b][v] ? need_first_v[b][v] : need_second_v[b][v];
        g_need_v[b][v] = g_first_v[b][v] ? need_first_v[b][v] : need_second_v[b][v];
        s_urg_v[b][v] = v[VReq] & lim_on & s_ge[b][s_need_v[b][v]];
        g_urg_v[b][v] = g_at[b] & lim_on & g_ge[g_need_v[b][v]];
        s_near_v[b][v] = v[VReq] & lim_on & s_ge[b][s_need_v[b][v]+need_t'(1)];
        g_near_v[b][v] = g_at[b] & lim_on & g_ge[g_need_v[b][v]+need_t'(1)];
        cand_near_v[b][v] = s_near_v[b][v] | g_near_v[b][v];
      end
    end
  end

  per_var_t [NB-1:0] d_ok_v;  // drain may be granted at the bank
  per_var_t [NB-1:0] s_ok_v;  // slave may be granted (not as forced or starving winner)
  per_var_t [NB-1:0] g_ok_v;  // debug may be granted
  per_var_t [NB-1:0] fw_s_v;  // forced winner: slave
  per_var_t [NB-1:0] fw_g_v;  // forced winner: debug
  per_var_t [NB-1:0] sw_s_v;  // starving winner: slave
  per_var_t [NB-1:0] sw_g_v;  // starving winner: debug
  sel_var_t [NB-1:0] other_sel_v;  // choice among drain, slave and debug

  always_comb begin
    for (int unsigned b = 0; b < NB; b++) begin
      for (int unsigned v = 0; v < NVar; v++) begin
        d_ok_v[b][v] = d_at[b] & ~(d_part & cand_near_v[b][v]);
        s_ok_v[b][v] = v[VReq] & ~(v[VPart] & g_first_v[b][v] & g_near_v[b][v]);
        g_ok_v[b][v] = g_at[b] & ~(g_part & s_first_v[b][v] & s_near_v[b][v]);
        fw_s_v[b][v] = s_first_v[b][v] & (~full_v[b][v] | ~v[VPart]);
        fw_g_v[b][v] = g_first_v[b][v] & (~full_v[b][v] | ~g_part);
        sw_s_v[b][v] = v[VReq] & s_waited[b] & (s_first_v[b][v] | ~g_starv[b]);
        sw_g_v[b][v] = g_starv[b] & ~sw_s_v[b][v];
      end
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < NB; b++) begin
      for (int unsigned v = 0; v < NVar; v++) begin
        other_sel_v[b][v] = '0;
        if (force_q && fw_s_v[b][v]) begin
          other_sel_v[b][v][P_SLV] = 1'b1;
        end else if (force_q && fw_g_v[b][v]) begin
          other_sel_v[b][v][P_DBG] = 1'b1;
        end else if (v[VBusy]) begin
          other_sel_v[b][v] = '0;
        end else if (drain_first_i && d_ok_v[b][v]) begin
          other_sel_v[b][v][P_DRAIN] = 1'b1;
        end else if (sw_s_v[b][v]) begin
          other_sel_v[b][v][P_SLV] = 1'b1;
        end else if (sw_g_v[b][v]) begin
          other_sel_v[b][v][P_DBG] = 1'b1;
        end else if (d_ok_v[b][v]) begin
          other_sel_v[b][v][P_DRAIN] = 1'b1;
        end else if (s_ok_v[b][v]) begin
          other_sel_v[b][v][P_SLV] = 1'b1;
        end else if (g_ok_v[b][v]) begin
          other_sel_v[b][v][P_DBG] = 1'b1;
        end
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Selection per bank: the variant of the late inputs, then the core and fetch requests
  // -----------------------------------------------------------------------------------------------
  // The core request (late, from the AGU) enters last, through one priority level.
  logic      [NB-1:0][$clog2(NVar)-1:0] var_sel;  // the variant of the cycle
  port_sel_t [NB-1:0]                   other_sel;  // choice among drain, slave and debug
  port_sel_t [NB-1:0]                   sel;  // final choice
  logic      [NB-1:0]                   cand_near;  // a candidate of the bank is near

  always_comb begin
    for (int unsigned b = 0; b < NB; b++) begin
      var_sel[b]   = {bank_busy_i[b], s_part[b], slv_req_i[b].valid};
      other_sel[b] = hold_i ? '0 : other_sel_v[b][var_sel[b]];
      s_urg[b]     = ~hold_i & s_urg_v[b][var_sel[b]];
      g_urg[b]     = ~hold_i & g_urg_v[b][var_sel[b]];
      cand_near[b] = ~hold_i & cand_near_v[b][var_sel[b]];
    end
  end

  assign scrub_hold_o = cand_near;

  // The needs of the cycle's variant, read only by the bound checker of the proof and the
  // benches (bound to this module): the waiver covers them in synthesis
  /* verilator lint_off UNUSEDSIGNAL */
  need_t [NB-1:0] s_need;  // forced bank cycles the slave request needs, its grant included
  need_t [NB-1:0] g_need;  // the same for the debug request at its bank
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int unsigned b = 0; b < NB; b++) begin
      s_need[b] = s_need_v[b][var_sel[b]];
      g_need[b] = g_need_v[b][var_sel[b]];
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < NB; b++) begin
      sel[b] = other_sel[b];
      if (c_req[b]) begin
        sel[b]         = '0;
        sel[b][P_CORE] = 1'b1;
      end else if (f_req[b] || f_req2[b]) begin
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
                            ({ReqW{other_sel[b][P_DBG]}} & ReqW'(dbg_arb)));
      if (c_req[b]) begin
        bank_req_o[b] = core_bank[b];
      end else if (f_req[b]) begin
        bank_req_o[b] = fetch_req;
      end else if (f_req2[b]) begin
        bank_req_o[b] = fetch_req2;
      end else begin
        bank_req_o[b] = other_req[b];
      end
    end
  end

  // The loop-buffer hit reaches the bank's RAM enable only (the late lookup of F1 passes one AND
  // with the registered grant and bank select of the fetch)
  always_comb begin
    for (int unsigned b = 0; b < NB; b++) begin
      bank_lb_hit_o[b] = (f_req[b] & fetch_req_i.lb_hit) | (f_req2[b] & fetch_req_i.lb_hit2);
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
      pw_sel_d[b] = '0;
      if (!bank_req_o[b].we) begin
        rd_sel_d[b] = sel[b];
      end else if (is_part(1'b1, bank_req_o[b].be)) begin
        pw_sel_d[b] = sel[b];
      end
    end
  end

  // Requester code of each bank's request, for the bank's ECC report
  always_comb begin
    for (int unsigned b = 0; b < NB; b++) begin
      bank_src_o[b] = TCM_SRC_CORE;
      if (sel[b][P_FETCH]) begin
        bank_src_o[b] = TCM_SRC_FETCH;
      end else if (sel[b][P_DRAIN]) begin
        bank_src_o[b] = TCM_SRC_DRAIN;
      end else if (sel[b][P_SLV]) begin
        bank_src_o[b] = TCM_SRC_SLV;
      end else if (sel[b][P_DBG]) begin
        bank_src_o[b] = TCM_SRC_DBG;
      end
    end
  end

  // ECC err of bank b for port p: its read of last cycle, or its partial write merged now
  function automatic logic [NCw-1:0] port_err(int unsigned b, port_sel_t p);
    return ((rd_sel_q[b] | pw_sel_q[b]) & p) != '0 ? bank_rsp_i[b].err : '0;
  endfunction

  localparam port_sel_t PortFetch = port_sel_t'(1 << P_FETCH);
  localparam port_sel_t PortSlv = port_sel_t'(1 << P_SLV);
  localparam port_sel_t PortDbg = port_sel_t'(1 << P_DBG);

  // A per-bank core port gets the response of each bank; a single request that of its bank
  always_comb begin
    core_rsp_vec = '0;
    dbg_rsp_o    = '0;
    for (int unsigned b = 0; b < NB; b++) begin
      slv_rsp_o[b]        = '0;
      slv_rsp_o[b].rvalid = rd_sel_q[b][P_SLV];
      slv_rsp_o[b].rdata  = bank_rsp_i[b].rdata;
      slv_rsp_o[b].err    = port_err(b, PortSlv);
      if (rd_sel_q[b][P_CORE]) begin
        core_rsp_vec[(CoreN==1)?0 : b].rvalid = 1'b1;
        core_rsp_vec[(CoreN==1)?0 : b].rdata  = bank_rsp_i[b].rdata;
        core_rsp_vec[(CoreN==1)?0 : b].err    = bank_rsp_i[b].err;
      end
      if (rd_sel_q[b][P_DBG] || pw_sel_q[b][P_DBG]) begin
        dbg_rsp_o.rvalid = rd_sel_q[b][P_DBG];
        dbg_rsp_o.rdata  = bank_rsp_i[b].rdata;
        dbg_rsp_o.err    = port_err(b, PortDbg);
      end
    end
  end

  if (IsItcm) begin : g_fetch_rsp
    always_comb begin
      fetch_rsp_o        = '0;
      fetch_rsp_o.gnt    = fetch_gnt;
      fetch_rsp_o.rdata  = fetch_bank_q ? bank_rsp_i[1].rdata : bank_rsp_i[0].rdata;
      fetch_rsp_o.rdata2 = fetch_bank_q ? bank_rsp_i[0].rdata : bank_rsp_i[1].rdata;
      fetch_rsp_o.err    = fetch_bank_q ? port_err(1, PortFetch) : port_err(0, PortFetch);
      fetch_rsp_o.err2   = fetch_bank_q ? port_err(0, PortFetch) : port_err(1, PortFetch);
    end
  end else begin : g_no_fetch
    assign fetch_rsp_o = '0;
  end

  // -----------------------------------------------------------------------------------------------
  // Starvation counters and the forced slot
  // -----------------------------------------------------------------------------------------------
  logic [NB-1:0] starve_bank;  // slave of the bank refused and urgent
  logic          starve_dbg;  // debug refused and urgent
  logic          dbg_req;  // debug request present
  logic          dbg_sel;  // debug granted at its bank

  assign dbg_req = dbg_arb.valid & ~hold_i;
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
      starve_bank[b] = s_urg[b] & ~sel[b][P_SLV];
      // A contest decided at the bank hands the next tie to the other requester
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

  // A partial write taken by a busy bank is its second held word; a cycle without a request
  // writes one back
  always_comb begin
    for (int unsigned b = 0; b < NB; b++) begin
      fill_d[b] = bank_req_o[b].valid &
          (fill_q[b] | (bank_busy_i[b] & is_part(bank_req_o[b].we, bank_req_o[b].be)));
    end
  end

  assign starve_dbg   = (|g_urg) & ~dbg_sel;
  assign starve_o     = (|starve_bank) | starve_dbg;

  // A forced cycle follows every cycle with an urgent candidate in any arbiter: a burst lasts
  // while one still needs it, at most NeedMax cycles for a candidate whose need started it.
  assign force_d      = force_i & lim_on;
  assign limit_d      = limit_wr_i.we ? limit_wr_i.limit : limit_q;

  assign force_o      = force_q;
  assign limit_o      = limit_q;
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

  assign evt_conflict_o = (core_any & ~core_gnt_o) | (fetch_req.valid & ~fetch_gnt) |
                          (drain_req_i.valid & ~drain_gnt_o) | slv_refused |
                          (dbg_arb.valid & ~dbg_gnt_o);

  // -----------------------------------------------------------------------------------------------
  // Registers
  // -----------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      force_q      <= 1'b0;
      limit_q      <= STARVE_LIMIT_RST;
      wait_q       <= '0;
      rd_sel_q     <= '0;
      pw_sel_q     <= '0;
      fetch_bank_q <= 1'b0;
      dwait_q      <= '0;
      gprio_q      <= '0;
      fill_q       <= '0;
      dbg_valid_q  <= 1'b0;
    end else begin
      force_q  <= force_d;
      limit_q  <= limit_d;
      wait_q   <= wait_d;
      rd_sel_q <= rd_sel_d;
      pw_sel_q <= pw_sel_d;
      if (fetch_req.valid && fetch_gnt) begin
        fetch_bank_q <= fetch_req.addr[BankBit];
      end
      dwait_q     <= dwait_d;
      gprio_q     <= gprio_d;
      fill_q      <= fill_d;
      dbg_valid_q <= dbg_valid_d;
    end
  end

  // The debug request's fields, loaded with a new request (datapath: no reset)
  always_ff @(posedge clk_i) begin
    if (dbg_load) begin
      dbg_data_q <= dbg_req_i;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The terms of the cycle's variant that only the assertions read
  logic [NB-1:0] s_near;  // one more needed cycle would make the slave request urgent or late
  logic [NB-1:0] g_near;  // the same for debug at its bank
  logic [NB-1:0] s_first;  // the slave request is the older candidate of the bank
  logic [NB-1:0] g_first;  // the debug request is the older candidate of its bank
  logic [NB-1:0] full;  // no room in the bank for another merged word

  always_comb begin
    for (int unsigned b = 0; b < NB; b++) begin
      s_near[b]  = ~hold_i & s_near_v[b][var_sel[b]];
      g_near[b]  = ~hold_i & g_near_v[b][var_sel[b]];
      s_first[b] = ~hold_i & s_first_v[b][var_sel[b]];
      g_first[b] = ~hold_i & g_first_v[b][var_sel[b]];
      full[b]    = full_v[b][var_sel[b]];
    end
  end

  for (genvar b = 0; b < NB; b++) begin : g_sva_bank
    // At most one requester per bank.
    a_sel_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(sel[b]))
    else $error("od_tcm_arb: more than one grant at bank %0d", b);

    // A busy bank gets only core-class reads and forced candidates, a full one no partial write.
    a_busy_grants :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      bank_busy_i[b] |-> !sel[b][P_DRAIN] && (force_q || !(sel[b][P_SLV] || sel[b][P_DBG])) &&
          !(full[b] && bank_req_o[b].valid && is_part(
        bank_req_o[b].we, bank_req_o[b].be
    )))
    else $error("od_tcm_arb: partial write at a full bank or non-forced grant at busy bank %0d", b);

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

    // In a forced cycle the first candidate is served, or the bank writes its held word.
    a_force_first :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      force_q && (s_first[b] || g_first[b]) |->
          (sel[b][P_SLV] && s_first[b]) || (sel[b][P_DBG] && g_first[b]) ||
          (full[b] && !bank_req_o[b].valid)
    )
    else $error("od_tcm_arb: forced cycle not used for the first candidate of bank %0d", b);

    // At most one candidate of a bank goes first.
    a_first_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(s_first[b] && g_first[b]))
    else $error("od_tcm_arb: two first candidates at bank %0d", b);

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

  for (genvar b = 0; b < NB; b++) begin : g_sva_core
    // The core port reads only, inside the TCM, and a per-bank request addresses its bank.
    a_core_read :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      core_valid[b] |-> !core_bank[b].we && (32'(core_bank[b].addr) < Bytes)
    )
    else $error("od_tcm_arb: core port write or offset beyond the TCM size at bank %0d", b);

    a_core_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni) core_valid[b] |-> on_bank(
        core_bank[b].addr, 1'(b)
    ))
    else $error("od_tcm_arb: core request %0d for the other bank", b);
  end

  // On a DTCM the core request is never refused: the LSU holds its load itself.
  if (!IsItcm) begin : g_sva_dtcm
    a_core_no_refuse :
    assert property (@(posedge clk_i) disable iff (!rst_ni) core_any |-> core_gnt_o)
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

  // The debug register holds the port's request until its grant.
  a_dbg_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dbg_valid_q |-> dbg_req_i == dbg_arb)
  else $error("od_tcm_arb: debug request in the arbitration differs from the port");

  // The guarantee: with a limit of at least NeedMax, a slave or debug request is granted at the
  // latest in the cycle its wait reaches the limit (its limit + 1-th cycle). A limit written
  // during the wait excuses that request (lim_chg_q, kept for this check only).
  logic [NB-1:0] s_lim_chg_q;
  logic          g_lim_chg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_lim_chg_q <= '0;
      g_lim_chg_q <= 1'b0;
    end else begin
      for (int unsigned b = 0; b < NB; b++) begin
        s_lim_chg_q[b] <= s_req[b] & ~sel[b][P_SLV] & (s_lim_chg_q[b] | limit_wr_i.we);
      end
      g_lim_chg_q <= dbg_req_i.valid & ~hold_i & ~dbg_sel & (g_lim_chg_q | limit_wr_i.we);
    end
  end

  for (genvar b = 0; b < NB; b++) begin : g_sva_bound
    a_slv_bound :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      s_req[b] && (limit_q >= starve_cnt_t'(NeedMax)) && (wait_q[b] >= limit_q) &&
          !s_lim_chg_q[b] && !limit_wr_i.we |-> sel[b][P_SLV]
    )
    else $error("od_tcm_arb: slave request of bank %0d not granted within limit + 1", b);
  end

  // A debug request, whose wait counts its presentation cycle, is granted at the latest in the
  // cycle that wait reaches the limit, with a limit of at least NeedMax + 1.
  a_dbg_bound :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    dbg_req && (limit_q > starve_cnt_t'(NeedMax)) && (g_wait >= sum_t'(limit_q)) &&
        !g_lim_chg_q && !limit_wr_i.we |-> dbg_sel
  )
  else $error("od_tcm_arb: debug request not granted within limit + 1");

  a_hold_none :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_i |-> (sel == '0))
  else $error("od_tcm_arb: grant during initialization");

  a_force_core :
  assert property (@(posedge clk_i) disable iff (!rst_ni) force_q |-> !core_gnt_o && !fetch_gnt)
  else $error("od_tcm_arb: core-class grant in a forced cycle");
`endif

endmodule
