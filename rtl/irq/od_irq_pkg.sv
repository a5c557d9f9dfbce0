// od_irq_pkg: types, constants and the register map of the interrupt controller (doc/irq.rst).
// Function: source IDs (external, then bus error, machine timer, software, ECC corrected, ECC
// uncorrectable), priority and ID
// widths, the per-source control word layout with its pack and unpack functions, the offsets of
// the core-local registers (TCMSTARVE included: the TCM arbiters' limit, mapped here), the
// register-port request and response structs and the offset decode irq_reg_mapped() that the LSU
// uses for its precise access fault. No logic.
package od_irq_pkg;

  import od_pkg::*;

  // ---------------------------------------------------------------------------------------------
  // Widths and source numbering
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned IRQ_PRIO_W = 4;  // 16 priority levels, 15 the most urgent
  localparam int unsigned IRQ_LEVELS = 1 << IRQ_PRIO_W;
  localparam int unsigned IRQ_ID_W = 7;  // port width of an ID: up to 64 + 5 sources
  localparam int unsigned IRQ_MORPH_W = 16;  // morph interval and counter bits
  localparam int unsigned IRQ_NUM_INT = 5;  // internal sources after the external ones
  localparam int unsigned IRQ_INT_BERR = 0;  // ID N: imprecise bus error
  localparam int unsigned IRQ_INT_TIMER = 1;  // ID N+1: machine timer
  localparam int unsigned IRQ_INT_SOFT = 2;  // ID N+2: software interrupt
  localparam int unsigned IRQ_INT_ECCCE = 3;  // ID N+3: TCM ECC corrected (ECCSTAT.CEP)
  localparam int unsigned IRQ_INT_ECCUE = 4;  // ID N+4: TCM ECC uncorrectable (ECCSTAT.UEP)
  localparam int unsigned IRQ_GROUP = 8;  // sources per group of arbitration stage A
  localparam int unsigned IRQ_GROUP_W = 3;  // index bits within a group
  localparam int unsigned IRQ_CAND_LATENCY = 2;  // source state to candidate, cycles
  localparam int unsigned IRQ_REGION_MIN = 16384;  // smallest core-local region (bytes)

  typedef logic [IRQ_PRIO_W-1:0] irq_prio_t;
  typedef logic [IRQ_ID_W-1:0] irq_id_t;
  typedef logic [IRQ_MORPH_W-1:0] irq_mint_t;

  // Writable fields of a source's control word CTRL[ID]
  typedef struct packed {
    irq_prio_t mlim;       // morphing limit
    logic      mdown;      // morphing direction: 0 up (more urgent), 1 down
    logic      men;        // morphing enable
    irq_prio_t prio;       // base priority
    logic      edge_trig;  // 1 edge triggered, 0 level
    logic      en;         // source enable
  } irq_ctrl_t;

  // Bit positions of the control word
  localparam int unsigned CTRL_EN = 0;
  localparam int unsigned CTRL_EDGE = 1;
  localparam int unsigned CTRL_PRIO = 4;  // [7:4]
  localparam int unsigned CTRL_MEN = 8;
  localparam int unsigned CTRL_MDOWN = 9;
  localparam int unsigned CTRL_MLIM = 12;  // [15:12]
  localparam int unsigned CTRL_EPRIO = 16;  // [19:16] read only: effective priority
  localparam int unsigned CTRL_PEND = 20;  // read only: pending
  localparam int unsigned CTRL_INSERV = 21;  // read only: in service
  localparam int unsigned CTRL_REQ = 22;  // read only: requesting

  function automatic word_t irq_ctrl_to_word(irq_ctrl_t c);
    word_t w;
    w                        = '0;
    w[CTRL_EN]               = c.en;
    w[CTRL_EDGE]             = c.edge_trig;
    w[CTRL_PRIO+:IRQ_PRIO_W] = c.prio;
    w[CTRL_MEN]              = c.men;
    w[CTRL_MDOWN]            = c.mdown;
    w[CTRL_MLIM+:IRQ_PRIO_W] = c.mlim;
    return w;
  endfunction

  function automatic irq_ctrl_t irq_ctrl_from_word(word_t w);
    irq_ctrl_t c;
    c.en        = w[CTRL_EN];
    c.edge_trig = w[CTRL_EDGE];
    c.prio      = w[CTRL_PRIO+:IRQ_PRIO_W];
    c.men       = w[CTRL_MEN];
    c.mdown     = w[CTRL_MDOWN];
    c.mlim      = w[CTRL_MLIM+:IRQ_PRIO_W];
    return c;
  endfunction

  // Byte-enable merge of a register write: bytes with be set come from wdata
  function automatic word_t irq_merge_be(word_t old, word_t wdata, logic [3:0] be);
    word_t w;
    for (int unsigned b = 0; b < 4; b++) begin
      w[8*b+:8] = be[b] ? wdata[8*b+:8] : old[8*b+:8];
    end
    return w;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Register map: offsets in the core-local region (doc/irq.rst, Register map)
  // ---------------------------------------------------------------------------------------------
  localparam logic [15:0] IRQ_OFF_CTRL = 16'h0000;  // + 4 * ID
  localparam logic [15:0] IRQ_OFF_MINT = 16'h0400;  // + 4 * ID
  localparam logic [15:0] IRQ_OFF_PEND = 16'h0800;  // + 4 * w: read pending, write 1 sets
  localparam logic [15:0] IRQ_OFF_PCLR = 16'h0880;  // + 4 * w: read pending, write 1 clears
  localparam logic [15:0] IRQ_OFF_INSERV = 16'h0900;  // + 4 * w: in service, read only
  localparam logic [15:0] IRQ_OFF_INFO = 16'h0C00;
  localparam logic [15:0] IRQ_OFF_CAND = 16'h0C04;
  localparam logic [15:0] IRQ_OFF_BERRST = 16'h1000;
  localparam logic [15:0] IRQ_OFF_BERRADDR = 16'h1004;
  localparam logic [15:0] IRQ_OFF_MSIP = 16'h2000;
  localparam logic [15:0] IRQ_OFF_MTIMECMP_LO = 16'h2008;
  localparam logic [15:0] IRQ_OFF_MTIMECMP_HI = 16'h200C;
  localparam logic [15:0] IRQ_OFF_MTIME_LO = 16'h2010;
  localparam logic [15:0] IRQ_OFF_MTIME_HI = 16'h2014;
  localparam logic [15:0] IRQ_OFF_TCMSTARVE = 16'h3000;  // TCM arbiters' starvation limit
  // TCM ECC registers (od_tcm_ecc; doc/tcm.rst, ECC)
  localparam logic [15:0] IRQ_OFF_ECCCTRL = 16'h3100;  // check enable per TCM
  localparam logic [15:0] IRQ_OFF_ECCSTAT = 16'h3104;  // CEP, UEP
  localparam logic [15:0] IRQ_OFF_ECCINIT = 16'h3108;  // initialization command and status
  localparam logic [15:0] IRQ_OFF_ECCCNT = 16'h3110;  // + 4 * TCM: error counters
  localparam logic [15:0] IRQ_OFF_ECCREC = 16'h3120;  // first error record
  localparam logic [15:0] IRQ_OFF_ECCRECOFF = 16'h3124;  // its byte offset in the TCM
  localparam logic [15:0] IRQ_OFF_ECCINJ = 16'h3130;  // injection control
  localparam logic [15:0] IRQ_OFF_ECCINJLO = 16'h3134;  // injection mask, data bits
  localparam logic [15:0] IRQ_OFF_ECCINJHI = 16'h3138;  // injection mask, check bits
  localparam int unsigned ECC_NUM_TCM = 3;  // ECCCNT words
  // Instruction trace encoder (od_trace; doc/trace.rst, Registers)
  localparam logic [15:0] IRQ_OFF_IC = 16'h3200;  // ICINFO (doc/icache.rst)
  localparam logic [15:0] IRQ_OFF_ICLAST = 16'h3210;  // ICINJ
  localparam logic [15:0] IRQ_OFF_TRC = 16'h3300;  // TRCTRL .. TRRDATA
  localparam logic [15:0] IRQ_OFF_TRCLAST = 16'h332C;
  localparam logic [15:0] IRQ_OFF_TRCRAM = 16'h8000;  // trace RAM read window
  localparam int unsigned IRQ_TRCRAM_MAX = 8192;  // bytes of the window
  localparam int unsigned IRQ_BLOCK_W = 10;  // CTRL and MINT blocks: 1 KB, 256 IDs
  localparam int unsigned IRQ_VEC_W = 7;  // PEND, PCLR, INSERV blocks: 128 bytes, 8 words

  // ---------------------------------------------------------------------------------------------
  // Register port (core-local loads and stores of the LSU). Request valid for one cycle, always
  // accepted; the response is valid in the next cycle with the read data of the request cycle.
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic       valid;  // access this cycle
    logic       we;     // write (store), else read (load)
    word_t      addr;   // byte address; bits [1:0] ignored
    logic [3:0] be;     // byte enables of a write
    word_t      wdata;  // write data in its byte lanes
  } od_reg_req_t;

  typedef struct packed {
    logic  valid;  // response to the request of the previous cycle
    word_t rdata;  // register value in the request cycle (0 for writes and errors)
    logic  err;    // the offset is not in the register map
  } od_reg_rsp_t;

  // ---------------------------------------------------------------------------------------------
  // Sizes of a configuration. The functions take the whole configuration struct and read the
  // fields they need, so the other bits of the argument are unused by design.
  // ---------------------------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned irq_num_src(od_cfg_t c);
    return c.irq_sources + IRQ_NUM_INT;
  endfunction

  function automatic int unsigned irq_num_words(od_cfg_t c);
    return (irq_num_src(c) + 31) >> 5;
  endfunction

  // 1 when the word offset off is an ECC register (od_tcm_ecc)
  function automatic bit irq_ecc_mapped(logic [15:0] off);
    return (off == IRQ_OFF_ECCCTRL) || (off == IRQ_OFF_ECCSTAT) || (off == IRQ_OFF_ECCINIT) ||
        ((off >= IRQ_OFF_ECCCNT) && (off < IRQ_OFF_ECCCNT + 16'(4 * ECC_NUM_TCM))) ||
        (off == IRQ_OFF_ECCREC) || (off == IRQ_OFF_ECCRECOFF) || (off == IRQ_OFF_ECCINJ) ||
        (off == IRQ_OFF_ECCINJLO) || (off == IRQ_OFF_ECCINJHI);
  endfunction

  // 1 when the word offset off is an instruction cache register (od_icache decodes them itself;
  // the LSU takes the map from irq_reg_mapped for its precise access fault)
  function automatic bit irq_ic_mapped(logic [15:0] off);
    return (off >= IRQ_OFF_IC) && (off <= IRQ_OFF_ICLAST);
  endfunction

  // 1 when the word at addr (inside the core-local region) is a trace register
  function automatic bit irq_trc_mapped(od_cfg_t c, word_t addr);
    logic [15:0] off;
    off = 16'(addr & (c.periph_bytes - 1));
    return (((addr & (c.periph_bytes - 1)) >> 16) == 0) && (off[15:2] >= IRQ_OFF_TRC[15:2]) &&
        (off[15:2] <= IRQ_OFF_TRCLAST[15:2]);
  endfunction

  // 1 when the word at addr is in the trace RAM window (the RAM's size from its base)
  function automatic bit irq_trcram_mapped(od_cfg_t c, word_t addr);
    logic [15:0] off;
    off = 16'(addr & (c.periph_bytes - 1));
    return (((addr & (c.periph_bytes - 1)) >> 16) == 0) && (off >= IRQ_OFF_TRCRAM) &&
        (32'(off) < 32'(IRQ_OFF_TRCRAM) + c.trace_ram_bytes);
  endfunction

  // The trace RAM fits its window
  function automatic bit irq_trc_fits(od_cfg_t c);
    return c.trace_ram_bytes <= IRQ_TRCRAM_MAX;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Offset decode: 1 when the word at addr (inside the core-local region) is a register.
  // ---------------------------------------------------------------------------------------------
  function automatic bit irq_reg_mapped(od_cfg_t c, word_t addr);
    logic        [15:0] off;
    int unsigned        idx;
    bit                 hit;
    off      = 16'(addr & (c.periph_bytes - 1));
    off[1:0] = 2'b00;
    // An offset beyond 16 bits cannot be a register (regions above 64 KB)
    hit      = ((addr & (c.periph_bytes - 1)) >> 16) == 0;
    idx      = 32'(off[IRQ_BLOCK_W-1:2]);
    if (off[15:IRQ_BLOCK_W] == IRQ_OFF_CTRL[15:IRQ_BLOCK_W]) begin
      hit &= idx < irq_num_src(c);
    end else if (off[15:IRQ_BLOCK_W] == IRQ_OFF_MINT[15:IRQ_BLOCK_W]) begin
      hit &= idx < irq_num_src(c);
    end else if ((off[15:IRQ_VEC_W] == IRQ_OFF_PEND[15:IRQ_VEC_W]) ||
                 (off[15:IRQ_VEC_W] == IRQ_OFF_PCLR[15:IRQ_VEC_W]) ||
                 (off[15:IRQ_VEC_W] == IRQ_OFF_INSERV[15:IRQ_VEC_W])) begin
      hit &= 32'(off[IRQ_VEC_W-1:2]) < irq_num_words(c);
    end else begin
      hit &= (off == IRQ_OFF_INFO) || (off == IRQ_OFF_CAND) || (off == IRQ_OFF_BERRST) ||
          (off == IRQ_OFF_BERRADDR) || (off == IRQ_OFF_MSIP) || (off == IRQ_OFF_MTIMECMP_LO) ||
          (off == IRQ_OFF_MTIMECMP_HI) || (off == IRQ_OFF_MTIME_LO) || (off == IRQ_OFF_MTIME_HI) ||
          (off == IRQ_OFF_TCMSTARVE) || irq_ecc_mapped(off) || irq_ic_mapped(off) ||
          irq_trc_mapped(c, addr) || irq_trcram_mapped(c, addr);
    end
    return hit;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
