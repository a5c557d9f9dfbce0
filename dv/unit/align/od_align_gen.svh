// od_align_gen: the fetch side of the align testbench. It lays out a random instruction stream
// (16- and 32-bit instructions at every halfword alignment, illegal RVC encodings), cuts it into
// line writes as od_fetch would (sequential lines, so 32-bit instructions straddle lines;
// predicted-taken lines ending at an instruction end with a target at any halfword; loop-end
// marks; fault lines with zero data; truncated lines whose rest is written again), and records
// the instruction sequence it wrote. That sequence is an expectation independent of the cycle
// model: the instructions decode consumes must be exactly these, in order, since the last
// redirect. Halfwords outside a line's valid range hold junk (zero on a fault line).
class od_align_gen;
  typedef enum int {
    KindRvc,
    KindFirst,
    KindSecond
  } kind_e;

  typedef struct {
    logic [31:0] pc;
    logic [15:0] p0;
    logic [15:0] p1;
    bit          wide;
    bit          fault;      // some parcel lies in a fault line
    bit          fault_hi;   // first parcel good, second parcel in a fault line
  } exp_inst_t;

  od_align_rng  rng;
  od_align_cfg  cfg;
  exp_inst_t    exp_q[$];    // instructions written since the last redirect, oldest first
  logic [31:0]  next_addr;   // halfword address of the next fetch
  bit           carry;       // the next valid halfword is the second parcel of a 32-bit one
  bit           reuse;       // the next line is the rest of a truncated line
  od_align_line rest;        // that line (data kept)

  function new(od_align_rng rng, od_align_cfg cfg);
    this.rng = rng;
    this.cfg = cfg;
    redirect(rand_target());
  endfunction

  function logic [31:0] rand_target();
    return rng.next() & 32'h0003_FFFE;
  endfunction

  // Redirect (flush or reset): the stream restarts at target
  function void redirect(logic [31:0] target);
    next_addr = target;
    carry     = 1'b0;
    reuse     = 1'b0;
    exp_q.delete();
  endfunction

  // A 16-bit parcel drawn from the illegal encodings of RV32FC without D
  function logic [15:0] illegal_rvc();
    logic [15:0] r;
    r = 16'(rng.next());
    case (rng.below(13))
      0:       return 16'h0000;
      1:       return {3'b000, 8'd0, r[4:2], 2'b00};                 // C.ADDI4SPN nzuimm 0
      2:       return {3'b001, r[12:2], 2'b00};                      // C.FLD
      3:       return {3'b100, r[12:2], 2'b00};                      // reserved
      4:       return {3'b101, r[12:2], 2'b00};                      // C.FSD
      5:       return {3'b011, 1'b0, 5'd2, 5'd0, 2'b01};             // C.ADDI16SP 0
      6:       return {3'b011, 1'b0, (r[11:7] == 5'd2) ? 5'd3 : r[11:7], 5'd0, 2'b01}; // C.LUI 0
      7:       return {3'b100, 1'b1, 1'b0, r[10], r[9:2], 2'b01};    // C.SRLI/SRAI shamt[5]
      8:       return {3'b100, 1'b1, 2'b11, r[9:2], 2'b01};          // RV64 C.SUBW etc.
      9:       return {3'b000, 1'b1, r[11:2], 2'b10};                // C.SLLI shamt[5]
      10:      return {r[0] ? 3'b001 : 3'b101, r[12:2], 2'b10};      // C.FLDSP, C.FSDSP
      11:      return {3'b010, r[12], 5'd0, r[6:2], 2'b10};          // C.LWSP rd 0
      default: return {3'b100, 1'b0, 5'd0, 5'd0, 2'b10};             // C.JR rs1 0
    endcase
  endfunction

  function logic [15:0] rand_rvc();
    logic [15:0] r;
    if (rng.chance(cfg.p_illegal)) begin
      return illegal_rvc();
    end
    r = 16'(rng.next());
    r[1:0] = 2'(rng.below(3));
    return r;
  endfunction

  function logic [15:0] rand_first();
    logic [15:0] r;
    r = 16'(rng.next());
    r[1:0] = 2'b11;
    return r;
  endfunction

  // Fills the halfwords of a new line from its first valid halfword, following the parcel
  // structure that starts with the current carry
  function void fill(od_align_line l);
    bit c;
    c = carry;
    for (int h = 0; h < 4; h++) begin
      if (l.fault) begin
        l.hw[h] = 16'h0000;
      end else if (h < int'(l.first)) begin
        l.hw[h] = 16'(rng.next());
      end else if (c) begin
        l.hw[h] = 16'(rng.next());
        c       = 1'b0;
      end else if (rng.chance(cfg.p_rvc)) begin
        l.hw[h] = rand_rvc();
      end else begin
        l.hw[h] = rand_first();
        c       = 1'b1;
      end
    end
  endfunction

  // The next line write. Updates the stream state and the expected instruction sequence.
  function od_align_line next_line();
    od_align_line l;
    kind_e        kind[4];
    int unsigned  ends[$];
    int unsigned  firsts[$];
    bit           c;
    if (reuse) begin
      l       = rest.copy();
      l.first = 32'(next_addr[2:1]);
    end else begin
      l       = new();
      l.addr  = next_addr[31:3];
      l.first = 32'(next_addr[2:1]);
      l.fault = rng.chance(cfg.p_fault);
      fill(l);
    end
    l.taken    = 1'b0;
    l.target   = 32'd0;
    l.loop_end = 2'b00;
    l.last     = 3;
    // Parcel structure of the valid halfwords, from the actual data
    c = carry;
    for (int unsigned h = l.first; h < 4; h++) begin
      if (c) begin
        kind[h] = KindSecond;
        c       = 1'b0;
      end else if (l.hw[h][1:0] == 2'b11) begin
        kind[h] = KindFirst;
        c       = 1'b1;
      end else begin
        kind[h] = KindRvc;
      end
      if (kind[h] == KindFirst) begin
        firsts.push_back(h);
      end else begin
        ends.push_back(h);
      end
    end
    reuse = 1'b0;
    if (rng.chance(cfg.p_taken)) begin
      if (firsts.size() > 0 && rng.chance(cfg.p_taken_first)) begin
        l.last  = firsts[rng.below(firsts.size())];
        l.taken = 1'b1;
      end else if (ends.size() > 0) begin
        l.last  = ends[rng.below(ends.size())];
        l.taken = 1'b1;
      end
    end else if (l.first < 3 && rng.chance(cfg.p_split)) begin
      l.last = l.first + rng.below(3 - l.first);
      reuse  = 1'b1;
      rest   = l.copy();
    end
    if (l.taken) begin
      l.target = rand_target();
      if (rng.chance(cfg.p_loop_end)) begin
        l.loop_end = 2'(1 + rng.below(3));
      end
    end
    record(l);
    if (l.taken) begin
      next_addr = l.target;
    end else if (reuse) begin
      next_addr = l.hw_addr(l.last + 1);
    end else begin
      next_addr = {l.addr + 29'd1, 3'b000};
    end
    return l;
  endfunction

  // Appends the instructions of the valid halfwords of l to the expected sequence
  function void record(od_align_line l);
    exp_inst_t e;
    for (int unsigned h = l.first; h <= l.last; h++) begin
      if (carry) begin
        exp_q[$].p1       = l.hw[h];
        exp_q[$].fault_hi = !exp_q[$].fault && l.fault;
        exp_q[$].fault    = exp_q[$].fault || l.fault;
        carry             = 1'b0;
      end else begin
        e.pc       = l.hw_addr(h);
        e.p0       = l.hw[h];
        e.p1       = 16'h0000;
        e.wide     = (l.hw[h][1:0] == 2'b11);
        e.fault    = l.fault;
        e.fault_hi = 1'b0;
        exp_q.push_back(e);
        carry = e.wide;
      end
    end
  endfunction
endclass
