// od_hwloop_iss: architectural model of the loop registers, written from the instruction-set
// page (LPSETUP, loop semantics, LBCTL, further rules) and the registers page (loop CSRs,
// odlbctl). step() executes one instruction and returns what the commit must show.
typedef struct {
  int unsigned next_pc;   // next PC in program order
  bit          taken;     // taken control transfer (jump, LPSETUP with count zero)
  bit [1:0]    edge_vec;  // back edge of loop 1 / loop 0
  bit [1:0]    reach;     // reached the end of active loop 1 / loop 0 (count decremented)
  bit          chg;       // serializing change of loop or loop-buffer state (refetch)
  bit          unlock;    // unlock all lines
  bit          inval;     // invalidate all lines
} od_hwl_step_t;

class od_hwloop_iss;
  int unsigned start_pc[2];
  int unsigned end_pc[2];
  int unsigned cnt[2];
  bit          lock;

  function new();
    reset();
  endfunction

  function void reset();
    start_pc = '{0, 0};
    end_pc   = '{0, 0};
    cnt      = '{0, 0};
    lock     = 0;
  endfunction

  function logic [31:0] csr_read(logic [11:0] a);
    case (a)
      od_isa_pkg::CSR_LP0START: return start_pc[0];
      od_isa_pkg::CSR_LP0END:   return end_pc[0];
      od_isa_pkg::CSR_LP0COUNT: return cnt[0];
      od_isa_pkg::CSR_LP1START: return start_pc[1];
      od_isa_pkg::CSR_LP1END:   return end_pc[1];
      od_isa_pkg::CSR_LP1COUNT: return cnt[1];
      od_isa_pkg::CSR_ODLBCTL:  return {31'd0, lock};
      default:                  return 0;
    endcase
  endfunction

  function od_hwl_step_t step(int unsigned pc, od_hwl_instr_t i);
    od_hwl_step_t r;
    r = '{next_pc: pc + i.len, default: 0};
    case (i.kind)
      K_JUMP: begin
        r.taken   = 1;
        r.next_pc = i.target;
        return r;
      end
      K_LPSETUP: begin
        // no refetch: fetch has the new loop from the setup's E1 exit (doc/hwloop.rst)
        start_pc[i.lid]    = pc + 4;
        end_pc[i.lid]      = i.end_pc;
        cnt[i.lid]         = i.count;
        if (i.count == 0) begin
          r.taken   = 1;
          r.next_pc = i.end_pc;
          return r;
        end
      end
      K_CSRW: begin
        r.chg = 1;
        case (i.csr)
          od_isa_pkg::CSR_LP0START: start_pc[0] = i.value & ~1;
          od_isa_pkg::CSR_LP0END:   end_pc[0] = i.value & ~1;
          od_isa_pkg::CSR_LP0COUNT: cnt[0] = i.value;
          od_isa_pkg::CSR_LP1START: start_pc[1] = i.value & ~1;
          od_isa_pkg::CSR_LP1END:   end_pc[1] = i.value & ~1;
          od_isa_pkg::CSR_LP1COUNT: cnt[1] = i.value;
          od_isa_pkg::CSR_ODLBCTL: begin
            lock     = i.value[0];
            r.unlock = i.value[1];
            r.inval  = i.value[2];
          end
          default: ;
        endcase
      end
      K_LBCTL: begin
        r.chg = 1;
        case (i.op)
          0: lock = 0;
          1: lock = 1;
          2: r.unlock = 1;
          default: r.inval = 1;
        endcase
      end
      default: ;
    endcase
    // Loop-end check with the state after the instruction's own writes; loop 0 first.
    for (int l = 0; l < 2; l++) begin
      if ((cnt[l] != 0) && (pc + i.len == end_pc[l])) begin
        r.reach[l] = 1;
        if (cnt[l] > 1) begin
          cnt[l]--;
          r.edge_vec[l] = 1;
          r.next_pc     = start_pc[l];
          break;
        end
        cnt[l] = 0;
      end
    end
    return r;
  endfunction
endclass
