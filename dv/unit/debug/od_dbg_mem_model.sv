// od_dbg_mem_model: responders on the memory-side ports of od_dbg, written from doc/tcm.rst
// (debug requester of a TCM arbiter) and doc/debug.rst (BIU debug port, loop-buffer debug read
// port). TCM: a request is granted in a cycle with probability p_gnt; a write updates the
// enabled bytes at the grant, a read returns rvalid and the word one cycle after the grant.
// BIU: grant with probability p_biu_gnt, one response 1..biu_lat_max cycles later, a bus error
// for addresses with [31:16] = BIU_ERR_HI. Loop buffer: the line (set, way) one cycle after the
// request. Requests that change before their grant, offsets outside a TCM, a missing or late
// loop-buffer invalidation after an ITCM write and overlapping requests count as model errors.
module od_dbg_mem_model
  import od_pkg::*;
  import od_dbg_pkg::*;
  import od_dbg_tb_cfg_pkg::*;
(
    od_dbg_core_if cif
);

  bit rnd_gnt_i;
  bit rnd_gnt_x;
  bit rnd_gnt_y;
  bit rnd_gnt_b;

  assign cif.itcm_gnt  = cif.itcm_req.valid && rnd_gnt_i;
  assign cif.xdtcm_gnt = cif.xdtcm_req.valid && rnd_gnt_x;
  assign cif.ydtcm_gnt = cif.ydtcm_req.valid && rnd_gnt_y;
  initial begin
    for (int i = 0; i < ITCM_LINES; i++) cif.itcm_mem[i] = tcm_init_word(0, i);
    for (int i = 0; i < XDTCM_WORDS; i++) cif.xdtcm_mem[i] = tcm_init_word(1, i) [31:0];
    for (int i = 0; i < YDTCM_WORDS; i++) cif.ydtcm_mem[i] = tcm_init_word(2, i) [31:0];
  end

  task automatic model_error(string what);
    cif.model_errors++;
    $display("%t FAIL memory model: %s", $time, what);
  endtask

  function automatic logic [31:0] merge32(logic [31:0] old, logic [31:0] data, logic [3:0] be);
    logic [31:0] r;
    r = old;
    for (int b = 0; b < 4; b++) if (be[b]) r[8*b+:8] = data[8*b+:8];
    return r;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // TCM responders
  // ---------------------------------------------------------------------------------------------
  od_tcm_pkg::od_itcm_req_t itcm_prev;
  od_tcm_pkg::od_dtcm_req_t xdtcm_prev;
  od_tcm_pkg::od_dtcm_req_t ydtcm_prev;
  bit                       itcm_wait;  // a request was refused last cycle
  bit                       xdtcm_wait;
  bit                       ydtcm_wait;
  bit                       inval_due;  // an ITCM write was granted last cycle

  always @(posedge cif.clk or negedge cif.rst_core_n) begin
    if (!cif.rst_core_n) begin
      cif.itcm_rsp  <= '0;
      cif.xdtcm_rsp <= '0;
      cif.ydtcm_rsp <= '0;
      itcm_wait     <= 1'b0;
      xdtcm_wait    <= 1'b0;
      ydtcm_wait    <= 1'b0;
      inval_due     <= 1'b0;
    end else if (!cif.rst_dbg_core_n) begin
      // A debug reset withdraws a waiting request and drops a pending invalidation
      cif.itcm_rsp  <= '0;
      cif.xdtcm_rsp <= '0;
      cif.ydtcm_rsp <= '0;
      itcm_wait     <= 1'b0;
      xdtcm_wait    <= 1'b0;
      ydtcm_wait    <= 1'b0;
      inval_due     <= 1'b0;
    end else begin
      int unsigned n;
      // ITCM
      cif.itcm_rsp <= '0;
      if (itcm_wait && (!cif.itcm_req.valid || (cif.itcm_req != itcm_prev))) begin
        model_error("ITCM request changed before its grant");
      end
      if (cif.itcm_req.valid && ((32'(cif.itcm_req.addr) & ~(CFG.itcm_bytes - 1)) != 0)) begin
        model_error("ITCM offset outside the ITCM");
      end
      if (cif.itcm_gnt) begin
        n = 32'(cif.itcm_req.addr) >> 3;
        if (cif.itcm_req.we) begin
          for (int b = 0; b < 8; b++) begin
            if (cif.itcm_req.be[b]) cif.itcm_mem[n][8*b+:8] = cif.itcm_req.wdata[8*b+:8];
          end
          cif.itcm_wr_grants++;
        end else begin
          cif.itcm_rsp.rvalid <= 1'b1;
          cif.itcm_rsp.rdata  <= cif.itcm_mem[n];
        end
      end
      itcm_wait <= cif.itcm_req.valid && !cif.itcm_gnt;
      itcm_prev <= cif.itcm_req;
      // Loop-buffer invalidation exactly one cycle after an ITCM write grant
      if (cif.lb_inval != inval_due) model_error("loop-buffer invalidation missing or unexpected");
      if (cif.lb_inval) cif.lb_inval_pulses++;
      inval_due     <= cif.itcm_gnt && cif.itcm_req.we;
      // X DTCM
      cif.xdtcm_rsp <= '0;
      if (xdtcm_wait && (!cif.xdtcm_req.valid || (cif.xdtcm_req != xdtcm_prev))) begin
        model_error("X DTCM request changed before its grant");
      end
      if (cif.xdtcm_req.valid && ((32'(cif.xdtcm_req.addr) & ~(CFG.xdtcm_bytes - 1)) != 0)) begin
        model_error("X DTCM offset outside the X DTCM");
      end
      if (cif.xdtcm_gnt) begin
        n = 32'(cif.xdtcm_req.addr) >> 2;
        if (cif.xdtcm_req.we) begin
          cif.xdtcm_mem[n] = merge32(cif.xdtcm_mem[n], cif.xdtcm_req.wdata, cif.xdtcm_req.be);
        end else begin
          cif.xdtcm_rsp.rvalid <= 1'b1;
          cif.xdtcm_rsp.rdata  <= cif.xdtcm_mem[n];
        end
      end
      xdtcm_wait    <= cif.xdtcm_req.valid && !cif.xdtcm_gnt;
      xdtcm_prev    <= cif.xdtcm_req;
      // Y DTCM
      cif.ydtcm_rsp <= '0;
      if (ydtcm_wait && (!cif.ydtcm_req.valid || (cif.ydtcm_req != ydtcm_prev))) begin
        model_error("Y DTCM request changed before its grant");
      end
      if (cif.ydtcm_req.valid && ((32'(cif.ydtcm_req.addr) & ~(CFG.ydtcm_bytes - 1)) != 0)) begin
        model_error("Y DTCM offset outside the Y DTCM");
      end
      if (cif.ydtcm_gnt) begin
        n = 32'(cif.ydtcm_req.addr) >> 2;
        if (cif.ydtcm_req.we) begin
          cif.ydtcm_mem[n] = merge32(cif.ydtcm_mem[n], cif.ydtcm_req.wdata, cif.ydtcm_req.be);
        end else begin
          cif.ydtcm_rsp.rvalid <= 1'b1;
          cif.ydtcm_rsp.rdata  <= cif.ydtcm_mem[n];
        end
      end
      ydtcm_wait <= cif.ydtcm_req.valid && !cif.ydtcm_gnt;
      ydtcm_prev <= cif.ydtcm_req;
      if ((int'(cif.itcm_req.valid) + int'(cif.xdtcm_req.valid) + int'(cif.ydtcm_req.valid) +
           int'(cif.biu_req.valid)) > 1) begin
        model_error("two memory requests at once");
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // BIU responder
  // ---------------------------------------------------------------------------------------------
  logic            [31:0] biu_mem                                               [logic [29:0]];
  bit                     biu_busy;  // a granted request waits for its response
  int unsigned            biu_wait;
  od_dbg_biu_req_t        biu_q;
  od_dbg_biu_req_t        biu_prev;
  bit                     biu_refused;

  assign cif.biu_gnt = cif.biu_req.valid && rnd_gnt_b && !biu_busy;

  function automatic logic [31:0] biu_word(logic [31:0] addr);
    if (biu_mem.exists(addr[31:2])) return biu_mem[addr[31:2]];
    return biu_init_word(addr);
  endfunction

  always @(posedge cif.clk or negedge cif.rst_core_n) begin
    if (!cif.rst_core_n) begin
      cif.biu_rsp <= '0;
      biu_busy    <= 1'b0;
      biu_refused <= 1'b0;
    end else begin
      cif.biu_rsp <= '0;
      if (biu_refused && cif.rst_dbg_core_n &&
          (!cif.biu_req.valid || (cif.biu_req != biu_prev))) begin
        model_error("BIU request changed before its grant");
      end
      if (cif.biu_req.valid && (cif.biu_req.be != dbg_be(
              cif.biu_req.size, cif.biu_req.addr[1:0]
          ))) begin
        model_error("BIU byte enables do not match size and address");
      end
      if (cif.biu_gnt) begin
        biu_q    <= cif.biu_req;
        biu_busy <= 1'b1;
        biu_wait <= $urandom_range(cif.biu_lat_max - 1, cif.biu_lat_min - 1);
      end else if (biu_busy) begin
        if (biu_wait == 0) begin
          biu_busy          <= 1'b0;
          cif.biu_rsp.valid <= 1'b1;
          cif.biu_rsp.err   <= (biu_q.addr[31:16] == BIU_ERR_HI);
          if (biu_q.addr[31:16] != BIU_ERR_HI) begin
            if (biu_q.we) begin
              biu_mem[biu_q.addr[31:2]] = merge32(biu_word(biu_q.addr), biu_q.wdata, biu_q.be);
            end else begin
              cif.biu_rsp.rdata <= biu_word(biu_q.addr);
            end
          end
        end else begin
          biu_wait <= biu_wait - 1;
        end
      end
      biu_refused <= cif.biu_req.valid && !cif.biu_gnt;
      biu_prev    <= cif.biu_req;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Loop-buffer debug read port
  // ---------------------------------------------------------------------------------------------
  always @(posedge cif.clk or negedge cif.rst_core_n) begin
    if (!cif.rst_core_n) begin
      cif.lb_valid <= 1'b0;
    end else begin
      int unsigned i;
      cif.lb_valid <= cif.lb_req;
      if (cif.lb_req) begin
        i = ((LB_WAY_W > 0) ? int'(cif.lb_way) : 0) * LB_SETS +
            ((LB_IDX_W > 0) ? int'(cif.lb_set) : 0);
        cif.lb_line <= cif.lbm_line[i];
        cif.lb_v    <= cif.lbm_v[i];
        cif.lb_e    <= cif.lbm_e[i];
        cif.lb_l    <= cif.lbm_l[i];
        cif.lb_data <= cif.lbm_data[i];
        cif.lb_reads++;
      end
    end
  end

  always @(posedge cif.clk) begin
    rnd_gnt_i <= ($urandom_range(99) < cif.p_gnt);
    rnd_gnt_x <= ($urandom_range(99) < cif.p_gnt);
    rnd_gnt_y <= ($urandom_range(99) < cif.p_gnt);
    rnd_gnt_b <= ($urandom_range(99) < cif.p_biu_gnt);
  end

endmodule
