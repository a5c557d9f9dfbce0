// od_axi_slave_burst: decodes one AXI4 address-channel request and generates its beats.
// Function: the request at the head of the AW or AR input FIFO is decoded (TCM region and
// offset, legality) and loaded when no burst is in progress or the last beat is taken. Every
// beat is presented with its TCM offset, its byte lanes (narrow and unaligned transfers) and
// last. Illegal bursts (reserved type, size above 64 bits, WRAP with a length other than 2, 4, 8
// or 16 or an unaligned start, FIXED longer than 16, INCR crossing 4 KB or leaving its TCM) and
// addresses outside the ITCM, X and Y DTCM are flagged err on every beat. Addresses advance per
// AXI4: INCR adds the size to the aligned address, WRAP keeps the bits above the wrap mask,
// FIXED keeps the address (all by masking, no divide or modulo).
// Handshakes: ax_valid_i/ax_ready_o (ax_ready_o = no burst, or the last beat is taken);
// beat_valid_o/beat_adv_i (beat_adv_i only with beat_valid_o).
// Latency: a request taken in cycle t presents its first beat in t+1; one beat per cycle.
module od_axi_slave_burst
  import od_tcm_pkg::*;
  import od_axi_slave_pkg::*;
#(
    parameter od_pkg::od_cfg_t Cfg  = od_pkg::OD_CFG_NPU_CONTROL,
    parameter type             id_t = logic                      [od_axi_pkg::SLV_ID_W-1:0]
) (
    // Clock and reset
    input  logic  clk_i,         // clock
    input  logic  rst_ni,        // asynchronous reset, active low
    // Address-channel request (head of the input FIFO)
    input  logic  ax_valid_i,    // a request is waiting
    output logic  ax_ready_o,    // the request is taken this cycle
    input  ax_t   ax_i,          // the request
    input  id_t   ax_id_i,       // its ID
    // Beats of the burst in progress
    output logic  beat_valid_o,  // a beat is presented
    output beat_t beat_o,        // the beat
    output id_t   beat_id_o,     // ID of its burst
    input  logic  beat_adv_i     // the beat is taken
);

  // -----------------------------------------------------------------------------------------------
  // Geometry and parameter checks
  // -----------------------------------------------------------------------------------------------
  localparam int unsigned ItcmBytes = Cfg.itcm_bytes;
  localparam int unsigned XBytes = Cfg.xdtcm_bytes;
  localparam int unsigned YBytes = Cfg.ydtcm_bytes;
  localparam int unsigned PageBytes = 1 << PAGE_W;

  if (!od_pkg::od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_axi_slave_burst: illegal configuration");
  end
  if ((ItcmBytes > (1 << TCM_AW)) || (XBytes > (1 << TCM_AW)) || (YBytes > (1 << TCM_AW)))
  begin : g_check_aw
    $error("od_axi_slave_burst: TCM larger than the offset field");
  end

  // Offset bits of each TCM, and the page-offset bits that must not change inside a burst for it
  // to stay in a TCM smaller than a page (zero for a TCM of at least 4 KB)
  localparam tcm_addr_t ItcmOffMask = tcm_addr_t'(ItcmBytes - 1);
  localparam tcm_addr_t XOffMask = tcm_addr_t'(XBytes - 1);
  localparam tcm_addr_t YOffMask = tcm_addr_t'(YBytes - 1);
  localparam page_addr_t ItcmHiMask = page_addr_t'((PageBytes - 1) & ~(ItcmBytes - 1));
  localparam page_addr_t XHiMask = page_addr_t'((PageBytes - 1) & ~(XBytes - 1));
  localparam page_addr_t YHiMask = page_addr_t'((PageBytes - 1) & ~(YBytes - 1));

  typedef logic [2:0] lane_idx_t;

  // Byte-offset bits below the transfer size: size 0, 1, 2, 3 -> 0, 1, 3, 7
  function automatic lane_idx_t size_mask(logic [1:0] size);
    return lane_idx_t'((4'd1 << size) - 4'd1);
  endfunction

  // -----------------------------------------------------------------------------------------------
  // State
  // -----------------------------------------------------------------------------------------------
  logic valid_q;  // a burst is in progress
  logic valid_d;
  id_t id_q;  // its ID
  logic err_q;  // SLVERR burst
  od_tcm_e tcm_q;  // target TCM
  tcm_addr_t addr_q;  // offset of the current beat
  page_addr_t wrap_q;  // address bits that advance (INCR all, WRAP block, FIXED none)
  logic [1:0] size_q;  // log2 bytes per beat (size above 3 is an err burst)
  logic [7:0] cnt_q;  // beats after the current one

  // -----------------------------------------------------------------------------------------------
  // Decode of the waiting request (every input from the FIFO registers)
  // -----------------------------------------------------------------------------------------------
  od_pkg::od_region_e region;
  logic size_ok;  // at most 64 bits
  logic burst_ok;  // legal type, length and alignment
  logic in_tcm;  // start address in a TCM
  logic end_ok;  // an INCR burst ends in its TCM
  logic [PAGE_W:0] incr_end;  // aligned start plus len times size (bit 12: carry)
  page_addr_t hi_mask;
  lane_idx_t ax_szm;
  od_tcm_e ax_tcm;
  tcm_addr_t ax_off;
  page_addr_t ax_wrap;
  logic ax_err;

  assign ax_szm  = size_mask(ax_i.size[1:0]);
  assign size_ok = (ax_i.size <= 3'(SIZE_MAX));

  always_comb begin
    incr_end = {1'b0, ax_i.addr[PAGE_W-1:0] & ~page_addr_t'(ax_szm)} +
               ((PAGE_W + 1)'(ax_i.len) << ax_i.size[1:0]);
  end

  always_comb begin
    unique case (od_axi_pkg::burst_e'(ax_i.burst))
      od_axi_pkg::BURST_FIXED: burst_ok = (ax_i.len[7:4] == 4'd0);
      od_axi_pkg::BURST_INCR:  burst_ok = ~incr_end[PAGE_W];
      od_axi_pkg::BURST_WRAP: begin
        burst_ok = (ax_i.len == 8'd1) || (ax_i.len == 8'd3) || (ax_i.len == 8'd7) ||
                   (ax_i.len == 8'd15);
        burst_ok = burst_ok && ((ax_i.addr[2:0] & ax_szm) == 3'd0);
      end
      default:                 burst_ok = 1'b0;
    endcase
  end

  always_comb begin
    region = od_pkg::addr_region(Cfg, ax_i.addr);
    in_tcm = 1'b1;
    unique case (region)
      od_pkg::REGION_ITCM: begin
        ax_tcm  = TCM_ITCM;
        ax_off  = ax_i.addr[TCM_AW-1:0] & ItcmOffMask;
        hi_mask = ItcmHiMask;
      end
      od_pkg::REGION_XDTCM: begin
        ax_tcm  = TCM_XDTCM;
        ax_off  = ax_i.addr[TCM_AW-1:0] & XOffMask;
        hi_mask = XHiMask;
      end
      od_pkg::REGION_YDTCM: begin
        ax_tcm  = TCM_YDTCM;
        ax_off  = ax_i.addr[TCM_AW-1:0] & YOffMask;
        hi_mask = YHiMask;
      end
      default: begin
        // Core-local peripherals and everything else: SLVERR
        in_tcm  = 1'b0;
        ax_tcm  = TCM_ITCM;
        ax_off  = '0;
        hi_mask = '0;
      end
    endcase
  end

  // Only INCR moves across more than one 128-byte block, so only INCR can leave a small TCM
  assign end_ok = (ax_i.burst != 2'(od_axi_pkg::BURST_INCR)) ||
                  (((incr_end[PAGE_W-1:0] ^ ax_i.addr[PAGE_W-1:0]) & hi_mask) == '0);

  assign ax_err = ~(size_ok & burst_ok & in_tcm & end_ok);

  always_comb begin
    unique case (od_axi_pkg::burst_e'(ax_i.burst))
      od_axi_pkg::BURST_FIXED: ax_wrap = '0;
      od_axi_pkg::BURST_WRAP:
      ax_wrap = (page_addr_t'(ax_i.len) << ax_i.size[1:0]) | page_addr_t'(ax_szm);
      default: ax_wrap = '1;
    endcase
  end

  // -----------------------------------------------------------------------------------------------
  // Current beat
  // -----------------------------------------------------------------------------------------------
  lane_idx_t  szm;
  beat_strb_t lanes;
  page_addr_t addr_inc;  // aligned address plus the transfer size
  page_addr_t addr_next;
  logic       last;
  logic       take;  // the waiting request is loaded

  assign szm  = size_mask(size_q);
  assign last = (cnt_q == 8'd0);

  // Byte lanes of a beat: from its address up to the end of its size-aligned container
  always_comb begin
    for (int unsigned i = 0; i < BEAT_BYTES; i++) begin
      lanes[i] = ((lane_idx_t'(i) & ~szm) == (addr_q[2:0] & ~szm)) &&
                 (lane_idx_t'(i) >= addr_q[2:0]);
    end
  end

  assign addr_inc  = (addr_q[PAGE_W-1:0] & ~page_addr_t'(szm)) + (page_addr_t'(1) << size_q);
  assign addr_next = (addr_q[PAGE_W-1:0] & ~wrap_q) | (addr_inc & wrap_q);

  always_comb begin
    beat_o       = '0;
    beat_o.err   = err_q;
    beat_o.tcm   = tcm_q;
    beat_o.addr  = addr_q;
    beat_o.lanes = lanes;
    beat_o.last  = last;
  end

  assign beat_valid_o = valid_q;
  assign beat_id_o    = id_q;

  // -----------------------------------------------------------------------------------------------
  // Next state
  // -----------------------------------------------------------------------------------------------
  assign ax_ready_o   = ~valid_q | (beat_adv_i & last);
  assign take         = ax_ready_o & ax_valid_i;

  always_comb begin
    valid_d = valid_q;
    if (take) begin
      valid_d = 1'b1;
    end else if (beat_adv_i && last) begin
      valid_d = 1'b0;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Registers: control state reset, burst fields written with enables
  // -----------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      id_q   <= ax_id_i;
      err_q  <= ax_err;
      tcm_q  <= ax_tcm;
      addr_q <= ax_off;
      wrap_q <= ax_wrap;
      size_q <= ax_i.size[1:0];
      cnt_q  <= ax_i.len;
    end else if (beat_adv_i) begin
      addr_q[PAGE_W-1:0] <= addr_next;
      cnt_q              <= cnt_q - 8'd1;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only
  /* verilator lint_off SYNCASYNCNET */
  a_adv_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_adv_i |-> valid_q)
  else $error("od_axi_slave_burst: beat taken without a burst");

  // A legal beat lies in its TCM and has at least one byte lane
  a_beat_lanes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q && !err_q |-> lanes != '0)
  else $error("od_axi_slave_burst: beat without byte lanes");

  a_beat_range :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    valid_q && !err_q |-> 32'(addr_q) < tcm_bytes(
      Cfg, tcm_q
  ))
  else $error("od_axi_slave_burst: beat offset beyond its TCM");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
