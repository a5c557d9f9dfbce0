// od_tb_backdoor_if: program loading into the TCM bank RAMs of the design, by hierarchical
// reference to the behavioural arrays of od_ram_1p (simulation only). This is the only file
// of the environment that names design instances:
//   tb_top.dut.g_itcm[b].u_bank.u_ram.mem   64-bit lines, bank b = line address bit 0,
//                                           index = (line offset within ITCM) >> 1
//   tb_top.dut.g_xdtcm[b].u_bank.u_ram.mem  32-bit words, bank b = word address bit 0,
//   tb_top.dut.g_ydtcm[b].u_bank.u_ram.mem  index = (word offset within the DTCM) >> 1
interface od_tb_backdoor_if;

  function automatic void itcm_write_line(int unsigned line, logic [63:0] data);
    // bits above the data (room for check bits) are cleared
    if (line[0] == 1'b0) begin
      tb_top.dut.g_itcm[0].u_bank.u_ram.mem[line >> 1] = '0;
      tb_top.dut.g_itcm[0].u_bank.u_ram.mem[line >> 1][63:0] = data;
    end else begin
      tb_top.dut.g_itcm[1].u_bank.u_ram.mem[line >> 1] = '0;
      tb_top.dut.g_itcm[1].u_bank.u_ram.mem[line >> 1][63:0] = data;
    end
  endfunction

  function automatic logic [63:0] itcm_read_line(int unsigned line);
    if (line[0] == 1'b0) return tb_top.dut.g_itcm[0].u_bank.u_ram.mem[line >> 1][63:0];
    return tb_top.dut.g_itcm[1].u_bank.u_ram.mem[line >> 1][63:0];
  endfunction

  function automatic void xdtcm_write_word(int unsigned word, logic [31:0] data);
    if (word[0] == 1'b0) begin
      tb_top.dut.g_xdtcm[0].u_bank.u_ram.mem[word >> 1] = '0;
      tb_top.dut.g_xdtcm[0].u_bank.u_ram.mem[word >> 1][31:0] = data;
    end else begin
      tb_top.dut.g_xdtcm[1].u_bank.u_ram.mem[word >> 1] = '0;
      tb_top.dut.g_xdtcm[1].u_bank.u_ram.mem[word >> 1][31:0] = data;
    end
  endfunction

  function automatic logic [31:0] xdtcm_read_word(int unsigned word);
    if (word[0] == 1'b0) return tb_top.dut.g_xdtcm[0].u_bank.u_ram.mem[word >> 1][31:0];
    return tb_top.dut.g_xdtcm[1].u_bank.u_ram.mem[word >> 1][31:0];
  endfunction

  function automatic void ydtcm_write_word(int unsigned word, logic [31:0] data);
    if (word[0] == 1'b0) begin
      tb_top.dut.g_ydtcm[0].u_bank.u_ram.mem[word >> 1] = '0;
      tb_top.dut.g_ydtcm[0].u_bank.u_ram.mem[word >> 1][31:0] = data;
    end else begin
      tb_top.dut.g_ydtcm[1].u_bank.u_ram.mem[word >> 1] = '0;
      tb_top.dut.g_ydtcm[1].u_bank.u_ram.mem[word >> 1][31:0] = data;
    end
  endfunction

  function automatic logic [31:0] ydtcm_read_word(int unsigned word);
    if (word[0] == 1'b0) return tb_top.dut.g_ydtcm[0].u_bank.u_ram.mem[word >> 1][31:0];
    return tb_top.dut.g_ydtcm[1].u_bank.u_ram.mem[word >> 1][31:0];
  endfunction

endinterface
