// od_trace_pkg: packet codes, register offsets and the internal records of the instruction
// trace encoder (doc/trace.rst).
// Function: shared definitions only; no logic. od_trace_rec_t is the classified retire record of
// od_trace_in, od_trace_ev_t the event (a fixed sequence of optional packet slots) that
// od_trace_ev queues and od_trace_ser turns into packets; an event's loop context travels beside
// it in a queue of its own, so that each queue stays below the flow's 4096-bit memory limit.
package od_trace_pkg;

  import od_pkg::*;

  // ---------------------------------------------------------------------------------------------
  // Packet headers (header[3:0]; a set bit 0 is a branch map) and EXT subtypes (header[7:4])
  // ---------------------------------------------------------------------------------------------
  localparam logic [3:0] HDR_ITGT = 4'h2;
  localparam logic [3:0] HDR_EXC = 4'h4;
  localparam logic [3:0] HDR_INT = 4'h6;
  localparam logic [3:0] HDR_RET = 4'h8;
  localparam logic [3:0] HDR_CHAIN = 4'hA;
  localparam logic [3:0] HDR_SYNC = 4'hC;
  localparam logic [3:0] HDR_EXT = 4'hE;
  localparam logic [3:0] EXT_OVF = 4'h0;
  localparam logic [3:0] EXT_HALT = 4'h1;
  localparam logic [3:0] EXT_RESUME = 4'h2;
  localparam logic [3:0] EXT_OFF = 4'h3;
  localparam logic [3:0] EXT_LCTX = 4'h4;
  localparam logic [3:0] EXT_TS = 4'h5;

  // ---------------------------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned PKT_BYTES = 16;  // serializer output: the longest packet is 14 bytes
  localparam int unsigned PKT_LEN_W = 5;  // packet length 1 .. 16
  localparam int unsigned MAP_BITS = 32;  // outcome bits of a full branch map
  localparam int unsigned MAP_CNT_W = 6;  // 0 .. 32
  localparam int unsigned EVQ_DEPTH = 16;  // event queue entries
  localparam int unsigned EVQ_CNT_W = 5;  // its level, 0 .. 16
  localparam int unsigned EVQ_HOLD = 6;  // stall mode: hold issue at this level
  localparam int unsigned EVQ_RESUME = 8;  // after a drop: drop until the level is this or less
  localparam int unsigned WFIFO_DEPTH = 4;  // 64-bit words between packer and sink
  localparam int unsigned LOST_W = 32;  // TRLOST
  localparam int unsigned OVF_CNT_W = 16;  // lost count of an OVF packet
  localparam int unsigned SYNC_CNT_W = 17;  // packets since the last SYNC (period + 9 fits)
  localparam int unsigned TS_W = 32;  // timestamp counter
  localparam int unsigned LP_DELAY = 3;  // registers from od_core's W-cycle state to the records

  // ---------------------------------------------------------------------------------------------
  // Register offsets (low byte of core-local 0x3300 + x and APB 0x3800 + x)
  // ---------------------------------------------------------------------------------------------
  localparam logic [7:0] TR_CTRL = 8'h00;
  localparam logic [7:0] TR_STAT = 8'h04;
  localparam logic [7:0] TR_LOST = 8'h08;
  localparam logic [7:0] TR_SYNC = 8'h0C;
  localparam logic [7:0] TR_TSPRE = 8'h10;
  localparam logic [7:0] TR_TS = 8'h14;
  localparam logic [7:0] TR_START = 8'h18;
  localparam logic [7:0] TR_STOP = 8'h1C;
  localparam logic [7:0] TR_WPTR = 8'h20;
  localparam logic [7:0] TR_RAMSZ = 8'h24;
  localparam logic [7:0] TR_RADDR = 8'h28;
  localparam logic [7:0] TR_RDATA = 8'h2C;
  localparam logic [7:0] TR_LAST = TR_RDATA;

  // TRCTRL fields
  localparam int unsigned CTRL_EN = 0;
  localparam int unsigned CTRL_SINK = 1;
  localparam int unsigned CTRL_RAMMODE = 2;
  localparam int unsigned CTRL_STALL = 3;
  localparam int unsigned CTRL_TSEN = 4;
  localparam int unsigned CTRL_FLUSH = 5;
  localparam int unsigned CTRL_FILT = 8;  // [9:8]
  localparam int unsigned CTRL_PRIVM = 12;
  localparam int unsigned CTRL_PRIVU = 13;
  localparam logic [31:0] CTRL_RESET = 32'h0000_3000;
  localparam logic [15:0] SYNC_RESET = 16'd256;

  // TRSTAT fields
  localparam int unsigned STAT_BUSY = 0;
  localparam int unsigned STAT_OVF = 1;
  localparam int unsigned STAT_FULL = 2;
  localparam int unsigned STAT_WRAP = 3;
  localparam int unsigned STAT_HOLD = 4;
  localparam int unsigned STAT_LEVEL = 8;  // [12:8]

  typedef enum logic [1:0] {
    FILT_NONE    = 2'd0,
    FILT_RANGE   = 2'd1,
    FILT_TRIGGER = 2'd2
  } od_trace_filt_e;

  // Control fields as the encoder uses them (from od_trace_regs)
  typedef struct packed {
    logic           en;
    logic           sink_port;    // 1: port sink, 0: RAM
    logic           ram_stop;     // stop when full (else circular)
    logic           stall;
    logic           ts_en;
    od_trace_filt_e filt;
    logic           priv_m;
    logic           priv_u;
    logic [15:0]    sync_period;
    logic [15:0]    ts_pre;
    logic [31:1]    start;
    logic [31:1]    stop;
  } od_trace_ctrl_t;

  // ---------------------------------------------------------------------------------------------
  // Classified record (od_trace_in to od_trace_ev)
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic       valid;
    word_t      pc;
    word_t      next_pc;
    logic       trap;      // exception: the instruction did not retire
    logic [5:0] cause;
    logic       intr;      // intr_before: an interrupt entry precedes this record
    logic       intr_ovf;  // ... refused; the shadow-stack overflow trap was taken
    logic       chain;     // tail-chaining MRET
    logic [6:0] id;        // intr_id
    logic       br;        // conditional branch (RV, C.BEQZ/C.BNEZ, BRF)
    logic       taken;     // the branch went to its target (retire record's taken)
    logic       ind;       // JALR, C.JR, C.JALR
    logic       mret;
    logic       lpw;       // loop-writing instruction (loop setup, CSR op on a loop CSR)
    logic       in_range;  // start <= pc < stop
    logic       eq_start;  // pc == start
    logic       eq_stop;   // pc == stop
  } od_trace_rec_t;

  // Loop context of one hardware loop (LCTX)
  typedef struct packed {
    word_t start;
    word_t lend;
    word_t count;
  } od_trace_lp_t;

  // ---------------------------------------------------------------------------------------------
  // Event: packet slots in stream order (doc/trace.rst, Events and ordering)
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned SLOT_BMAP = 0;
  localparam int unsigned SLOT_OVF = 1;
  localparam int unsigned SLOT_TS = 2;
  localparam int unsigned SLOT_INT = 3;
  localparam int unsigned SLOT_SYNC = 4;
  localparam int unsigned SLOT_RES = 5;
  localparam int unsigned SLOT_LCTX0 = 6;
  localparam int unsigned SLOT_LCTX1 = 7;
  localparam int unsigned SLOT_BMAP2 = 8;  // the older record's bit before the younger's packet
  localparam int unsigned SLOT_CF = 9;
  localparam int unsigned NUM_SLOTS = 10;

  typedef enum logic [2:0] {
    TCF_ITGT  = 3'd0,
    TCF_EXC   = 3'd1,
    TCF_RET   = 3'd2,
    TCF_CHAIN = 3'd3,
    TCF_HALT  = 3'd4,
    TCF_OFF   = 3'd5
  } od_trace_cf_e;

  typedef struct packed {
    logic [NUM_SLOTS-1:0] slot;       // present packets
    logic [MAP_CNT_W-1:0] map_cnt;    // BMAP: outcome bits, 1 .. 32
    logic [MAP_BITS-1:0]  map_bits;   // BMAP: bit 0 oldest
    logic                 map2_bit;   // BMAP2: the outcome bit
    logic [OVF_CNT_W-1:0] lost;       // OVF
    logic [TS_W-1:0]      ts;         // SYNC and TS: timestamp of the cycle
    logic                 ts_en;      // SYNC carries the timestamp
    logic                 priv_m;     // SYNC, RESUME: privilege of the cycle
    word_t                pc;         // SYNC, RESUME PC; INT handler: the older record
    word_t                int_epc;    // INT: interrupted PC
    logic [6:0]           int_id;
    logic                 int_ovf;
    od_trace_cf_e         cf;         // kind of the SLOT_CF packet
    word_t                cf_a1;      // ITGT, RET, CHAIN, HALT, OFF address; EXC mepc
    word_t                cf_a2;      // EXC handler
    logic [6:0]           cf_code;    // EXC cause, CHAIN source
    logic                 cf_priv_m;  // RET: privilege after the return
  } od_trace_ev_t;

  // Packet from the serializer to the packer
  typedef struct packed {
    logic [PKT_BYTES-1:0][7:0] bytes;  // byte 0 first in the stream
    logic [PKT_LEN_W-1:0]      len;    // 1 .. 16
  } od_trace_pkt_t;

  // Core side of the APB bridge: one register access (offset within the 0x3800 window)
  typedef struct packed {
    logic        we;
    logic [10:0] off;    // byte offset in the 2 KB window
    word_t       wdata;
  } od_trace_apb_req_t;

  typedef struct packed {
    logic  err;
    word_t rdata;
  } od_trace_apb_rsp_t;

  // ---------------------------------------------------------------------------------------------
  // Compressed address: bytes of a[31:1] that differ from the reference r (doc/trace.rst)
  // ---------------------------------------------------------------------------------------------
  // Bit 0 of an instruction address is always 0 and is not carried.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [2:0] addr_k(word_t a, word_t r);
    logic [30:0] d;
    d = a[31:1] ^ r[31:1];
    if (d[30:24] != '0) return 3'd4;
    if (d[23:16] != '0) return 3'd3;
    if (d[15:8] != '0) return 3'd2;
    if (d[7:0] != '0) return 3'd1;
    return 3'd0;
  endfunction

  // The four bytes of a[31:1] (byte 3 has bit 7 clear)
  function automatic logic [3:0][7:0] addr_bytes(word_t a);
    return {1'b0, a[31:1]};
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
