// od_tb_backdoor: the implementation of od_env_pkg::od_backdoor over the interface
// od_tb_backdoor_if instantiated in tb_top (included by od_tb_backdoor_pkg).
class od_tb_backdoor extends od_env_pkg::od_backdoor;

  virtual od_tb_backdoor_if vif;

  function new(virtual od_tb_backdoor_if v);
    vif = v;
  endfunction

  virtual function void itcm_write_line(int unsigned line, logic [63:0] data);
    vif.itcm_write_line(line, data);
  endfunction
  virtual function logic [63:0] itcm_read_line(int unsigned line);
    return vif.itcm_read_line(line);
  endfunction
  virtual function void xdtcm_write_word(int unsigned word, logic [31:0] data);
    vif.xdtcm_write_word(word, data);
  endfunction
  virtual function logic [31:0] xdtcm_read_word(int unsigned word);
    return vif.xdtcm_read_word(word);
  endfunction
  virtual function void ydtcm_write_word(int unsigned word, logic [31:0] data);
    vif.ydtcm_write_word(word, data);
  endfunction
  virtual function logic [31:0] ydtcm_read_word(int unsigned word);
    return vif.ydtcm_read_word(word);
  endfunction

endclass
