module slp_test_phases;

  import slp_pkg::*;
  import slp_model_pkg::*;
  import slp_tb_pkg::*;

  typedef enum int {
    PhasePrepared,
    PhaseRunning,
    PhaseCompleting
  } phase_e;

  task automatic run(input string name, output bit found);
    found = 1;
    case (name)
      "reset_phases": reset_phases();
      default: found = 0;
    endcase
  endtask

  function automatic slp_gen gen();
    return tb_top.u_env.gen;
  endfunction

  // wait for a condition of the testbench, failing after a bound
  task automatic settle(phase_e phase, slp_tb_job job);
    longint unsigned start;
    start = cycle;
    case (phase)
      PhasePrepared: tb_top.u_env.cycles(2000);
      PhaseRunning: begin
        while (!tb_top.u_syn.begin_cycle.exists(
            job.tag()
        ) && cycle - start < 50000)
        @(posedge tb_top.clk_i);
        check(tb_top.u_syn.begin_cycle.exists(job.tag()), "the job never began");
        tb_top.u_env.cycles(gen().range(20, 200));
      end
      default: begin
        while (!tb_top.u_syn.end_cycle.exists(
            job.tag()
        ) && cycle - start < 200000)
        @(posedge tb_top.clk_i);
        check(tb_top.u_syn.end_cycle.exists(job.tag()), "the job never ended");
        tb_top.u_env.cycles(20);
      end
    endcase
  endtask

  task automatic soft_reset();
    logic [ApbDataW-1:0] value;
    longint unsigned start;

    tb_top.u_env.monitor_on = 0;
    tb_top.u_apb.allow_waits = 1;
    soft_reset_window = 1;
    tb_top.u_env.set_ctrl(32'(1) << CtrlSoftReset);
    tb_top.u_syn.expect_all_aborted();
    tb_top.u_syn.drop_unsent();
    start = cycle;
    do tb_top.u_apb.read(RegCtrl, value); while (value[CtrlSoftReset] && cycle - start < 100000);
    check(!value[CtrlSoftReset], "soft reset did not complete");
    while (tb_top.u_syn.owed() != 0 && cycle - start < 200000) tb_top.u_env.cycles(8);
    check(tb_top.u_syn.owed() == 0, "requests left unanswered by the soft reset");
    tb_top.u_apb.allow_waits = 0;
    soft_reset_window = 0;
    tb_top.u_env.reg_write(RegIrqStatus, 32'h7F);
  endtask

  // the host and the parser forget the job while the reset is low, as the
  // interconnect does
  task automatic pin_reset();
    tb_top.u_env.monitor_on = 0;
    while (tb_top.u_apb.busy) @(posedge tb_top.clk_i);
    tb_top.rst_ni <= 1'b0;
    tb_top.mem_rst_ni <= 1'b0;
    tb_top.syn_rst_ni <= 1'b0;
    @(posedge tb_top.clk_i);
    tb_top.u_env.forget_jobs();
    repeat (4) @(posedge tb_top.clk_i);
    tb_top.rst_ni <= 1'b1;
    tb_top.mem_rst_ni <= 1'b1;
    tb_top.syn_rst_ni <= 1'b1;
    repeat (8) @(posedge tb_top.clk_i);
  endtask

  // Each reset in each phase of a job: queued with its begin held back, running with
  // requests still to come, and ended while its data writes wait 600 cycles for their
  // B. An exact job follows every reset.
  task automatic reset_phases();
    slp_tb_job job;
    slp_mem_cfg_t saved;

    saved = mem_cfg;
    for (int kind = 0; kind < 2; kind++) begin
      for (int phase = PhasePrepared; phase <= PhaseCompleting; phase++) begin
        tb_top.u_env.start();
        mem_cfg = saved;
        if (phase == PhaseCompleting) begin
          mem_cfg.wr_lat_min = 600;
          mem_cfg.wr_lat_max = 600;
        end
        job = tb_top.u_env.make_job(gen().hevc_throughput_job(6));
        job.play = (phase != PhasePrepared);
        tb_top.u_env.submit(job);
        settle(phase_e'(phase), job);
        note($sformatf(
             "%s reset with the job %s",
             (kind == 0) ? "pin" : "soft",
             (phase == PhasePrepared) ? "prepared" :
                       (phase == PhaseRunning) ? "running" : "completing"
             ));
        if (kind == 0) begin
          pin_reset();
        end else begin
          soft_reset();
          tb_top.u_env.forget_jobs();
        end

        mem_cfg = saved;
        tb_top.u_env.start();
        tb_top.u_env.submit(tb_top.u_env.make_job(gen().random_job()));
        tb_top.u_env.finish_all();
      end
    end
  endtask

endmodule
