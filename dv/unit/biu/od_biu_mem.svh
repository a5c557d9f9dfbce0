// od_biu_mem: a byte-addressed memory over the whole 32-bit space; bytes never written hold
// init_byte(address). Used as the slave's memory and as the program-order reference.
class od_biu_mem;
  bit [7:0] wr[bit [31:0]];

  function bit [7:0] rd(bit [31:0] a);
    return wr.exists(a) ? wr[a] : init_byte(a);
  endfunction

  // Write the enabled bytes of a 32-bit word (word address a[31:2])
  function void write_word(bit [31:0] a, bit [3:0] be, bit [31:0] d);
    for (int k = 0; k < 4; k++) begin
      if (be[k]) wr[{a[31:2], 2'(k)}] = d[8*k+:8];
    end
  endfunction

  // The 64-bit beat at the line address of a
  function bit [63:0] beat(bit [31:0] a);
    bit [63:0] v;
    for (int k = 0; k < 8; k++) v[8*k+:8] = rd({a[31:3], 3'(k)});
    return v;
  endfunction

  function void copy_from(od_biu_mem m);
    wr = m.wr;
  endfunction
endclass
