// od_test_factory: creates the test named by +test= (test classes are listed here by name).
class od_test_factory;

  static function od_test_base create(od_env_pkg::od_tb_cfg c, virtual od_tb_if v,
                                      od_env_pkg::od_backdoor b);
    case (c.test_class)
      "reset": begin
        od_test_reset t;
        t = new(c, v, b);
        return t;
      end
      "program": begin
        od_test_program t;
        t = new(c, v, b);
        return t;
      end
      "axi_errors": begin
        od_test_axi_errors t;
        t = new(c, v, b);
        return t;
      end
      "axi_traffic": begin
        od_test_axi_traffic t;
        t = new(c, v, b);
        return t;
      end
      "axi_starve": begin
        od_test_axi_starve t;
        t = new(c, v, b);
        return t;
      end
      "axi_wrap": begin
        od_test_axi_wrap t;
        t = new(c, v, b);
        return t;
      end
      "fir_axi": begin
        od_test_fir_axi t;
        t = new(c, v, b);
        return t;
      end
      "irq": begin
        od_test_irq t;
        t = new(c, v, b);
        return t;
      end
      "irq_reset": begin
        od_test_irq_reset t;
        t = new(c, v, b);
        return t;
      end
      "ind_biu": begin
        od_test_ind_biu t;
        t = new(c, v, b);
        return t;
      end
      "ic": begin
        od_test_ic t;
        t = new(c, v, b);
        return t;
      end
      "ind_axi_slave": begin
        od_test_ind_axi_slave t;
        t = new(c, v, b);
        return t;
      end
      "ecc_axi": begin
        od_test_ecc_axi t;
        t = new(c, v, b);
        return t;
      end
      "ecc_boot": begin
        od_test_ecc_boot t;
        t = new(c, v, b);
        return t;
      end
      "dbg": begin
        od_test_dbg t;
        t = new(c, v, b);
        return t;
      end
      default: begin
        od_test_program t;
        c.config_error = {"unknown test class ", c.test_class};
        t = new(c, v, b);
        return t;
      end
    endcase
  endfunction

endclass
