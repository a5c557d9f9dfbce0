// od_tcm_addr: word indices for the TCM testbench. Most accesses go to a small set of hot words
// per bank (the lowest and highest indices and a few random ones) so that reads meet recent
// writes, partial writes meet reads of the same word, and requesters collide; the rest are
// uniform over the bank.
class od_tcm_addr;
  od_tcm_rng   rng;
  od_tcm_cfg   cfg;
  int unsigned hot[$];

  function new(od_tcm_rng rng, od_tcm_cfg cfg);
    this.rng = rng;
    this.cfg = cfg;
    hot = '{0, 1, Words - 1, Words - 2};
    for (int i = 0; i < 4; i++) begin
      hot.push_back(rng.below(Words));
    end
  endfunction

  function int unsigned idx();
    if (rng.chance(cfg.p_hot)) return hot[rng.below(hot.size())];
    return rng.below(Words);
  endfunction

  // A byte offset of bank b with random bits below the bank word (they are ignored)
  function od_tcm_pkg::tcm_addr_t any(int unsigned b);
    return addr_of(b, idx(), rng.below(BEW));
  endfunction

  function word_t data();
    word_t d;
    for (int i = 0; i < DW; i += 32) begin
      d[i+:32] = rng.next();
    end
    return d;
  endfunction

  // Byte enables of a partial write (never all set, never empty)
  function be_t partial_be();
    be_t be;
    do begin
      be = be_t'(rng.next());
    end while (be == '0 || be == '1);
    return be;
  endfunction
endclass
