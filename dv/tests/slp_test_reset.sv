module slp_test_reset;

  import slp_pkg::*;
  import slp_model_pkg::*;
  import slp_tb_pkg::*;

`ifdef SLP_ENC
  localparam bit Encoder = 1'b1;
`else
  localparam bit Encoder = 1'b0;
`endif

  task automatic run(input string name, output bit found);
    found = 1;
    case (name)
      "reset_pin": reset_pin();
      "reset_soft": reset_soft();
      "reset_soft_parser": reset_soft_parser();
      default: found = 0;
    endcase
  endtask

  function automatic slp_gen gen();
    return tb_top.u_env.gen;
  endfunction

  task automatic traffic(int unsigned count);
    for (int unsigned i = 0; i < count; i++)
      tb_top.u_env.submit(tb_top.u_env.make_job(gen().random_job()));
  endtask

  // a request that must be answered RspAborted, waiting on the port
  function automatic void pending_request();
    slp_syn_item_t item;
    item.req = '0;
    item.req.op = SynRegular;
    item.req.ctx = CtxW'(HevcSplitCu);
    item.rsp = '0;
    item.mode = RspMustAbort;
    item.job_tag = 0;
    item.index = 0;
    tb_top.u_syn.push(item);
  endfunction

  // wait until bursts are in flight on the bus
  task automatic until_busy();
    for (int i = 0; i < 20000; i++) begin
      @(posedge tb_top.clk_i);
      if ((tb_top.wvalid || tb_top.u_mem.reads_out > 1) && tb_top.u_env.submitted > tb_top.u_env.completed + 1 && i > 200)
        break;
    end
  endtask

  // registers as a reset leaves them
  task automatic check_cleared(string after);
    logic [ApbDataW-1:0] value;
    tb_top.u_env.reg_read(RegDescHead, value);
    check(value == 0, $sformatf("DESC_HEAD %0d after %s", value, after));
    tb_top.u_env.reg_read(RegDescTail, value);
    check(value == 0, $sformatf("DESC_TAIL %0d after %s", value, after));
    tb_top.u_env.reg_read(RegCmplHead, value);
    check(value == 0, $sformatf("CMPL_HEAD %0d after %s", value, after));
    tb_top.u_env.reg_read(RegStatus, value);
    check(value == 0, $sformatf("STATUS %h after %s", value, after));
    tb_top.u_env.reg_read(RegCtrl, value);
    check(value == 0, $sformatf("CTRL %h after %s", value, after));
    tb_top.u_env.reg_read(RegWdogBase, value);
    check(value == WdogBaseReset, $sformatf("WDOG_BASE %0d after %s", value, after));
    tb_top.u_env.reg_read(RegJobCount, value);
    check(value == 0, $sformatf("JOB_COUNT %0d after %s", value, after));
  endtask

  // pin reset in mid-traffic with the interconnect, then first-cycle accesses
  task automatic reset_pin();
    logic [ApbDataW-1:0] id;
    longint unsigned rise;
    longint unsigned done_at;
    int unsigned accepted;

    for (int rep = 0; rep < 3; rep++) begin
      tb_top.u_env.start();
      traffic(8);
      until_busy();
      tb_top.u_env.cycles(gen().range(0, 300));

      // reset with a register read and a syntax request already waiting
      tb_top.u_env.monitor_on = 0;
      repeat (4) while (tb_top.u_apb.busy) @(posedge tb_top.clk_i);
      tb_top.u_env.cycles(2);
      while (tb_top.u_apb.busy) @(posedge tb_top.clk_i);
      tb_top.rst_ni <= 1'b0;
      tb_top.mem_rst_ni <= 1'b0;
      tb_top.syn_rst_ni <= 1'b0;
      @(posedge tb_top.clk_i);
      tb_top.u_env.forget_jobs();
      tb_top.u_env.cycles(gen().range(1, 6));
      pending_request();
      accepted = tb_top.u_syn.accepted;
      fork
        tb_top.u_apb.read(RegId, id);
        begin
          tb_top.u_env.cycles(2);
          tb_top.rst_ni <= 1'b1;
          tb_top.mem_rst_ni <= 1'b1;
          tb_top.syn_rst_ni <= 1'b1;
          @(posedge tb_top.clk_i);
          rise = cycle;
        end
      join
      done_at = tb_top.u_apb.last_done_cycle;
      // rise is the first clock edge after rst_ni rises; pready and syn_req_ready rise
      // together after the fifth
      check(done_at == rise + 5, $sformatf(
            "APB access waiting in reset completed %0d cycles after the reset, expected 5",
            done_at - rise
            ));
      check(id == (Encoder ? IdValueEnc : IdValueDec), $sformatf("ID reads %h after the reset", id
            ));
      while (tb_top.u_syn.accepted == accepted && cycle < rise + 20) @(posedge tb_top.clk_i);
      note($sformatf(
           "first APB access completed %0d cycles after the reset, the syntax request %0d",
           done_at - rise,
           tb_top.u_syn.last_accept_cycle - rise
           ));
      check(tb_top.u_syn.accepted > accepted, "syntax request never accepted after the reset");
      check(tb_top.u_syn.last_accept_cycle == done_at, $sformatf(
            "syntax request accepted %0d cycles after the first APB access, expected together",
            int'(tb_top.u_syn.last_accept_cycle) - int'(done_at)
            ));
      tb_top.u_env.cycles(20);
      check(tb_top.u_syn.idle(), "syntax request not answered after the reset");

      // an empty and usable queue
      check_cleared("the pin reset");
      tb_top.u_env.start();
      traffic(4);
      tb_top.u_env.finish_all();
    end
  endtask

  // soft reset in mid-burst with the bus running on
  task automatic reset_soft();
    logic [ApbDataW-1:0] value;
    longint unsigned start;
    int unsigned accepted;
    int unsigned reset_cycles;

    for (int rep = 0; rep < 3; rep++) begin
      tb_top.u_env.start();
      traffic(8);
      until_busy();
      tb_top.u_env.cycles(gen().range(0, 200));

      tb_top.u_env.monitor_on = 0;
      tb_top.u_apb.allow_waits = 1;
      reset_cycles = tb_top.engine_reset_cycles;
      tb_top.u_env.set_ctrl(32'(1) << CtrlSoftReset);
      tb_top.u_syn.expect_all_aborted();
      tb_top.u_syn.drop_unsent();

      // every request owed an answer is answered aborted; new ones wait for the reset
      pending_request();
      start = cycle;
      do begin
        tb_top.u_apb.read(RegCtrl, value);
      end while (value[CtrlSoftReset] && cycle - start < 100000);
      check(!value[CtrlSoftReset], "soft reset did not complete");
`ifndef SLP_GATES
      check(tb_top.engine_reset_cycles > reset_cycles,
            "the port check of the engine reset never ran in the soft reset");
`endif
      accepted = tb_top.u_syn.accepted;
      pending_request();
      tb_top.u_apb.read(RegIrqStatus, value);
      check(value == (32'(1) << IrqSoftResetDone), $sformatf(
            "IRQ_STATUS %h after the soft reset, expected SOFT_RESET_DONE alone", value));
      tb_top.u_env.cycles(8);
      check(tb_top.u_syn.accepted > accepted, "syntax request not accepted after the soft reset");
      // wait for the queued requests too, which may still be presented after the reset
      while (!tb_top.u_syn.idle() && cycle - start < 200000) tb_top.u_env.cycles(8);
      check(tb_top.u_syn.idle(), "requests left unsent or unanswered by the soft reset");
      tb_top.u_apb.allow_waits = 0;
      tb_top.u_env.reg_write(RegIrqStatus, 32'h7F);

      tb_top.u_env.forget_jobs();
      check_cleared("the soft reset");
      tb_top.u_env.start();
      traffic(4);
      tb_top.u_env.finish_all();
    end
  endtask

  // soft reset while the parser waits for responses
  task automatic reset_soft_parser();
    slp_tb_job job;
    logic [ApbDataW-1:0] value;
    longint unsigned start;

    for (int rep = 0; rep < 3; rep++) begin
      tb_top.u_env.start();
      job = tb_top.u_env.make_job(gen().hevc_throughput_job(12));
      syn_cfg.rsp_ready_pct = 0;
      tb_top.u_env.submit(job);
      start = cycle;
      while (tb_top.u_syn.wait_q.size() < 3 && cycle - start < 50000) @(posedge tb_top.clk_i);
      check(tb_top.u_syn.wait_q.size() >= 3, "the parser never had requests outstanding");
      tb_top.u_env.monitor_on = 0;
      tb_top.u_apb.allow_waits = 1;
      tb_top.u_env.set_ctrl(32'(1) << CtrlSoftReset);
      tb_top.u_syn.expect_all_aborted();
      tb_top.u_syn.drop_unsent();
      syn_cfg.rsp_ready_pct = 60;
      do tb_top.u_apb.read(RegCtrl, value); while (value[CtrlSoftReset] && cycle - start < 200000);
      check(!value[CtrlSoftReset], "soft reset did not complete");
      while (tb_top.u_syn.owed() != 0 && cycle - start < 300000) tb_top.u_env.cycles(8);
      check(tb_top.u_syn.owed() == 0, "requests left unanswered by the soft reset");
      tb_top.u_apb.allow_waits = 0;
      tb_top.u_env.reg_write(RegIrqStatus, 32'h7F);
      tb_top.u_env.forget_jobs();
      check_cleared("the soft reset");
      syn_cfg.rsp_ready_pct = 70;
      tb_top.u_env.start();
      traffic(3);
      tb_top.u_env.finish_all();
    end
  endtask

endmodule
