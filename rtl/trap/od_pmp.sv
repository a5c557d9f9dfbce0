// od_pmp: physical memory protection, Cfg.pmp_regions entries with the RISC-V TOR, NA4 and NAPOT
// address matching, R/W/X permissions and the lock bit; 4-byte grain (G = 0).
// Function: owns pmpcfg0..15 and pmpaddr0..63; entries from Cfg.pmp_regions on read 0 and ignore
// writes. On every write of an entry's pmpcfg byte or pmpaddr register its match record (mode,
// NAPOT care mask, permissions per privilege) is recomputed and registered, so each check is one
// compare per entry and a priority select. Check ports: the fetch line (two 4-byte grains, one
// allow bit each) and NumData data accesses (naturally aligned, at most 4 bytes). The lowest-
// numbered matching entry decides; no match allows machine mode and denies user mode.
// Latency: the CSR read answers combinationally (E1); a write at W takes effect at the clock
// edge ending W, so the next check sees it. The checks are combinational from their request
// inputs and the registered entries (no pipeline stage inside): od_fetch drives the F1 line
// address and registers the result into F2; od_lsu drives its E2 registers and faults in E2.
// Handshakes: none; allow bits are 1 for an invalid request.
module od_pmp
  import od_pkg::*;
  import od_pmp_pkg::*;
#(
    parameter od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_NPU_CONTROL,
    parameter type csr_rd_req_t = od_pkg::od_csr_rd_req_t,
    parameter type csr_rd_rsp_t = od_pkg::od_csr_rd_rsp_t,
    parameter type csr_wr_t = od_pkg::od_csr_wr_t,
    parameter type fetch_req_t = od_pmp_pkg::od_pmp_fetch_req_t,
    parameter type data_req_t = od_pmp_pkg::od_pmp_data_req_t,
    parameter int unsigned NumData = 2  // data check ports (X and Y of the dual load)
) (
    input  logic                      clk_i,          // clock
    input  logic                      rst_ni,         // asynchronous reset, active low
    // CSR bus
    // The hit decode ignores re: the merge in od_csr qualifies it (doc/trap.rst).
    /* verilator lint_off UNUSEDSIGNAL */
    input  csr_rd_req_t               csr_rd_req_i,   // E1 read request
    /* verilator lint_on UNUSEDSIGNAL */
    output csr_rd_rsp_t               csr_rd_rsp_o,   // hit and data for the PMP CSRs
    input  csr_wr_t                   csr_wr_i,       // W write broadcast
    // Privilege (od_csr priv_o): 11 machine, 00 user
    input  logic        [        1:0] priv_i,         // privilege of the data accesses
    input  logic        [        1:0] fetch_priv_i,   // privilege of the fetch (od_fetch)
    // Fetch check
    input  fetch_req_t                fetch_req_i,    // line address and valid
    output logic        [        1:0] fetch_allow_o,  // [k]: bytes 4k..4k+3 may be executed
    // Data check
    input  data_req_t   [NumData-1:0] data_req_i,     // address, size, store, valid per port
    output logic        [NumData-1:0] data_allow_o    // the access may be performed
);

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  localparam int unsigned NumRegions = Cfg.pmp_regions;
  localparam logic [1:0] PrivM = 2'b11;
  localparam int unsigned LineGrains = 2;  // 4-byte grains in a 64-bit fetch line

  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_pmp: illegal configuration");
  end
  if (NumRegions < 1 || NumRegions > PMP_MAX_REGIONS) begin : g_check_regions
    $error("od_pmp: Cfg.pmp_regions must be 1 to 16 (without PMP, od_pmp is not instantiated)");
  end
  if (NumData < 1) begin : g_check_data
    $error("od_pmp: NumData must be at least 1");
  end
  if ($bits(
          csr_rd_req_t
      ) != $bits(
          od_csr_rd_req_t
      ) || $bits(
          csr_rd_rsp_t
      ) != $bits(
          od_csr_rd_rsp_t
      ) || $bits(
          csr_wr_t
      ) != $bits(
          od_csr_wr_t
      )) begin : g_check_csr_types
    $error("od_pmp: CSR bus types must have the layout of the od_pkg structs");
  end
  if ($bits(
          fetch_req_t
      ) != $bits(
          od_pmp_fetch_req_t
      ) || $bits(
          data_req_t
      ) != $bits(
          od_pmp_data_req_t
      )) begin : g_check_req_types
    $error("od_pmp: check request types must have the layout of the od_pmp_pkg structs");
  end

  // -----------------------------------------------------------------------------------------------
  // Entry state: configuration byte, address register and the precomputed match record
  // -----------------------------------------------------------------------------------------------
  od_pmp_cfg_t   [NumRegions-1:0] cfg_q;
  pmp_addr_t     [NumRegions-1:0] addr_q;
  od_pmp_match_t [NumRegions-1:0] match_q;

  // -----------------------------------------------------------------------------------------------
  // CSR read (E1): pmpcfgK holds entries 4K..4K+3, pmpaddrI entry I
  // -----------------------------------------------------------------------------------------------
  logic          [          11:0] ra;
  logic                           ra_cfg;  // pmpcfg0..15
  logic                           ra_addr;  // pmpaddr0..63
  word_t                          rdata;

  assign ra      = csr_rd_req_i.addr;
  assign ra_cfg  = pmp_csr_is_cfg(ra);
  assign ra_addr = pmp_csr_is_addr(ra);

  always_comb begin
    rdata = '0;
    for (int unsigned i = 0; i < NumRegions; i++) begin
      if (pmp_csr_is_cfg_of(ra, i)) begin
        rdata[pmp_cfg_lsb(i)+:8] = cfg_q[i];
      end
      if (pmp_csr_is_addr_of(ra, i)) begin
        rdata = rdata | addr_q[i];
      end
    end
  end

  always_comb begin
    csr_rd_rsp_o       = '0;
    csr_rd_rsp_o.hit   = ra_cfg | ra_addr;
    csr_rd_rsp_o.rdata = rdata;
  end

  // -----------------------------------------------------------------------------------------------
  // CSR write (W) with the lock rules: a locked entry ignores writes of its pmpcfg byte and its
  // pmpaddr; a locked TOR entry also protects the pmpaddr of the entry below (its lower bound).
  // The lock state of the cycle decides, so a write that sets L takes effect and locks from the
  // next cycle on.
  // -----------------------------------------------------------------------------------------------
  logic          [NumRegions-1:0] cfg_we;
  logic          [NumRegions-1:0] addr_we;
  logic          [NumRegions-1:0] addr_locked;  // pmpaddr[i] write-protected
  od_pmp_cfg_t   [NumRegions-1:0] cfg_d;
  pmp_addr_t     [NumRegions-1:0] addr_d;
  od_pmp_match_t [NumRegions-1:0] match_d;

  always_comb begin
    for (int unsigned i = 0; i < NumRegions; i++) begin
      addr_locked[i] = cfg_q[i].l;
      if (i + 1 < NumRegions) begin
        addr_locked[i] = addr_locked[i] | (cfg_q[i+1].l & (cfg_q[i+1].a == PMP_TOR));
      end
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < NumRegions; i++) begin
      cfg_we[i]  = csr_wr_i.we && pmp_csr_is_cfg_of(csr_wr_i.addr, i) && !cfg_q[i].l;
      addr_we[i] = csr_wr_i.we && pmp_csr_is_addr_of(csr_wr_i.addr, i) && !addr_locked[i];
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < NumRegions; i++) begin
      cfg_d[i]   = cfg_we[i] ? pmp_cfg_legalize(csr_wr_i.wdata[pmp_cfg_lsb(i)+:8]) : cfg_q[i];
      addr_d[i]  = addr_we[i] ? csr_wr_i.wdata : addr_q[i];
      match_d[i] = pmp_decode(cfg_d[i], addr_d[i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q   <= '0;
      addr_q  <= '0;
      match_q <= {NumRegions{pmp_decode('0, '0)}};
    end else begin
      for (int unsigned i = 0; i < NumRegions; i++) begin
        if (cfg_we[i]) begin
          cfg_q[i] <= cfg_d[i];
        end
        if (addr_we[i]) begin
          addr_q[i] <= addr_d[i];
        end
        if (cfg_we[i] || addr_we[i]) begin
          match_q[i] <= match_d[i];
        end
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Permissions per entry of the data privilege (R, W) and the fetch privilege (X)
  // -----------------------------------------------------------------------------------------------
  logic                       priv_m;
  logic                       fetch_m;  // the fetch is checked as machine mode
  logic [PMP_MAX_REGIONS-1:0] perm_r;
  logic [PMP_MAX_REGIONS-1:0] perm_w;
  logic [PMP_MAX_REGIONS-1:0] perm_x;

  assign priv_m  = (priv_i == PrivM);
  assign fetch_m = (fetch_priv_i == PrivM);

  always_comb begin
    perm_r = '0;
    perm_w = '0;
    perm_x = '0;
    for (int unsigned i = 0; i < NumRegions; i++) begin
      perm_r[i] = priv_m ? match_q[i].perm_m[PMP_PERM_R] : match_q[i].perm_u[PMP_PERM_R];
      perm_w[i] = priv_m ? match_q[i].perm_m[PMP_PERM_W] : match_q[i].perm_u[PMP_PERM_W];
      perm_x[i] = fetch_m ? match_q[i].perm_m[PMP_PERM_X] : match_q[i].perm_u[PMP_PERM_X];
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Fetch check. The line holds word addresses {line, 0} and {line, 1}; both share one compare
  // of the line address with pmpaddr[31:1] per entry: {line, b} < pmpaddr when line < hi, or
  // line == hi and b < pmpaddr[0]. NA4 and an entry's care bit 0 pick the word of the line.
  // A 32-bit instruction that spans both words or two lines is fetched as parcels, each checked
  // in its own grain (doc/pmp.rst).
  // -----------------------------------------------------------------------------------------------
  localparam int unsigned HiW = PMP_ADDR_W - 1;  // pmpaddr[31:1] against the line address

  logic [LineGrains-1:0][PMP_MAX_REGIONS-1:0] f_hit;
  logic [LineGrains-1:0][PMP_MAX_REGIONS-1:0] f_first;
  logic [NumRegions-1:0]                      f_lt0;  // {line, 0} < pmpaddr[i]
  logic [NumRegions-1:0]                      f_lt1;  // {line, 1} < pmpaddr[i]
  logic [NumRegions-1:0]                      f_eqm;  // line equals pmpaddr[31:1] on care

  always_comb begin
    logic [HiW-1:0] line;
    logic           lt_hi;
    logic           eq_hi;
    line = HiW'(fetch_req_i.addr);
    for (int unsigned i = 0; i < NumRegions; i++) begin
      lt_hi    = line < addr_q[i][PMP_ADDR_W-1:1];
      eq_hi    = line == addr_q[i][PMP_ADDR_W-1:1];
      f_lt0[i] = lt_hi | (eq_hi & addr_q[i][0]);
      f_lt1[i] = lt_hi;
      f_eqm[i] = ((line ^ addr_q[i][PMP_ADDR_W-1:1]) & match_q[i].care[PMP_ADDR_W-1:1]) == '0;
    end
  end

  // Lower bound of a TOR entry: the compare of the entry below, 0 (always met) for entry 0
  logic [NumRegions:0] f_lt0_below;
  logic [NumRegions:0] f_lt1_below;

  assign f_lt0_below = {f_lt0, 1'b0};
  assign f_lt1_below = {f_lt1, 1'b0};

  always_comb begin
    f_hit = '0;
    for (int unsigned i = 0; i < NumRegions; i++) begin
      // NA4 of an odd word address does not cover word 0 of the line, nor an even one word 1
      f_hit[0][i] = (match_q[i].masked & f_eqm[i] & ~(match_q[i].care[0] & addr_q[i][0])) |
          (match_q[i].tor & f_lt0[i] & ~f_lt0_below[i]);
      f_hit[1][i] = (match_q[i].masked & f_eqm[i] & ~(match_q[i].care[0] & ~addr_q[i][0])) |
          (match_q[i].tor & f_lt1[i] & ~f_lt1_below[i]);
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < LineGrains; k++) begin
      f_first[k]       = pmp_first(f_hit[k]);
      fetch_allow_o[k] = ~fetch_req_i.valid | ((|f_hit[k]) ? |(f_first[k] & perm_x) : fetch_m);
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Data checks. A naturally aligned access of at most four bytes lies in one 4-byte grain, so an
  // entry matches all of its bytes or none: the word address decides. The size and the low
  // address bits enter only the alignment assertion.
  // -----------------------------------------------------------------------------------------------
  logic [NumData-1:0][PMP_MAX_REGIONS-1:0] d_hit;
  logic [NumData-1:0][PMP_MAX_REGIONS-1:0] d_first;
  logic [NumData-1:0][     NumRegions-1:0] d_lt;  // word address < pmpaddr[i]
  logic [NumData-1:0][     NumRegions-1:0] d_eqm;  // word address equals pmpaddr[i] on care
  /* verilator lint_off UNUSEDSIGNAL */
  // Read by the assertions only (the check needs the word address alone, see above).
  logic [NumData-1:0][                1:0] d_size;
  logic [NumData-1:0][                1:0] d_offset;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    pmp_addr_t word;
    for (int unsigned k = 0; k < NumData; k++) begin
      word        = pmp_addr_t'(data_req_i[k].addr[XLEN-1:2]);
      d_size[k]   = data_req_i[k].size;
      d_offset[k] = data_req_i[k].addr[1:0];
      for (int unsigned i = 0; i < NumRegions; i++) begin
        d_lt[k][i]  = word < addr_q[i];
        d_eqm[k][i] = pmp_masked_eq(word, addr_q[i], match_q[i].care);
      end
    end
  end

  always_comb begin
    logic [NumRegions:0] lt_below;  // lower bound of a TOR entry, as for the fetch check
    d_hit = '0;
    for (int unsigned k = 0; k < NumData; k++) begin
      lt_below = {d_lt[k], 1'b0};
      for (int unsigned i = 0; i < NumRegions; i++) begin
        d_hit[k][i] = (match_q[i].masked & d_eqm[k][i]) |
            (match_q[i].tor & d_lt[k][i] & ~lt_below[i]);
      end
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < NumData; k++) begin
      d_first[k] = pmp_first(d_hit[k]);
      data_allow_o[k] = ~data_req_i[k].valid |
          ((|d_hit[k]) ? |(d_first[k] & (data_req_i[k].store ? perm_w : perm_r)) : priv_m);
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  localparam logic [1:0] PrivU = 2'b00;

  a_pmp_priv_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (priv_i == PrivM) || (priv_i == PrivU))
  else $error("od_pmp: privilege %b is neither machine nor user", priv_i);

  a_pmp_fetch_priv_legal :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni) (fetch_priv_i == PrivM) || (fetch_priv_i == PrivU)
  )
  else $error("od_pmp: fetch privilege %b is neither machine nor user", fetch_priv_i);

  for (genvar k = 0; k < LineGrains; k++) begin : g_a_fetch
    a_pmp_fetch_first_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(f_first[k]))
    else $error("od_pmp: fetch priority select of word %0d not one-hot", k);
  end

  a_pmp_fetch_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_req_i.valid |-> !$isunknown(
      fetch_req_i.addr
  ))
  else $error("od_pmp: fetch check with an unknown address");

  for (genvar k = 0; k < NumData; k++) begin : g_a_data
    a_pmp_data_first_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(d_first[k]))
    else $error("od_pmp: data priority select of port %0d not one-hot", k);

    // Misaligned accesses fault in E1 and never reach the check; a wider access does not exist.
    a_pmp_data_aligned :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      data_req_i[k].valid |-> (d_size[k] == 2'd0) || ((d_size[k] == 2'd1) && !d_offset[k][0]) ||
          ((d_size[k] == 2'd2) && (d_offset[k] == 2'd0))
    )
    else $error("od_pmp: data port %0d access not naturally aligned or wider than 4 bytes", k);

    a_pmp_data_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) data_req_i[k].valid |-> !$isunknown(
        {data_req_i[k].addr, data_req_i[k].store}
    ))
    else $error("od_pmp: data port %0d check with unknown address or kind", k);
  end

  // Reference values of the entry assertions, computed here from the registers alone
  logic [NumRegions-1:0] a_tor_above_locked;  // entry i + 1 is a locked TOR (i's pmpaddr its base)
  logic [NumRegions-1:0] a_match_ok;  // match record equals the decode of cfg and addr

  always_comb begin
    for (int unsigned i = 0; i < NumRegions; i++) begin
      a_tor_above_locked[i] = 1'b0;
      if (i + 1 < NumRegions) begin
        a_tor_above_locked[i] = cfg_q[i+1].l && (cfg_q[i+1].a == PMP_TOR);
      end
      a_match_ok[i] = (match_q[i] == pmp_decode(cfg_q[i], addr_q[i]));
    end
  end

  for (genvar i = 0; i < NumRegions; i++) begin : g_a_entry
    // A locked entry never changes until reset, and neither does the lower bound of a locked TOR.
    a_pmp_lock_holds :
    assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_q[i].l |=> $stable(
        {cfg_q[i], addr_q[i]}
    ))
    else $error("od_pmp: locked entry %0d changed", i);

    a_pmp_tor_lock_holds :
    assert property (@(posedge clk_i) disable iff (!rst_ni) a_tor_above_locked[i] |=> $stable(
        addr_q[i]
    ))
    else $error("od_pmp: lower bound of locked TOR entry %0d changed", i + 1);

    // The precomputed record always equals the decode of the registers it was computed from.
    a_pmp_match_current :
    assert property (@(posedge clk_i) disable iff (!rst_ni) a_match_ok[i])
    else $error("od_pmp: match record of entry %0d is stale", i);

    a_pmp_cfg_legal :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      (cfg_q[i].zero == 2'b00) && !(cfg_q[i].w && !cfg_q[i].r)
    )
    else $error("od_pmp: entry %0d holds an illegal configuration", i);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
