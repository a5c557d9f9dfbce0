// od_icache_arrays: tag and data arrays of the instruction cache (doc/icache.rst, Arrays).
// Function: four tag RAMs (way x set bank, {parity, tag}) and four data RAMs (way x data bank,
// {p1, p0, data}), all behind od_ram_1p. A read (L1) of fetch line A reads, in every way, the
// tags of A's set and of the next set and the data of A and of its successor B; the outputs
// (L2) are routed to "current set" / "next set" and "part A" / "part B" with the parity checks.
// A write writes one way: half 0 the tag and fetch lines 0 and 1, half 1 fetch lines 2 and 3.
// Latency: read in the request cycle, outputs the next cycle (held until the next read).
// Handshakes: none; a read and a write never share a cycle (asserted).
module od_icache_arrays
  import od_pkg::*;
  import od_icache_pkg::*;
#(
    parameter  od_pkg::od_cfg_t Cfg  = od_pkg::OD_CFG_NPU_CONTROL,
    localparam int unsigned     IdxW = ic_idx_w(Cfg),
    localparam int unsigned     TagW = ic_tag_w(Cfg)
) (
    // Clock
    input  logic                         clk_i,           // core clock
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                         rst_ni,          // reset (assertions only)
    /* verilator lint_on UNUSEDSIGNAL */
    // Read (L1)
    input  logic                         rd_i,            // read this cycle
    input  logic [   IdxW+1:0]           rd_sp_i,         // {set, fetch line} of A
    // Write
    input  logic                         wr_i,            // write this cycle
    input  logic                         wr_way_i,        // way written
    input  logic                         wr_half_i,       // 0: tag, lines 0, 1; 1: 2, 3
    input  logic [   IdxW-1:0]           wr_set_i,        // set written
    input  logic [   TagW-1:0]           wr_tag_i,        // tag (half 0)
    input  logic [        1:0][    63:0] wr_data_i,       // [b]: line 2*half + b
    input  logic                         wr_inj_tag_i,    // invert the tag parity
    input  logic [        1:0][     1:0] wr_inj_dat_i,    // [b][k]: invert word k parity
    // Outputs (L2, of the last read)
    output logic [IC_WAYS-1:0][TagW-1:0] tag_cur_o,       // tag of A's set, per way
    output logic [IC_WAYS-1:0]           tag_cur_par_o,   // its stored parity
    output logic [IC_WAYS-1:0]           tag_cur_perr_o,  // its parity fails
    output logic [IC_WAYS-1:0][TagW-1:0] tag_nxt_o,       // tag of the next set
    output logic [IC_WAYS-1:0]           tag_nxt_perr_o,
    output logic [IC_WAYS-1:0][    63:0] dat_a_o,         // fetch line A, per way
    output logic [IC_WAYS-1:0][     1:0] dat_a_par_o,     // its stored word parity
    output logic [IC_WAYS-1:0][     1:0] dat_a_perr_o,    // its word parity fails
    output logic [IC_WAYS-1:0][    63:0] dat_b_o,         // fetch line A + 1
    output logic [IC_WAYS-1:0][     1:0] dat_b_perr_o
);

  localparam int unsigned Sets = ic_sets(Cfg);
  localparam int unsigned TagWords = Sets / 2;  // per set bank
  localparam int unsigned DatWords = 2 * Sets;  // per data bank: {set, line[1]}
  localparam int unsigned TagBits = TagW + 1;
  localparam int unsigned DatBits = 66;
  localparam int unsigned TagAddrW = IdxW - 1;
  localparam int unsigned DatAddrW = IdxW + 1;

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_icache_arrays: illegal configuration");
  end
  if (Cfg.icache_ways != IC_WAYS) begin : g_check_ways
    $error("od_icache_arrays: Cfg.icache_ways must be 2");
  end
  if (IdxW < 2) begin : g_check_sets
    $error("od_icache_arrays: at least four sets");
  end

  // -----------------------------------------------------------------------------------------------
  // Read addresses. Tag bank e holds the even sets, o the odd ones: o reads set >> 1, e reads
  // the set itself when it is even and the next set when it is odd. Data bank 0 holds the even
  // fetch lines, bank 1 the odd ones: bank 1 reads {set, line[1]} (A or B, whichever is odd);
  // bank 0 reads A when A is even, else B: fetch line 2 of the set, or line 0 of the next set.
  // -----------------------------------------------------------------------------------------------
  logic [    IdxW-1:0] rd_set;
  logic [    IdxW-1:0] rd_setn;
  logic [         1:0] rd_pos;
  logic [TagAddrW-1:0] tag_addr_e;
  logic [TagAddrW-1:0] tag_addr_o;
  logic [DatAddrW-1:0] dat_addr_0;
  logic [DatAddrW-1:0] dat_addr_1;

  assign rd_set = rd_sp_i[2+:IdxW];
  assign rd_setn = rd_set + IdxW'(1);
  assign rd_pos = rd_sp_i[1:0];
  assign tag_addr_o = rd_set[IdxW-1:1];
  assign tag_addr_e = rd_set[0] ? rd_setn[IdxW-1:1] : rd_set[IdxW-1:1];
  assign dat_addr_1 = {rd_set, rd_pos[1]};
  assign dat_addr_0 = !rd_pos[0] ? {rd_set, rd_pos[1]} :
                      (rd_pos[1] ? {rd_setn, 1'b0} : {rd_set, 1'b1});

  // Output routing of the last read (registered with it)
  logic set_odd_q;  // A's set is odd: its tags are in bank o
  logic pos_odd_q;  // A is an odd fetch line: it is in data bank 1

  always_ff @(posedge clk_i) begin
    if (rd_i) begin
      set_odd_q <= rd_set[0];
      pos_odd_q <= rd_pos[0];
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Write words with parity (and the one-shot injection)
  // -----------------------------------------------------------------------------------------------
  logic [TagBits-1:0]              tag_wword;
  logic [        1:0][DatBits-1:0] dat_wword;

  assign tag_wword = {(^wr_tag_i) ^ wr_inj_tag_i, wr_tag_i};

  for (genvar b = 0; b < 2; b++) begin : g_wword
    assign dat_wword[b] = {
      (^wr_data_i[b][63:32]) ^ wr_inj_dat_i[b][1],
      (^wr_data_i[b][31:0]) ^ wr_inj_dat_i[b][0],
      wr_data_i[b]
    };
  end

  // -----------------------------------------------------------------------------------------------
  // RAMs: tag [way][bank e/o], data [way][bank 0/1]
  // -----------------------------------------------------------------------------------------------
  logic [IC_WAYS-1:0][1:0][TagBits-1:0] tag_rdata;
  logic [IC_WAYS-1:0][1:0][DatBits-1:0] dat_rdata;

  for (genvar w = 0; w < IC_WAYS; w++) begin : g_way
    for (genvar b = 0; b < 2; b++) begin : g_bank
      logic                tag_req;
      logic                tag_we;
      logic [TagAddrW-1:0] tag_addr;
      logic                dat_req;
      logic                dat_we;
      logic [DatAddrW-1:0] dat_addr;

      assign tag_we   = wr_i && (wr_way_i == 1'(w)) && !wr_half_i && (wr_set_i[0] == 1'(b));
      assign tag_req  = rd_i || tag_we;
      assign tag_addr = tag_we ? wr_set_i[IdxW-1:1] : ((b == 1) ? tag_addr_o : tag_addr_e);
      assign dat_we   = wr_i && (wr_way_i == 1'(w));
      assign dat_req  = rd_i || dat_we;
      assign dat_addr = dat_we ? {wr_set_i, wr_half_i} : ((b == 1) ? dat_addr_1 : dat_addr_0);

      od_ram_1p #(
          .Depth(TagWords),
          .Width(TagBits)
      ) u_tag (
          .clk_i  (clk_i),
          .req_i  (tag_req),
          .we_i   (tag_we),
          .addr_i (tag_addr),
          .wdata_i(tag_wword),
          .rdata_o(tag_rdata[w][b])
      );

      od_ram_1p #(
          .Depth(DatWords),
          .Width(DatBits)
      ) u_dat (
          .clk_i  (clk_i),
          .req_i  (dat_req),
          .we_i   (dat_we),
          .addr_i (dat_addr),
          .wdata_i(dat_wword[b]),
          .rdata_o(dat_rdata[w][b])
      );
    end
  end

  // -----------------------------------------------------------------------------------------------
  // L2 routing and parity checks (even parity: a good word XORs to 0)
  // -----------------------------------------------------------------------------------------------
  for (genvar w = 0; w < IC_WAYS; w++) begin : g_out
    logic [TagBits-1:0] cur;
    logic [TagBits-1:0] nxt;
    logic [DatBits-1:0] da;
    logic [DatBits-1:0] db;

    assign cur                = set_odd_q ? tag_rdata[w][1] : tag_rdata[w][0];
    assign nxt                = set_odd_q ? tag_rdata[w][0] : tag_rdata[w][1];
    assign da                 = pos_odd_q ? dat_rdata[w][1] : dat_rdata[w][0];
    assign db                 = pos_odd_q ? dat_rdata[w][0] : dat_rdata[w][1];

    assign tag_cur_o[w]       = cur[TagW-1:0];
    assign tag_cur_par_o[w]   = cur[TagW];
    assign tag_cur_perr_o[w]  = ^cur;
    assign tag_nxt_o[w]       = nxt[TagW-1:0];
    assign tag_nxt_perr_o[w]  = ^nxt;
    assign dat_a_o[w]         = da[63:0];
    assign dat_a_par_o[w]     = da[65:64];
    assign dat_a_perr_o[w][0] = (^da[31:0]) ^ da[64];
    assign dat_a_perr_o[w][1] = (^da[63:32]) ^ da[65];
    assign dat_b_o[w]         = db[63:0];
    assign dat_b_perr_o[w][0] = (^db[31:0]) ^ db[64];
    assign dat_b_perr_o[w][1] = (^db[63:32]) ^ db[65];
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_rd_wr_excl :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rd_i && wr_i))
  else $error("od_icache_arrays: read and write in one cycle");
`endif

endmodule
