// od_store_buffer: FIFO of Cfg.sb_entries committed stores with store-to-load forwarding.
// Function: a store enters when it leaves W with commit (push_i), so every entry is committed
// and nothing in the buffer is discarded by a flush. The head entry drains in order through the
// drain port of its TCM (an ITCM store is placed in its half of the 64-bit line with eight byte
// enables), or an AXI-space entry through the BIU store port, and leaves when that port is
// granted. An AXI-space entry keeps the low address bits in the entry's offset field and the bits
// above the TCM offset in addr_hi. NumLkup lookup ports (the words of a load in E2: the lower and
// upper word of the X/single access and of the Y half) return, per byte lane, whether an entry
// holds that byte and the byte of the youngest such entry; TCM lookups match TCM entries, AXI
// lookups AXI entries; all compares use registered values.
// Handshakes: push_i only when not full (the LSU's E1 store stall guarantees it); drain request
// valid while not empty and stable until granted.
// Latency: a pushed entry can forward and drain from the next cycle; count_o, full_o and empty_o
// are registered.
module od_store_buffer
  import od_pkg::*;
  import od_tcm_pkg::*;
#(
    parameter  od_pkg::od_cfg_t Cfg          = od_pkg::OD_CFG_NPU_CONTROL,
    parameter  type             itcm_req_t   = od_tcm_pkg::od_itcm_req_t,
    parameter  type             dtcm_req_t   = od_tcm_pkg::od_dtcm_req_t,
    parameter  type             biu_st_req_t = od_biu_pkg::od_biu_st_req_t,
    parameter  int unsigned     NumLkup      = 4,
    localparam int unsigned     N            = Cfg.sb_entries,
    localparam int unsigned     CntW         = $clog2(N + 1),
    localparam int unsigned     HiW          = 32 - TCM_AW
) (
    // Clock and reset
    input  logic                                clk_i,              // clock
    input  logic                                rst_ni,             // asynchronous reset, low
    // Store commit
    input  logic                                push_i,             // a store commits this cycle
    input  od_sb_entry_t                        push_entry_i,       // its entry
    input  logic                                push_ext_i,         // ... targets AXI space
    input  logic         [    HiW-1:0]          push_addr_hi_i,     // ... its bits above the offset
    // Status (registered)
    output logic         [   CntW-1:0]          count_o,            // entries held
    output logic                                full_o,             // count_o == N
    output logic                                empty_o,            // count_o == 0
    // Forwarding lookups, one per loaded word
    input  od_tcm_e      [NumLkup-1:0]          lkup_tcm_i,         // TCM of the loaded word
    input  tcm_addr_t    [NumLkup-1:0]          lkup_addr_i,        // offset of the loaded word
    input  logic         [NumLkup-1:0]          lkup_ext_i,         // the word is in AXI space
    input  logic         [NumLkup-1:0][HiW-1:0] lkup_addr_hi_i,     // its bits above the offset
    output logic         [NumLkup-1:0][    3:0] lkup_be_o,          // byte lanes held by the buffer
    output word_t        [NumLkup-1:0]          lkup_data_o,        // youngest buffered byte
    // Drain ports
    output itcm_req_t                           itcm_drain_req_o,   // head entry for the ITCM
    input  logic                                itcm_drain_gnt_i,   // accepted
    output dtcm_req_t                           xdtcm_drain_req_o,  // head entry for the X DTCM
    input  logic                                xdtcm_drain_gnt_i,  // accepted
    output dtcm_req_t                           ydtcm_drain_req_o,  // head entry for the Y DTCM
    input  logic                                ydtcm_drain_gnt_i,  // accepted
    output biu_st_req_t                         axi_drain_req_o,    // head entry for AXI space
    input  logic                                axi_drain_gnt_i     // accepted by the BIU
);


  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_store_buffer: illegal configuration");
  end
  if (!is_pow2(N) || (N < 2)) begin : g_check_entries
    $error("od_store_buffer: sb_entries must be a power of two, at least 2");
  end
  if (NumLkup < 1) begin : g_check_lkup
    $error("od_store_buffer: at least one lookup port");
  end

  localparam int unsigned PtrW = $clog2(N);
  localparam logic [CntW-1:0] CntFull = CntW'(N);
  localparam int unsigned WordLsb = 2;  // offset bit of the 32-bit word

  typedef logic [PtrW-1:0] ptr_t;

  // A buffered store: the TCM form, and for AXI space the address bits above the offset
  typedef struct packed {
    od_sb_entry_t   ent;      // TCM (unused for AXI), offset, byte enables, data
    logic           ext;      // AXI space
    logic [HiW-1:0] addr_hi;  // address bits [31:TCM_AW] of an AXI-space store
  } sb_ent_t;

  // -----------------------------------------------------------------------------------------------
  // State
  // -----------------------------------------------------------------------------------------------
  sb_ent_t [   N-1:0] entry_q;  // storage, written with an enable, not reset
  ptr_t               head_q;  // oldest entry
  ptr_t               tail_q;  // next free entry
  logic    [CntW-1:0] count_q;

  assign count_o = count_q;
  assign full_o  = (count_q == CntFull);
  assign empty_o = (count_q == '0);

  // -----------------------------------------------------------------------------------------------
  // Forwarding: per lookup port and byte lane, the youngest entry holding that byte
  // -----------------------------------------------------------------------------------------------
  // Entries are visited from the oldest to the youngest, so a younger match overrides an older
  // one. Every input of the compares is registered (entries, pointers, the E2 load address).
  always_comb begin
    for (int unsigned p = 0; p < NumLkup; p++) begin
      lkup_be_o[p]   = '0;
      lkup_data_o[p] = '0;
      for (int unsigned j = 0; j < N; j++) begin
        ptr_t    idx;
        sb_ent_t e;
        logic    region_hit;  // same TCM, or both in AXI space with the same upper bits
        logic    word_hit;
        idx = head_q + ptr_t'(j);
        e = entry_q[idx];
        region_hit = (e.ext == lkup_ext_i[p]) &&
                     (e.ext ? (e.addr_hi == lkup_addr_hi_i[p]) : (e.ent.tcm == lkup_tcm_i[p]));
        word_hit = (CntW'(j) < count_q) && region_hit &&
                   (e.ent.addr[TCM_AW-1:WordLsb] == lkup_addr_i[p][TCM_AW-1:WordLsb]);
        for (int unsigned k = 0; k < DTCM_BE_W; k++) begin
          if (word_hit && e.ent.be[k]) begin
            lkup_be_o[p][k]        = 1'b1;
            lkup_data_o[p][8*k+:8] = e.ent.data[8*k+:8];
          end
        end
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Drain of the head entry
  // -----------------------------------------------------------------------------------------------
  sb_ent_t      hent;
  od_sb_entry_t head;
  logic         head_valid;
  logic         head_tcm;  // the head entry drains to a TCM
  logic         pop;

  assign hent       = entry_q[head_q];
  assign head       = hent.ent;
  assign head_valid = (count_q != '0);
  assign head_tcm   = head_valid & ~hent.ext;

  always_comb begin
    itcm_drain_req_o        = '0;
    itcm_drain_req_o.valid  = head_tcm & (head.tcm == TCM_ITCM);
    itcm_drain_req_o.we     = 1'b1;
    itcm_drain_req_o.addr   = {head.addr[TCM_AW-1:3], 3'b000};
    itcm_drain_req_o.be     = head.addr[2] ? {head.be, 4'b0000} : {4'b0000, head.be};
    itcm_drain_req_o.wdata  = {head.data, head.data};
    xdtcm_drain_req_o       = '0;
    xdtcm_drain_req_o.valid = head_tcm & (head.tcm == TCM_XDTCM);
    xdtcm_drain_req_o.we    = 1'b1;
    xdtcm_drain_req_o.addr  = head.addr;
    xdtcm_drain_req_o.be    = head.be;
    xdtcm_drain_req_o.wdata = head.data;
    ydtcm_drain_req_o       = '0;
    ydtcm_drain_req_o.valid = head_tcm & (head.tcm == TCM_YDTCM);
    ydtcm_drain_req_o.we    = 1'b1;
    ydtcm_drain_req_o.addr  = head.addr;
    ydtcm_drain_req_o.be    = head.be;
    ydtcm_drain_req_o.wdata = head.data;
    axi_drain_req_o         = '0;
    axi_drain_req_o.valid   = head_valid & hent.ext;
    axi_drain_req_o.addr    = {hent.addr_hi, head.addr[TCM_AW-1:WordLsb]};
    axi_drain_req_o.be      = head.be;
    axi_drain_req_o.data    = head.data;
  end

  assign pop = (itcm_drain_req_o.valid & itcm_drain_gnt_i) |
               (xdtcm_drain_req_o.valid & xdtcm_drain_gnt_i) |
               (ydtcm_drain_req_o.valid & ydtcm_drain_gnt_i) |
               (axi_drain_req_o.valid & axi_drain_gnt_i);

  // -----------------------------------------------------------------------------------------------
  // Registers
  // -----------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push_i) begin
        tail_q <= tail_q + ptr_t'(1);
      end
      if (pop) begin
        head_q <= head_q + ptr_t'(1);
      end
      count_q <= count_q + CntW'(push_i) - CntW'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      entry_q[tail_q].ent     <= push_entry_i;
      entry_q[tail_q].ext     <= push_ext_i;
      entry_q[tail_q].addr_hi <= push_addr_hi_i;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The LSU never commits a store into a full buffer.
  a_no_push_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !full_o)
  else $error("od_store_buffer: push into a full buffer");

  // At most one drain port is requested, and a grant comes only with a request.
  a_drain_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {
        itcm_drain_req_o.valid,
        xdtcm_drain_req_o.valid,
        ydtcm_drain_req_o.valid,
        axi_drain_req_o.valid
      }
  ))
  else $error("od_store_buffer: more than one drain request");

  a_itcm_gnt_req :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    itcm_drain_gnt_i |-> itcm_drain_req_o.valid
  )
  else $error("od_store_buffer: ITCM drain grant without request");

  a_xdtcm_gnt_req :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    xdtcm_drain_gnt_i |-> xdtcm_drain_req_o.valid
  )
  else $error("od_store_buffer: X DTCM drain grant without request");

  a_ydtcm_gnt_req :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    ydtcm_drain_gnt_i |-> ydtcm_drain_req_o.valid
  )
  else $error("od_store_buffer: Y DTCM drain grant without request");

  a_axi_gnt_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_drain_gnt_i |-> axi_drain_req_o.valid)
  else $error("od_store_buffer: AXI drain grant without request");

  // Count and pointers agree.
  a_count_ptr :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    (count_q <= CntFull) && (ptr_t'(count_q) == ptr_t'(tail_q - head_q))
  )
  else $error("od_store_buffer: count and pointers disagree");

  // Entries hold word offsets.
  a_push_aligned :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    push_i |-> (push_entry_i.addr[1:0] == 2'b00)
  )
  else $error("od_store_buffer: entry offset not word aligned");
`endif

endmodule
