// od_retire_txn: one retired instruction as seen on retire_o, with its position in time:
// core cycle, retire group (cycles in which something retired, counted from reset) and
// position in the group (0 older, 1 younger; a group of one is position 0 alone).
class od_retire_txn;

  od_pkg::od_retire_t rec;
  longint unsigned    cycle;
  longint unsigned    group;
  longint unsigned    seq;       // retire order, from 0
  int                 pos;
  int                 group_size;
  od_instr_info       info;

  function new(od_pkg::od_retire_t r, longint unsigned c, longint unsigned g,
               longint unsigned s, int p, int n);
    bit [31:0] raw_bits;
    bit        is_rvc;
    rec = r;
    cycle = c;
    group = g;
    seq = s;
    pos = p;
    group_size = n;
    // struct fields copied to locals first: Verilator 5.052 passes a packed-struct member
    // select as a constructor argument with the wrong width
    raw_bits = r.raw;
    is_rvc = r.rvc;
    info = new(raw_bits, is_rvc);
  endfunction

  function bit is_store_to(bit [31:0] addr);
    return !rec.trap && !rec.pred_off && rec.mem[0].kind == od_pkg::MEMK_STORE &&
           rec.mem[0].addr == addr;
  endfunction

endclass
