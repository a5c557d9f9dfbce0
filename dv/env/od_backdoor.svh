// od_backdoor: access to the design's TCM arrays for program loading and read-back. The
// environment uses this abstract class only; the test bench top supplies the implementation
// (od_tb_backdoor, over od_tb_backdoor_if), which is the one place that names design instances.
virtual class od_backdoor;
  pure virtual function void itcm_write_line(int unsigned line, logic [63:0] data);
  pure virtual function logic [63:0] itcm_read_line(int unsigned line);
  pure virtual function void xdtcm_write_word(int unsigned word, logic [31:0] data);
  pure virtual function logic [31:0] xdtcm_read_word(int unsigned word);
  pure virtual function void ydtcm_write_word(int unsigned word, logic [31:0] data);
  pure virtual function logic [31:0] ydtcm_read_word(int unsigned word);
endclass
