// od_tb_backdoor_if: program loading into the TCM bank RAMs of the design, by hierarchical
// calls of the backdoor functions of od_ram_1p (sim_write, sim_read; simulation only), which
// reach the behavioural array or, in the macro build, the macro models. This is the only file
// of the environment that names design instances:
//   tb_top.dut.g_itcm[b].u_bank.u_ram   64-bit lines, bank b = line address bit 0,
//                                       index = (line offset within ITCM) >> 1
//   tb_top.dut.g_xdtcm[b].u_bank.u_ram  32-bit words, bank b = word address bit 0,
//   tb_top.dut.g_ydtcm[b].u_bank.u_ram  index = (word offset within the DTCM) >> 1
// Every word is written with valid check bits from the bench's own encoder (od_tb_ecc_pkg, the
// RAM word layouts of doc/tcm.rst, ECC); reads return the data bits.
interface od_tb_backdoor_if;

  import od_tb_ecc_pkg::*;

  function automatic void itcm_write_line(int unsigned line, logic [63:0] data);
    if (line[0] == 1'b0) begin
      tb_top.dut.g_itcm[0].u_bank.u_ram.sim_write(line >> 1, tb_ecc_itcm_word(data));
    end else begin
      tb_top.dut.g_itcm[1].u_bank.u_ram.sim_write(line >> 1, tb_ecc_itcm_word(data));
    end
  endfunction

  function automatic logic [63:0] itcm_read_line(int unsigned line);
    if (line[0] == 1'b0) begin
      return tb_ecc_itcm_data(tb_top.dut.g_itcm[0].u_bank.u_ram.sim_read(line >> 1));
    end
    return tb_ecc_itcm_data(tb_top.dut.g_itcm[1].u_bank.u_ram.sim_read(line >> 1));
  endfunction

  function automatic void xdtcm_write_word(int unsigned word, logic [31:0] data);
    if (word[0] == 1'b0) begin
      tb_top.dut.g_xdtcm[0].u_bank.u_ram.sim_write(word >> 1, tb_ecc_dtcm_word(data));
    end else begin
      tb_top.dut.g_xdtcm[1].u_bank.u_ram.sim_write(word >> 1, tb_ecc_dtcm_word(data));
    end
  endfunction

  function automatic logic [31:0] xdtcm_read_word(int unsigned word);
    if (word[0] == 1'b0) return 32'(tb_top.dut.g_xdtcm[0].u_bank.u_ram.sim_read(word >> 1));
    return 32'(tb_top.dut.g_xdtcm[1].u_bank.u_ram.sim_read(word >> 1));
  endfunction

  function automatic void ydtcm_write_word(int unsigned word, logic [31:0] data);
    if (word[0] == 1'b0) begin
      tb_top.dut.g_ydtcm[0].u_bank.u_ram.sim_write(word >> 1, tb_ecc_dtcm_word(data));
    end else begin
      tb_top.dut.g_ydtcm[1].u_bank.u_ram.sim_write(word >> 1, tb_ecc_dtcm_word(data));
    end
  endfunction

  function automatic logic [31:0] ydtcm_read_word(int unsigned word);
    if (word[0] == 1'b0) return 32'(tb_top.dut.g_ydtcm[0].u_bank.u_ram.sim_read(word >> 1));
    return 32'(tb_top.dut.g_ydtcm[1].u_bank.u_ram.sim_read(word >> 1));
  endfunction

endinterface
