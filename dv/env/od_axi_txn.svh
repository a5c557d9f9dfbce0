// od_axi_txn: one AXI4 burst (read or write) as the agents issue and observe it: the AW/AR
// fields, per-beat write data and strobes or read data and responses, the timing the agents
// recorded, and the slave's expected behaviour derived from the specification alone:
//   beat addresses and byte lanes by the AXI4 formulas (division and modulo in the model);
//   legality by doc/axi_slave.rst: size above 3, burst type 3, WRAP with a length other than
//   2, 4, 8 or 16 beats or an unaligned start, FIXED above 16 beats, INCR crossing 4 KB, any
//   byte outside the three TCMs or bytes in two TCMs; an illegal burst gets SLVERR on every
//   beat and touches no memory. Exclusive accesses are normal accesses answered OKAY.
// The TCM map (bases and sizes of the configuration) is that of doc/integration.rst.
class od_axi_txn;

  localparam int unsigned DATA_BYTES = 8;   // 64-bit data bus
  localparam int unsigned PAGE_BYTES = 4096;

  // request
  bit              write;
  bit [7:0]        id;
  bit [31:0]       addr;
  bit [7:0]        len;
  bit [2:0]        size;
  bit [1:0]        burst;
  bit              lock;
  bit [3:0]        cache;
  bit [2:0]        prot;
  bit [3:0]        qos;
  // write beats (data and strobes), or read beats as observed
  bit [63:0]       data[$];
  bit [7:0]        strb[$];
  bit [1:0]        rresp[$];
  bit              rlast[$];
  bit [1:0]        bresp;
  // driver timing: idle cycles before AW/AR valid, before each W beat
  int unsigned     a_delay;
  int unsigned     w_delay[$];
  bit              w_early;     // its W beats may go out before its AW
  // observed timing (core cycles of the retire monitor's count at the handshake)
  longint unsigned t_issue;     // handed to the driver
  longint unsigned t_addr;      // AW or AR handshake
  longint unsigned t_first;     // first R beat
  longint unsigned t_last_w;    // last W beat
  longint unsigned t_done;      // B, or the last R beat
  int unsigned     w_seen;      // W beats observed for this burst
  bit              a_done;      // the driver's AW/AR handshake has happened
  bit              done;        // B, or the last R beat, observed
  // serial number given by the agent that issued it
  longint unsigned uid;
  string           tag;         // test's label (report)

  function new();
    write = 1'b0;
    id = 8'd0;
    addr = 32'd0;
    len = 8'd0;
    size = 3'd3;
    burst = od_axi_pkg::BURST_INCR;
    lock = 1'b0;
    cache = 4'd0;
    prot = 3'd0;
    qos = 4'd0;
    bresp = 2'd0;
    a_delay = 0;
    w_early = 1'b0;
    w_seen = 0;
    a_done = 1'b0;
    done = 1'b0;
    tag = "";
  endfunction

  function int unsigned beats();
    return int'(len) + 1;
  endfunction

  function int unsigned nbytes();
    return 1 << size;
  endfunction

  function bit [31:0] aligned_addr();
    return (addr / nbytes()) * nbytes();
  endfunction

  // Lowest address of the wrap block of a WRAP burst
  function bit [31:0] wrap_base();
    int unsigned blk;
    blk = nbytes() * beats();
    return (addr / blk) * blk;
  endfunction

  // Address of beat n (0 = first) by the AXI4 formulas
  function bit [31:0] beat_addr(int unsigned n);
    int unsigned blk;
    bit [31:0]   wb;
    case (burst)
      od_axi_pkg::BURST_FIXED: return addr;
      od_axi_pkg::BURST_WRAP: begin
        blk = nbytes() * beats();
        wb = wrap_base();
        return wb + ((aligned_addr() - wb + n * nbytes()) % blk);
      end
      default: begin
        if (n == 0) return addr;
        return aligned_addr() + n * nbytes();
      end
    endcase
  endfunction

  // Byte lanes of beat n: lower and upper lane on the 64-bit bus
  function void lanes(int unsigned n, output int unsigned lo, output int unsigned hi);
    bit [31:0] a;
    bit [31:0] dw_base;
    a = beat_addr(n);
    dw_base = (a / DATA_BYTES) * DATA_BYTES;
    lo = a - dw_base;
    hi = (a / nbytes()) * nbytes() + nbytes() - 1 - dw_base;
    if (hi > DATA_BYTES - 1) hi = DATA_BYTES - 1;
  endfunction

  // Lowest and highest byte a legal-looking burst would touch (for size above 3 the bus width
  // bounds the beat); used for legality and for the agents' address reservation
  function void span(output bit [31:0] lo_b, output bit [31:0] hi_b);
    int unsigned nb;
    nb = (nbytes() > DATA_BYTES) ? DATA_BYTES : nbytes();
    case (burst)
      od_axi_pkg::BURST_FIXED: begin
        lo_b = addr;
        hi_b = (addr / nb) * nb + nb - 1;
      end
      od_axi_pkg::BURST_WRAP: begin
        lo_b = (addr / (nb * beats())) * (nb * beats());
        hi_b = lo_b + nb * beats() - 1;
      end
      default: begin
        lo_b = addr;
        hi_b = (addr / nb) * nb + nb * beats() - 1;
      end
    endcase
  endfunction

  // TCM of a byte address: 0 ITCM, 1 X DTCM, 2 Y DTCM, -1 none (core-local region and AXI
  // space included)
  static function int tcm_of(od_pkg::od_cfg_t c, bit [31:0] a);
    if (a >= c.itcm_base && a - c.itcm_base < c.itcm_bytes) return 0;
    if (a >= c.xdtcm_base && a - c.xdtcm_base < c.xdtcm_bytes) return 1;
    if (a >= c.ydtcm_base && a - c.ydtcm_base < c.ydtcm_bytes) return 2;
    return -1;
  endfunction

  // The slave's answer by the specification: 1 (and the reason) when the burst is illegal or
  // out of range and gets SLVERR on every beat
  function bit expect_error(od_pkg::od_cfg_t c, output string why);
    why = error_reason(c);
    return why != "";
  endfunction

  // The same decision without the reason
  function bit is_error(od_pkg::od_cfg_t c);
    return error_reason(c) != "";
  endfunction

  // Why the slave answers SLVERR on every beat, "" when it does not
  function string error_reason(od_pkg::od_cfg_t c);
    bit [31:0] lo_b;
    bit [31:0] hi_b;
    int        t_lo;
    int        t_hi;
    if (size > 3) begin
      return $sformatf("size %0d above 3", size);
    end
    if (burst == 2'd3) begin
      return "reserved burst type 3";
    end
    if (burst == od_axi_pkg::BURST_WRAP && !(len inside {8'd1, 8'd3, 8'd7, 8'd15})) begin
      return $sformatf("WRAP of %0d beats", beats());
    end
    if (burst == od_axi_pkg::BURST_WRAP && addr % nbytes() != 0) begin
      return "WRAP start not aligned to the size";
    end
    if (burst == od_axi_pkg::BURST_FIXED && len > 8'd15) begin
      return $sformatf("FIXED of %0d beats", beats());
    end
    span(lo_b, hi_b);
    if (burst == od_axi_pkg::BURST_INCR && (lo_b / PAGE_BYTES) != (hi_b / PAGE_BYTES)) begin
      return "INCR crossing a 4 KB boundary";
    end
    t_lo = tcm_of(c, lo_b);
    t_hi = tcm_of(c, hi_b);
    if (t_lo < 0 || t_hi < 0) begin
      return "bytes outside the TCMs";
    end
    if (t_lo != t_hi) begin
      return "bytes in two TCMs";
    end
    return "";
  endfunction

  function bit overlaps(bit [31:0] lo_b, bit [31:0] hi_b);
    bit [31:0] a;
    bit [31:0] b;
    span(a, b);
    return !(b < lo_b || a > hi_b);
  endfunction

  function string kind_str();
    string s;
    case (burst)
      od_axi_pkg::BURST_FIXED: s = "FIXED";
      od_axi_pkg::BURST_INCR: s = "INCR";
      od_axi_pkg::BURST_WRAP: s = "WRAP";
      default: s = "RSVD";
    endcase
    return s;
  endfunction

  function string sprint();
    return $sformatf("%s%s%s id %0h addr %08h %s len %0d size %0d%s", write ? "W" : "R",
                     (uid != 0) ? $sformatf(" #%0d", uid) : "", (tag != "") ? {" ", tag} : "",
                     id, addr, kind_str(), len, size, lock ? " excl" : "");
  endfunction

endclass
