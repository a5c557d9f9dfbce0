// od_align_line: one line write of the fetch side (the fl_* fields of the line write interface).
class od_align_line;
  od_pkg::line_addr_t addr;
  int unsigned        first;     // fl_start_i
  int unsigned        last;      // fl_end_i
  logic [15:0]        hw[4];     // halfword i = fl_data_i[16*i+15:16*i]
  bit                 fault;
  bit                 taken;
  logic [31:0]        target;
  logic [1:0]         loop_end;

  function logic [63:0] data();
    return {hw[3], hw[2], hw[1], hw[0]};
  endfunction

  function logic [31:0] hw_addr(int unsigned h);
    return {addr, 3'b000} + 32'(2 * h);
  endfunction

  function od_align_line copy();
    od_align_line l;
    l = new();
    l.addr     = addr;
    l.first    = first;
    l.last     = last;
    l.hw       = hw;
    l.fault    = fault;
    l.taken    = taken;
    l.target   = target;
    l.loop_end = loop_end;
    return l;
  endfunction

  function string str();
    return $sformatf("line %08h hw[%0d..%0d] data %016h fault %0b taken %0b target %08h le %02b",
                     {addr, 3'b000}, first, last, data(), fault, taken, target, loop_end);
  endfunction
endclass
