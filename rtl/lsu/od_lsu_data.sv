// od_lsu_data: E2 load data path of the load-store unit.
// Function: per loaded word (the lower and upper word of the X or single access and of the Y half
// of the dual load) the store-buffer lookup key, the W store compare and the byte merge over the
// RAM word (youngest source first: the store in W, then the buffer); the halfword assembly of a
// 32-bit load ({upper word halfword at A2[1], lower word halfword at A[1]}), the alignment and
// extension of the other loads. A load with a second read keeps its first-cycle results and takes
// the upper halfword of the half with the second read in its data cycle. The result is captured
// in its data cycle when E2 does not advance, so later drains, commits or reads of other
// requesters cannot change it.
// Latency: combinational from the read data to rdata_*_o; the registers hold results in E2.
// Handshakes: none. Every compare uses registered values (E2 addresses, the W store, the buffer
// entries); the only late inputs are the RAM words, through the bank select and the byte merge.
// The registers are datapath registers without reset; rst_ni only disables the assertions
// (the E2 flags that qualify them are random before the first reset edge).
module od_lsu_data
  import od_pkg::*;
  import od_tcm_pkg::*;
#(
    parameter  od_pkg::od_cfg_t Cfg     = od_pkg::OD_CFG_NPU_CONTROL,
    localparam int unsigned     NumLkup = 4,
    localparam int unsigned     HiW     = XLEN - TCM_AW
) (
    input  logic                                clk_i,           // clock
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                rst_ni,          // reset (assertions only)
    /* verilator lint_on UNUSEDSIGNAL */
    // E2 record (E2 registers of od_lsu)
    input  od_region_e                          region_i,        // region of the access
    input  logic                                dual_i,          // dual X/Y load
    input  logic                                ld32_i,          // 32-bit load
    input  logic         [        1:0]          size_i,          // size of a sub-word load
    input  logic                                uns_i,           // zero extension
    input  word_t                               addr_x_i,        // access address
    input  word_t                               addr_x2_i,       // its upper halfword
    input  word_t                               addr_y_i,        // Y half
    input  word_t                               addr_y2_i,       // its upper halfword
    input  logic                                first_i,         // first E2 cycle
    input  logic                                sec_i,           // the load has a 2nd read
    input  logic                                sec_x_i,         // ... for the X result
    input  logic                                sec_y_i,         // ... for the Y result
    input  logic                                capture_i,       // data cycle, E2 held
    input  logic                                done_i,          // result captured
    // Read data of this cycle
    input  word_t                               xd_lo_i,         // X DTCM lower word
    input  word_t                               xd_hi_i,         // X DTCM upper word
    input  word_t                               yd_lo_i,         // Y DTCM lower word
    input  word_t                               yd_hi_i,         // Y DTCM upper word
    input  word_t                               itcm_word_i,     // data-side ITCM word
    input  word_t                               axi_word_i,      // AXI beat word
    input  word_t                               periph_word_i,   // register port word
    // The store in W (od_lsu W register)
    input  logic                                w_st_i,          // a committing store
    input  logic                                w_ext_i,         // ... to AXI space
    input  od_sb_entry_t                        w_entry_i,       // its entry
    // Store-buffer lookups
    output od_tcm_e      [NumLkup-1:0]          lkup_tcm_o,      // TCM of each word
    output tcm_addr_t    [NumLkup-1:0]          lkup_addr_o,     // its offset
    output logic         [NumLkup-1:0]          lkup_ext_o,      // AXI-space word
    output logic         [NumLkup-1:0][HiW-1:0] lkup_addr_hi_o,  // upper bits
    input  logic         [NumLkup-1:0][    3:0] lkup_be_i,       // bytes the buffer holds
    input  word_t        [NumLkup-1:0]          lkup_data_i,     // youngest buffered bytes
    // Results
    output word_t                               rdata_x_o,       // X or single load data
    output word_t                               rdata_y_o        // Y half
);

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_lsu_data: illegal configuration");
  end

  // Lookup ports: the lower and upper word of the X or single access and of the Y half
  localparam int unsigned LK_XL = 0;
  localparam int unsigned LK_YL = 1;
  localparam int unsigned LK_XU = 2;
  localparam int unsigned LK_YU = 3;

  function automatic word_t merge_bytes(word_t ram, logic [3:0] be, word_t fwd);
    word_t r;
    for (int unsigned k = 0; k < 4; k++) begin
      r[8*k+:8] = be[k] ? fwd[8*k+:8] : ram[8*k+:8];
    end
    return r;
  endfunction

  function automatic word_t load_extend(word_t w, logic [1:0] off, logic [1:0] size, logic uns);
    word_t sh;
    sh = w >> {off, 3'b000};
    case (size)
      2'd0:    return uns ? {24'b0, sh[7:0]} : {{24{sh[7]}}, sh[7:0]};
      2'd1:    return uns ? {16'b0, sh[15:0]} : {{16{sh[15]}}, sh[15:0]};
      default: return sh;
    endcase
  endfunction

  // Halfword of a word selected by address bit 1
  function automatic logic [15:0] half_of(word_t w, logic sel);
    return sel ? w[31:16] : w[15:0];
  endfunction

  // -----------------------------------------------------------------------------------------------
  // RAM words and lookup keys. A core-local load looks up as an AXI-space word with its full
  // address, which no buffer entry can hold (core-local stores never enter the buffer), so it
  // forwards nothing without a gate on the lookup output. The upper word of an access outside
  // the DTCMs is its lower word (its upper-halfword address is in the same word).
  // -----------------------------------------------------------------------------------------------
  word_t [NumLkup-1:0] raw;

  always_comb begin
    case (region_i)
      REGION_ITCM:   raw[LK_XL] = itcm_word_i;
      REGION_YDTCM:  raw[LK_XL] = yd_lo_i;
      REGION_XDTCM:  raw[LK_XL] = xd_lo_i;
      REGION_PERIPH: raw[LK_XL] = periph_word_i;
      REGION_AXI:    raw[LK_XL] = axi_word_i;
      default:       raw[LK_XL] = xd_lo_i;
    endcase
    case (region_i)
      REGION_YDTCM: raw[LK_XU] = yd_hi_i;
      REGION_XDTCM: raw[LK_XU] = xd_hi_i;
      default:      raw[LK_XU] = raw[LK_XL];
    endcase
    raw[LK_YL] = yd_lo_i;
    raw[LK_YU] = yd_hi_i;
  end

  always_comb begin
    lkup_tcm_o[LK_XL]     = region_tcm(region_i);
    lkup_addr_o[LK_XL]    = sb_off(Cfg, addr_x_i, region_i);
    lkup_ext_o[LK_XL]     = (region_i == REGION_AXI) | (region_i == REGION_PERIPH);
    lkup_addr_hi_o[LK_XL] = addr_x_i[XLEN-1:TCM_AW];
    lkup_tcm_o[LK_XU]     = region_tcm(region_i);
    lkup_addr_o[LK_XU]    = sb_off(Cfg, addr_x2_i, region_i);
    lkup_ext_o[LK_XU]     = lkup_ext_o[LK_XL];
    lkup_addr_hi_o[LK_XU] = addr_x2_i[XLEN-1:TCM_AW];
    lkup_tcm_o[LK_YL]     = TCM_YDTCM;
    lkup_addr_o[LK_YL]    = tcm_off(Cfg, addr_y_i, TCM_YDTCM);
    lkup_ext_o[LK_YL]     = 1'b0;
    lkup_addr_hi_o[LK_YL] = '0;
    lkup_tcm_o[LK_YU]     = TCM_YDTCM;
    lkup_addr_o[LK_YU]    = tcm_off(Cfg, addr_y2_i, TCM_YDTCM);
    lkup_ext_o[LK_YU]     = 1'b0;
    lkup_addr_hi_o[LK_YU] = '0;
  end

  // -----------------------------------------------------------------------------------------------
  // Forwarding and merge. The W store forwards to a core-local load neither: its lookup TCM and
  // offset could equal an X DTCM store's (the mask is on registered operands, off the lookup
  // path).
  // -----------------------------------------------------------------------------------------------
  logic  [NumLkup-1:0]      fwd_ok;
  logic  [NumLkup-1:0]      w_match;  // the W store writes the word
  logic  [NumLkup-1:0][3:0] fwd_be;
  word_t [NumLkup-1:0]      fwd_data;
  word_t [NumLkup-1:0]      mrg;  // merged words

  assign fwd_ok[LK_XL] = (region_i != REGION_PERIPH);
  assign fwd_ok[LK_XU] = (region_i != REGION_PERIPH);
  assign fwd_ok[LK_YL] = 1'b1;
  assign fwd_ok[LK_YU] = 1'b1;

  always_comb begin
    for (int unsigned p = 0; p < NumLkup; p++) begin
      w_match[p]  = w_st_i & ~w_ext_i & (w_entry_i.tcm == lkup_tcm_o[p]) &
                    (w_entry_i.addr[TCM_AW-1:2] == lkup_addr_o[p][TCM_AW-1:2]) & fwd_ok[p];
      fwd_be[p] = lkup_be_i[p] | (w_match[p] ? w_entry_i.be : 4'b0000);
      fwd_data[p] =
          merge_bytes(lkup_data_i[p], w_match[p] ? w_entry_i.be : 4'b0000, w_entry_i.data);
      mrg[p] = merge_bytes(raw[p], fwd_be[p], fwd_data[p]);
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Results: assembly, extension, the second read's upper halfword, hold registers
  // -----------------------------------------------------------------------------------------------
  word_t asm_x;  // 32-bit load: {upper word halfword, lower word halfword}
  word_t asm_y;
  word_t now_x;
  word_t res_x;
  word_t res_y;
  word_t first_x_q;  // results of the first E2 cycle of a load with a second read
  word_t first_y_q;
  word_t hold_x_q;  // captured results while E2 is held
  word_t hold_y_q;

  assign asm_x = {half_of(mrg[LK_XU], addr_x2_i[1]), half_of(mrg[LK_XL], addr_x_i[1])};
  assign asm_y = {half_of(mrg[LK_YU], addr_y2_i[1]), half_of(mrg[LK_YL], addr_y_i[1])};
  assign now_x = ld32_i ? asm_x : load_extend(mrg[LK_XL], addr_x_i[1:0], size_i, uns_i);

  always_comb begin
    res_x = now_x;
    res_y = asm_y;
    if (sec_i) begin
      res_x = sec_x_i ? {asm_x[31:16], first_x_q[15:0]} : first_x_q;
      res_y = (dual_i && sec_y_i) ? {asm_y[31:16], first_y_q[15:0]} : first_y_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (first_i && sec_i) begin
      first_x_q <= now_x;
      first_y_q <= asm_y;
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture_i) begin
      hold_x_q <= res_x;
      hold_y_q <= res_y;
    end
  end

  assign rdata_x_o = done_i ? hold_x_q : res_x;
  assign rdata_y_o = done_i ? hold_y_q : res_y;

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // A second read belongs to a 32-bit load, and its first-cycle results are in place.
  a_sec_ld32 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sec_i |-> ld32_i)
  else $error("od_lsu_data: second read for a load that is not a 32-bit load");

  // Outside the DTCMs the upper-halfword address is in the word of the access address.
  a_hi_same_word :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    first_i && (region_i != REGION_XDTCM) && (region_i != REGION_YDTCM) |->
        (addr_x2_i[XLEN-1:2] == addr_x_i[XLEN-1:2])
  )
  else $error("od_lsu_data: upper word outside a DTCM differs from the lower word");
`endif

endmodule
