// od_test_program: runs the program from reset to its tohost store, every retired instruction
// checked against the reference model.
class od_test_program extends od_test_base;

  function new(od_env_pkg::od_tb_cfg c, virtual od_tb_if v, od_env_pkg::od_backdoor b);
    super.new(c, v, b);
  endfunction

  virtual task body();
    load_and_start();
    env.wait_done();
  endtask

endclass
