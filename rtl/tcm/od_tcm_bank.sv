// od_tcm_bank: controller of one TCM bank behind a one-port RAM without write mask, with SECDED.
// Function: reads and full-word writes take one bank cycle. A partial write (not every byte
// enable set) is a read-modify-write: the word is read in the grant cycle and merged in the
// next cycle (merge), where it is written at once if no request is presented, else kept in a
// write-back buffer of HoldN words that are written in later cycles without a request. Reads
// of a buffered word return it (bypass); a full write of a buffered word drops it; a partial
// write of a buffered word merges into it. busy_o (registered) is set while a word is held.
// ECC (doc/tcm.rst, ECC): od_ecc_enc on the RAM write data (per 32-bit code word), od_ecc_dec
// on the RAM read data: reads return the corrected word in line with err for uncorrectable
// halves; a corrected read is scrubbed through the buffer when the bank holds nothing and the
// arbiter does not hold scrubs (scrub_hold_i); the merge uses the corrected base (an
// uncorrectable base: the drain's word is written poisoned, a slave or debug write is dropped
// with err); evt_o reports every error; inj_i flips bits of the next RAM write; the
// initialization engine writes zero words (boot_init_i after reset, init_start_i) and sets
// init_busy_o, while which the arbiter presents nothing.
// Latency: read data (rsp_o.rvalid, rdata, err) in the cycle after the read request. A read
// with lb_hit_i (fetch hit the loop buffer) is a request like any other but reads no RAM.
// Handshakes: none; the arbiter presents at most one request per cycle and obeys busy_o.
// The bank reads only the RAM-index bits of req_i.addr (the bank-select and byte bits are the
// arbiter's): the waiver covers the port list.
/* verilator lint_off UNUSEDSIGNAL */
module od_tcm_bank
  import od_tcm_pkg::*;
#(
    parameter od_pkg::od_cfg_t     Cfg   = od_pkg::OD_CFG_NPU_CONTROL,
    parameter od_tcm_pkg::od_tcm_e Tcm   = od_tcm_pkg::TCM_XDTCM,
    parameter type                 req_t = od_tcm_pkg::od_dtcm_req_t,
    parameter type                 rsp_t = od_tcm_pkg::od_dtcm_rsp_t
) (
    // Clock and reset
    input logic clk_i,  // clock
    input logic rst_ni,  // asynchronous reset, active low
    // Request from the arbiter
    input req_t req_i,  // selected request; the bank-select bit of addr is ignored
    input od_tcm_src_e src_i,  // its requester
    input logic lb_hit_i,  // the read is a loop-buffer hit: the RAM is not read (ITCM)
    output logic busy_o,  // registered: a held word is not yet written to the RAM
    input logic scrub_hold_i,  // a candidate of the bank is near: make no scrub
    // Read response
    output rsp_t rsp_o,  // rvalid, rdata and err in the cycle after a read
    // ECC control and status (od_tcm_ecc)
    input logic chk_en_i,  // check enable of the TCM
    input od_tcm_inj_t inj_i,  // injection armed for this bank
    output logic inj_used_o,  // the injection was applied to this cycle's RAM write
    input logic init_start_i,  // start the initialization engine (command)
    input logic boot_init_i,  // ecc_init_i: initialize after reset release
    output logic init_busy_o,  // the engine runs: present no request
    output od_tcm_ecc_evt_t evt_o  // errors seen this cycle
);
  /* verilator lint_on UNUSEDSIGNAL */

  // -----------------------------------------------------------------------------------------------
  // Geometry and parameter checks
  // -----------------------------------------------------------------------------------------------
  localparam bit EccOn = Cfg.ecc_en;
  localparam int unsigned DataW = tcm_data_w(Tcm);
  localparam int unsigned BeW = DataW / 8;
  localparam int unsigned CheckW = tcm_check_w(Tcm);
  localparam int unsigned NCw = DataW / ECC_DATA_W;  // code words per bank word
  localparam int unsigned RamW = DataW + CheckW;
  localparam int unsigned Depth = tcm_bank_words(Cfg, Tcm);
  localparam int unsigned IdxW = $clog2(Depth);
  localparam int unsigned IdxLsb = tcm_bank_bit(Tcm) + 1;
  localparam int unsigned ReqW = 2 + TCM_AW + BeW + DataW;
  localparam int unsigned RspW = 1 + DataW + NCw;
  localparam int unsigned ReqBits = $bits(req_t);
  localparam int unsigned RspBits = $bits(rsp_t);
  localparam int unsigned HoldN = 2;  // words the bank can keep unwritten
  localparam int unsigned CntW = $clog2(HoldN + 2);

  if (!od_pkg::is_pow2(tcm_bytes(Cfg, Tcm))) begin : g_check_size
    $error("od_tcm_bank: TCM size must be a power of two");
  end
  if (Depth < 2) begin : g_check_depth
    $error("od_tcm_bank: a bank needs at least two words");
  end
  if (IdxLsb + IdxW > TCM_AW) begin : g_check_aw
    $error("od_tcm_bank: TCM larger than the request offset field");
  end
  if (ReqBits != ReqW) begin : g_check_req
    $error("od_tcm_bank: req_t does not match the bank word width");
  end
  if (RspBits != RspW) begin : g_check_rsp
    $error("od_tcm_bank: rsp_t does not match the bank word width");
  end
  if ((HoldN < 1) || (HoldN > 4)) begin : g_check_hold
    $error("od_tcm_bank: the write-back buffer holds 1 to 4 words");
  end
  if ((NCw * ECC_DATA_W != DataW) || (NCw * ECC_CHECK_W != CheckW) || (NCw > 2)) begin : g_check_cw
    $error("od_tcm_bank: a bank word must be one or two 32-bit code words");
  end

  typedef logic [IdxW-1:0] idx_t;
  typedef logic [DataW-1:0] word_t;
  typedef logic [HoldN-1:0] hold_sel_t;
  typedef logic [NCw-1:0] cw_sel_t;  // one bit per code word

  // -----------------------------------------------------------------------------------------------
  // State
  // -----------------------------------------------------------------------------------------------
  // Merge: a partial write read its word last cycle; the RAM output is that word.
  logic                    merge_q;
  idx_t                    mrg_idx_q;  // its word
  logic        [  BeW-1:0] mrg_be_q;  // its byte enables
  word_t                   mrg_data_q;  // its data
  od_tcm_src_e             mrg_src_q;  // its requester
  // Write-back buffer: merged or scrubbed words not yet written to the RAM
  hold_sel_t               hv_q;  // valid
  idx_t        [HoldN-1:0] hidx_q;
  word_t       [HoldN-1:0] hdata_q;
  cw_sel_t     [HoldN-1:0] hpois_q;  // code words to be written poisoned
  // Read response
  logic                    rvalid_q;  // a read was done in the previous cycle
  logic                    byp_q;  // that read returns a buffer word
  hold_sel_t               byp_sel_q;  // ... this one (one-hot)
  idx_t                    rd_idx_q;  // its word
  od_tcm_src_e             rd_src_q;  // its requester
  // Initialization engine
  logic                    boot_q;  // first cycle after reset release
  logic                    init_q;  // the engine runs (after its first cycle)
  idx_t                    init_idx_q;  // word it writes

  // -----------------------------------------------------------------------------------------------
  // Request decode
  // -----------------------------------------------------------------------------------------------
  idx_t                    req_idx;
  logic                    req_rd;  // read
  logic                    req_full_wr;  // write of the whole word
  logic                    req_part_wr;  // partial write: read now, merge next cycle

  // A loop-buffer hit is a request like any read for every decision of the bank (merge and
  // write-back cycles, scrub); it only leaves the RAM unread and gives no response.
  logic                    ram_rd;  // the RAM reads the requested word

  assign req_idx     = req_i.addr[IdxLsb+:IdxW];
  assign req_rd      = req_i.valid & ~req_i.we;
  assign ram_rd      = req_rd & ~lb_hit_i;
  assign req_full_wr = req_i.valid & req_i.we & (&req_i.be);
  assign req_part_wr = req_i.valid & req_i.we & ~(&req_i.be);

  // Occupancy: buffer words plus the merge in progress, from registers
  logic [CntW-1:0] occ;

  always_comb begin
    occ = CntW'(merge_q);
    for (int unsigned k = 0; k < HoldN; k++) begin
      occ = occ + CntW'(hv_q[k]);
    end
  end

  assign busy_o = (occ != '0);

  // -----------------------------------------------------------------------------------------------
  // Initialization engine: index k in cycle k after reset (boot) or in cycle c + 1 + k after a
  // command of cycle c; the arbiter presents nothing while it runs
  // -----------------------------------------------------------------------------------------------
  logic init_boot;  // the boot initialization writes word 0 in this cycle
  logic init_run;  // the engine writes a word in this cycle
  idx_t init_idx;  // ... this one
  logic init_last;  // ... the last one

  assign init_boot   = boot_q & boot_init_i;
  assign init_run    = init_q | init_boot;
  assign init_idx    = init_q ? init_idx_q : '0;
  assign init_last   = init_run & (init_idx == idx_t'(Depth - 1));
  assign init_busy_o = init_run;

  // -----------------------------------------------------------------------------------------------
  // Decode of the RAM read data (valid in the cycle after a RAM read)
  // -----------------------------------------------------------------------------------------------
  logic     [RamW-1:0] ram_rdata;
  word_t               dec_data;  // corrected word
  cw_sel_t             dec_ce;  // per code word: corrected
  cw_sel_t             dec_ue;  // per code word: uncorrectable
  ecc_syn_t [ NCw-1:0] dec_syn;

  for (genvar k = 0; k < NCw; k++) begin : g_dec
    od_ecc_dec #(
        .Enable(EccOn)
    ) u_dec (
        .cw_i  (ram_rdata[ECC_CW_W*k+:ECC_CW_W]),
        .en_i  (chk_en_i),
        .data_o(dec_data[ECC_DATA_W*k+:ECC_DATA_W]),
        .ce_o  (dec_ce[k]),
        .ue_o  (dec_ue[k]),
        .syn_o (dec_syn[k])
    );
  end

  // -----------------------------------------------------------------------------------------------
  // Merge: enabled bytes from the write, the others from the buffered word or the corrected RAM
  // word. An uncorrectable RAM base: a drain merge keeps those code words poisoned, a slave or
  // debug merge is dropped (nothing written, err on the response).
  // -----------------------------------------------------------------------------------------------
  hold_sel_t mrg_hit;  // buffer word of the merging write (at most one)
  word_t     mrg_base;  // word the partial write applies to
  cw_sel_t   mrg_base_ue;  // code words of the base that are uncorrectable
  cw_sel_t   mrg_pois;  // code words of the merged word to be written poisoned
  logic      mrg_err;  // the base is uncorrectable somewhere
  logic      mrg_cut;  // ... and the write is not the drain's: drop it
  word_t     merge_word;

  always_comb begin
    mrg_base    = dec_data;
    mrg_base_ue = dec_ue;
    for (int unsigned k = 0; k < HoldN; k++) begin
      mrg_hit[k] = hv_q[k] & (hidx_q[k] == mrg_idx_q);
      if (mrg_hit[k]) begin
        mrg_base    = hdata_q[k];
        mrg_base_ue = hpois_q[k];
      end
    end
    for (int unsigned k = 0; k < BeW; k++) begin
      merge_word[8*k+:8] = mrg_be_q[k] ? mrg_data_q[8*k+:8] : mrg_base[8*k+:8];
    end
  end

  assign mrg_err  = merge_q & (|mrg_base_ue);
  assign mrg_cut  = mrg_err & (mrg_src_q != TCM_SRC_DRAIN);
  assign mrg_pois = mrg_base_ue;

  // -----------------------------------------------------------------------------------------------
  // Scrub: a RAM read that was corrected (no uncorrectable half) puts the corrected word into the
  // buffer when the bank holds nothing, no write is presented in this cycle and the arbiter does
  // not hold scrubs (a candidate of the bank is near its limit: the word would add to its need)
  // -----------------------------------------------------------------------------------------------
  logic rd_ram;  // the read of last cycle returns the RAM word
  logic scrub;  // the corrected word enters the buffer now

  assign rd_ram = rvalid_q & ~byp_q;
  assign scrub = rd_ram & (|dec_ce) & ~(|dec_ue) & (occ == '0) & ~(req_i.valid & req_i.we) &
      ~scrub_hold_i & ~init_run;

  // -----------------------------------------------------------------------------------------------
  // Where the merged word goes, and which buffer word is written back
  // -----------------------------------------------------------------------------------------------
  // With a request in the merge cycle the RAM port is taken: the merged word updates its buffer
  // word, or takes a free one (the arbiter keeps the merge and the buffer at most HoldN words,
  // so one is free). Without a request it is written now. A full write of the same word in the
  // merge cycle replaces it. A cycle with neither a request nor a merge writes back the lowest
  // buffer word. The initialization engine takes the port and drops the merge and the buffer.
  logic      mrg_drop;  // the merged word is not written: a full write of it, or cut
  logic      mrg_wr;  // the merged word is written to the RAM now
  logic      mrg_keep;  // the merged word stays in the buffer
  hold_sel_t free_sel;  // lowest free buffer word (one-hot)
  hold_sel_t put_sel;  // buffer word that takes the merged word
  hold_sel_t wb_sel;  // buffer word written back now (one-hot)
  logic      wb_wr;  // a buffer word is written back now

  logic      mrg_over;  // a full write of the merging word replaces it

  assign mrg_over = merge_q & req_full_wr & (req_idx == mrg_idx_q);
  assign mrg_drop = mrg_over | mrg_cut;
  assign mrg_wr   = merge_q & ~req_i.valid & ~mrg_cut & ~init_run;
  assign mrg_keep = merge_q & req_i.valid & ~mrg_drop & ~init_run;
  assign wb_wr    = ~merge_q & ~req_i.valid & (|hv_q) & ~init_run;

  // Lowest set bit of v, one-hot (0 when v is 0)
  function automatic hold_sel_t lowest_one(hold_sel_t v);
    return v & (~v + hold_sel_t'(1));
  endfunction

  assign free_sel = lowest_one(~hv_q);
  assign wb_sel   = lowest_one(hv_q);
  assign put_sel  = (|mrg_hit) ? mrg_hit : free_sel;

  word_t   wb_data;
  idx_t    wb_idx;
  cw_sel_t wb_pois;

  always_comb begin
    wb_data = '0;
    wb_idx  = '0;
    wb_pois = '0;
    for (int unsigned k = 0; k < HoldN; k++) begin
      if (wb_sel[k]) begin
        wb_data = hdata_q[k];
        wb_idx  = hidx_q[k];
        wb_pois = hpois_q[k];
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Buffer next state
  // -----------------------------------------------------------------------------------------------
  // Per word: taken by the kept merged word or the scrub; dropped when written back, when the
  // merged word of the same index is written directly, when a full write replaces it, and by the
  // initialization engine (a cut merge leaves its base word as it is).
  hold_sel_t hv_d;
  hold_sel_t h_load;  // buffer word takes the merged word
  hold_sel_t s_load;  // buffer word takes the scrubbed word

  always_comb begin
    for (int unsigned k = 0; k < HoldN; k++) begin
      h_load[k] = mrg_keep & put_sel[k];
      s_load[k] = scrub & free_sel[k];
      hv_d[k]   = hv_q[k];
      if (wb_wr && wb_sel[k]) begin
        hv_d[k] = 1'b0;
      end
      if ((mrg_wr || mrg_over) && mrg_hit[k]) begin
        hv_d[k] = 1'b0;
      end
      if (req_full_wr && hv_q[k] && (hidx_q[k] == req_idx)) begin
        hv_d[k] = 1'b0;
      end
      if (h_load[k] || s_load[k]) begin
        hv_d[k] = 1'b1;
      end
      if (init_run) begin
        hv_d[k] = 1'b0;
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // RAM port: the word to write, encoded per code word, poisoned where marked, with the armed
  // injection
  // -----------------------------------------------------------------------------------------------
  logic               ram_req;
  logic               ram_we;
  idx_t               ram_addr;
  logic    [RamW-1:0] ram_wdata;
  word_t              ram_wword;
  cw_sel_t            ram_wpois;

  // The initialization engine owns the port; otherwise a request always wins it and the merge
  // and the buffer use cycles without one.
  assign ram_req    = init_run | (req_i.valid & ~lb_hit_i) | mrg_wr | wb_wr;
  assign ram_we     = init_run | mrg_wr | wb_wr | req_full_wr;
  assign ram_addr   = init_run ? init_idx : (mrg_wr ? mrg_idx_q : (wb_wr ? wb_idx : req_idx));
  assign ram_wword  = init_run ? '0 : (mrg_wr ? merge_word : (wb_wr ? wb_data : req_i.wdata));
  assign ram_wpois  = init_run ? '0 : (mrg_wr ? mrg_pois : (wb_wr ? wb_pois : '0));
  assign inj_used_o = ram_req & ram_we & inj_i.valid;

  for (genvar k = 0; k < NCw; k++) begin : g_enc
    ecc_syn_t check;
    ecc_cw_t  inj;  // flip mask applied to this code word

    od_ecc_enc #(
        .Enable(EccOn)
    ) u_enc (
        .data_i (ram_wword[ECC_DATA_W*k+:ECC_DATA_W]),
        .check_o(check)
    );

    assign inj = (inj_i.valid && ((NCw == 1) || (inj_i.half == 1'(k)))) ? inj_i.mask : '0;
    assign ram_wdata[ECC_CW_W*k+:ECC_CW_W] = inj ^ {
        check ^ (ram_wpois[k] ? ECC_POISON : ecc_syn_t'(0)), ram_wword[ECC_DATA_W*k+:ECC_DATA_W]
    };
  end

  od_ram_1p #(
      .Depth(Depth),
      .Width(RamW)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // -----------------------------------------------------------------------------------------------
  // Read bypass: a read of a word in the buffer, or of the word merging in this cycle (which is
  // in the buffer from the next cycle, since the read takes the RAM port), returns that word
  // -----------------------------------------------------------------------------------------------
  hold_sel_t rd_hit;

  always_comb begin
    for (int unsigned k = 0; k < HoldN; k++) begin
      rd_hit[k] = (hv_q[k] & (hidx_q[k] == req_idx) & ~(merge_q & (mrg_idx_q == req_idx))) |
                  (merge_q & (mrg_idx_q == req_idx) & put_sel[k]);
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Registers
  // -----------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_q  <= 1'b0;
      hv_q     <= '0;
      rvalid_q <= 1'b0;
      byp_q    <= 1'b0;
    end else begin
      merge_q  <= req_part_wr & ~init_run;
      hv_q     <= hv_d;
      rvalid_q <= ram_rd;
      byp_q    <= ram_rd & (|rd_hit);
    end
  end

  // Initialization engine: the boot flag, the run flag, and the index (counter with enable)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boot_q <= 1'b1;
      init_q <= 1'b0;
    end else begin
      boot_q <= 1'b0;
      init_q <= (init_run & ~init_last) | (init_start_i & ~init_run);
    end
  end

  always_ff @(posedge clk_i) begin
    if (init_run || init_start_i) begin
      init_idx_q <= init_run ? init_idx + idx_t'(1) : '0;
    end
  end

  // Partial write in merge: captured when the bank accepts it
  always_ff @(posedge clk_i) begin
    if (req_part_wr) begin
      mrg_idx_q  <= req_idx;
      mrg_be_q   <= req_i.be;
      mrg_data_q <= req_i.wdata;
      mrg_src_q  <= src_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ram_rd) begin
      byp_sel_q <= rd_hit;
      rd_idx_q  <= req_idx;
      rd_src_q  <= src_i;
    end
  end

  for (genvar k = 0; k < HoldN; k++) begin : g_hold
    always_ff @(posedge clk_i) begin
      if (h_load[k]) begin
        hidx_q[k]  <= mrg_idx_q;
        hdata_q[k] <= merge_word;
        hpois_q[k] <= mrg_pois;
      end else if (s_load[k]) begin
        hidx_q[k]  <= rd_idx_q;
        hdata_q[k] <= dec_data;
        hpois_q[k] <= '0;
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Read response: the bypass word carries its poison marks as err
  // -----------------------------------------------------------------------------------------------
  word_t   byp_word;
  cw_sel_t byp_pois;

  always_comb begin
    byp_word = '0;
    byp_pois = '0;
    for (int unsigned k = 0; k < HoldN; k++) begin
      if (byp_sel_q[k]) begin
        byp_word = hdata_q[k];
        byp_pois = hpois_q[k];
      end
    end
    rsp_o        = '0;
    rsp_o.rvalid = rvalid_q;
    rsp_o.rdata  = byp_q ? byp_word : dec_data;
    if (rvalid_q) begin
      rsp_o.err = byp_q ? byp_pois : dec_ue;
    end else if (merge_q) begin
      rsp_o.err = mrg_base_ue;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Error report: the RAM words decoded this cycle (a read's or a merge's)
  // -----------------------------------------------------------------------------------------------
  logic    chk_rd;  // a RAM word of last cycle's read or partial write is decoded now
  cw_sel_t rep_ce;
  cw_sel_t rep_ue;
  logic    rep_half;  // the code word reported: the first uncorrectable, else the first corrected

  assign chk_rd = rd_ram | (merge_q & ~(|mrg_hit));
  assign rep_ce = chk_rd ? dec_ce : '0;
  assign rep_ue = chk_rd ? dec_ue : '0;

  always_comb begin
    rep_half = 1'b0;
    if (NCw > 1) begin
      rep_half = (rep_ue != '0) ? ~rep_ue[0] : ~rep_ce[0];
    end
  end

  always_comb begin
    evt_o       = '0;
    evt_o.ce_n  = 2'($countones(rep_ce));
    evt_o.ue_n  = 2'($countones(rep_ue));
    evt_o.half  = rep_half;
    evt_o.syn   = dec_syn[(NCw>1)?32'(rep_half) : 0];
    evt_o.idx   = rvalid_q ? tcm_addr_t'(rd_idx_q) : tcm_addr_t'(mrg_idx_q);
    evt_o.src   = rvalid_q ? rd_src_q : mrg_src_q;
    evt_o.merge = ~rvalid_q;
    if (!chk_rd) begin
      evt_o = '0;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  // No partial write is presented while the buffer has no room for its merged word.
  a_full_no_part :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (occ >= CntW'(HoldN)) |-> !req_part_wr)
  else $error("od_tcm_bank: partial write presented with the write-back buffer full");

  // A merged word that stays finds a buffer word.
  a_keep_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mrg_keep |-> $onehot(put_sel))
  else $error("od_tcm_bank: merged word without a free buffer word");

  // Every index is buffered at most once.
  for (genvar i = 0; i < HoldN; i++) begin : g_sva_uniq
    for (genvar j = i + 1; j < HoldN; j++) begin : g_pair
      a_hold_unique :
      assert property (
        @(posedge clk_i) disable iff (!rst_ni)
        !(hv_q[i] && hv_q[j] && (hidx_q[i] == hidx_q[j]))
      )
      else $error("od_tcm_bank: one word buffered twice");
    end
  end

  // A read returns at most one buffer word.
  a_bypass_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rd_hit))
  else $error("od_tcm_bank: read of a word buffered twice");

  // The offset lies inside the TCM region.
  a_addr_range :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    req_i.valid |-> (32'(req_i.addr) < tcm_bytes(
      Cfg, Tcm
  )))
  else $error("od_tcm_bank: offset beyond the TCM size");

  // Nothing is presented while the initialization engine owns the RAM port.
  a_init_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_run |-> !req_i.valid)
  else $error("od_tcm_bank: request presented during initialization");

  // A scrub takes a buffer word only when the bank holds nothing.
  a_scrub_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) scrub |-> (occ == '0) && $onehot(
      free_sel
  ))
  else $error("od_tcm_bank: scrub into an occupied buffer");

  // An uncorrectable read is never scrubbed.
  a_scrub_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni) scrub |-> (dec_ue == '0))
  else $error("od_tcm_bank: scrub of an uncorrectable word");

  // A partial write enters the merge in the next cycle.
  a_part_merge :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_part_wr |=> merge_q)
  else $error("od_tcm_bank: partial write did not enter the merge");

  // A loop-buffer hit comes only with a read request.
  a_lb_hit_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lb_hit_i |-> req_rd)
  else $error("od_tcm_bank: loop-buffer hit without a read request");

  // Control inputs are known.
  a_req_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      req_i.valid
  ) && (!req_i.valid || !$isunknown(
      {req_i.we, req_i.addr, req_i.be}
  )))
  else $error("od_tcm_bank: unknown request control");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
