// od_align_model: cycle model of od_align written from the align unit's specification (sections
// Instruction stream, Fetch queue, Bundle, consume and Cycle model). State: the lines held, in
// queue order, and the read position (halfword of the oldest unconsumed instruction in the
// oldest line; the first valid halfword of the next line written when the queue is empty).
// bundle() forms the bundle of the current cycle from the state; step() applies the rising edge.
class od_align_model;
  od_align_line q[$];
  int unsigned  pos;

  // Result of cutting one instruction from the stream
  typedef struct {
    bit             complete;
    od_pkg::od_inst_t inst;
    int unsigned    line_hi;    // queue index of the line of the last parcel
    int unsigned    next_line;  // position after the instruction: queue index ...
    int unsigned    next_hw;    // ... and halfword (meaningless when next_line == q.size())
  } cut_t;

  function void reset();
    q.delete();
    pos = 0;
  endfunction

  function int unsigned count();
    return q.size();
  endfunction

  // Cuts the instruction whose first parcel is halfword h of queue entry li
  function cut_t cut(int unsigned li, int unsigned h);
    cut_t        r;
    int unsigned li2;
    int unsigned h2;
    int          eline;
    logic [15:0] p0;
    logic [15:0] p1;
    r.complete  = 1'b0;
    r.inst      = '0;
    r.line_hi   = 0;
    r.next_line = 0;
    r.next_hw   = 0;
    p0         = q[li].hw[h];
    r.inst.pc  = q[li].hw_addr(h);
    eline      = -1;
    if (p0[1:0] != 2'b11) begin
      r.inst.rvc   = 1'b1;
      r.inst.raw   = {16'h0000, p0};
      r.inst.instr = od_align_rvc_ref::expand(p0);
      r.inst.fault = q[li].fault ? od_pkg::FETCH_ACCESS : od_pkg::FETCH_OK;
      li2          = li;
      h2           = h;
      if (h == q[li].last) begin
        eline = li;
      end
    end else begin
      if (h < q[li].last) begin
        li2 = li;
        h2  = h + 1;
      end else begin
        li2 = li + 1;
        if (li2 >= q.size()) begin
          return r;  // incomplete: the second parcel's line is not held yet
        end
        h2 = q[li2].first;
      end
      p1                 = q[li2].hw[h2];
      r.inst.rvc         = 1'b0;
      r.inst.raw         = {p1, p0};
      r.inst.instr       = {p1, p0};
      r.inst.fault       = (q[li].fault || q[li2].fault) ? od_pkg::FETCH_ACCESS :
                                                             od_pkg::FETCH_OK;
      r.inst.fault_upper = !q[li].fault && q[li2].fault;
      // The second parcel's line wins when both parcels end a line
      if (h2 == q[li2].last) begin
        eline = li2;
      end else if (h == q[li].last) begin
        eline = li;
      end
    end
    if (eline >= 0) begin
      r.inst.pred_taken  = q[eline].taken;
      r.inst.pred_target = q[eline].taken ? q[eline].target : 32'd0;
      r.inst.loop_end    = q[eline].loop_end;
    end
    r.inst.valid = 1'b1;
    r.complete   = 1'b1;
    r.line_hi    = li2;
    if (h2 < q[li2].last) begin
      r.next_line = li2;
      r.next_hw   = h2 + 1;
    end else begin
      r.next_line = li2 + 1;
      r.next_hw   = (li2 + 1 < q.size()) ? q[li2 + 1].first : 0;
    end
    return r;
  endfunction

  function od_pkg::od_bundle_t bundle();
    od_pkg::od_bundle_t b;
    cut_t               c0;
    cut_t               c1;
    b = '0;
    if (q.size() == 0) begin
      return b;
    end
    c0 = cut(0, pos);
    if (!c0.complete) begin
      return b;
    end
    b[0] = c0.inst;
    // inst[1] must lie in X (entry 0) or Y (entry 1)
    if (c0.next_line < q.size() && c0.next_line <= 1) begin
      c1 = cut(c0.next_line, c0.next_hw);
      if (c1.complete && c1.line_hi <= 1) begin
        b[1] = c1.inst;
      end
    end
    return b;
  endfunction

  // Rising edge: flush, or consume then free then append
  function void step(bit flush, od_align_line wr, int unsigned consume);
    cut_t c;
    if (flush) begin
      reset();
      return;
    end
    for (int unsigned k = 0; k < consume; k++) begin
      c = cut(0, pos);
      if (!c.complete) begin
        $fatal(1, "od_align_model: consume beyond the complete instructions");
      end
      for (int unsigned n = 0; n < c.next_line; n++) begin
        void'(q.pop_front());
      end
      pos = c.next_hw;
    end
    if (wr != null) begin
      if (q.size() == 0) begin
        pos = wr.first;
      end
      q.push_back(wr.copy());
    end
  endfunction
endclass
