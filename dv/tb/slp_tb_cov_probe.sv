module slp_tb_cov_probe
  import slp_pkg::*;
  import slp_model_pkg::*;
  import slp_tb_pkg::*;
(
    input logic                        clk_i,
    input logic                        pin_rst_ni,
    input logic                        rst_ni,
    input logic                        job_start_i,
    input logic                        job_active_i,
    input slp_job_cfg_t                job_cfg_i,
    input slp_ctx_wr_t  [         1:0] ctx_wr_i,
    input logic                        psel_i,
    input logic                        penable_i,
    input logic                        pwrite_i,
    input logic                        pready_i,
    input logic         [ApbAddrW-1:0] paddr_i,
    input logic         [ApbDataW-1:0] pwdata_i,
    input logic                        bvalid_i,
    input logic                        bready_i,
    input logic         [  AxiIdW-1:0] bid_i,
    input logic         [         1:0] bresp_i
);

  typedef enum int {
    GroupOne = 1,
    GroupPairOneCtx = 2,
    GroupPairTwoCtx = 3
  } group_e;

  typedef enum int {
    ResetPin,
    ResetSoft
  } reset_e;

  typedef enum int {
    PhaseIdle,
    PhasePrepared,
    PhaseRunning,
    PhaseCompleting
  } phase_e;

  covergroup cg_bin_group with function sample (group_e shape, slp_std_e standard);
    cp_shape: coverpoint shape {
      bins one_bin = {GroupOne};
      bins two_bins_one_ctx = {GroupPairOneCtx};
      bins two_bins_two_ctx = {GroupPairTwoCtx};
    }
    cp_standard: coverpoint standard {bins avc = {StdAvc}; bins hevc = {StdHevc};}
    shape_standard: cross cp_shape, cp_standard;
  endgroup

  covergroup cg_reset with function sample (reset_e kind, phase_e phase);
    cp_kind: coverpoint kind {bins pin_reset = {ResetPin}; bins soft_reset = {ResetSoft};}
    cp_phase: coverpoint phase {
      bins idle = {PhaseIdle};
      bins prepared = {PhasePrepared};
      bins running = {PhaseRunning};
      bins completing = {PhaseCompleting};
    }
    kind_phase: cross cp_kind, cp_phase;
  endgroup

  cg_bin_group bin_group_cov = new();
  cg_reset reset_cov = new();

  // Regular groups are told apart by the context writes: two writes name two contexts,
  // and one write whose state lies two transitions from the bank holds a pair on one
  // context. The bank is followed from the job's expected initial states.
  slp_bank_t bank;
  bit known = 0;
  slp_std_e standard;

  function automatic int unsigned steps(logic [StateW-1:0] old_state, logic [StateW-1:0] new_state);
    for (int unsigned first = 0; first < 2; first++)
    if (next_state(old_state, first[0]) == new_state) return 1;
    for (int unsigned first = 0; first < 2; first++)
    for (int unsigned second = 0; second < 2; second++)
    if (next_state(next_state(old_state, first[0]), second[0]) == new_state) return 2;
    return 0;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      known <= 0;
    end else if (job_start_i) begin
      known <= ctx_expect.exists(int'(job_cfg_i.tag));
      if (ctx_expect.exists(int'(job_cfg_i.tag))) bank = ctx_expect[int'(job_cfg_i.tag)].init;
      standard = slp_std_e'(job_cfg_i.standard);
    end else if (known) begin
      if (ctx_wr_i[0].valid && ctx_wr_i[1].valid) begin
        bin_group_cov.sample(
            (ctx_wr_i[0].addr == ctx_wr_i[1].addr) ? GroupPairOneCtx : GroupPairTwoCtx, standard);
      end else begin
        for (int k = 0; k < 2; k++) begin
          if (!ctx_wr_i[k].valid) continue;
          case (steps(
              bank[ctx_wr_i[k].addr], ctx_wr_i[k].state
          ))
            1: bin_group_cov.sample(GroupOne, standard);
            2: bin_group_cov.sample(GroupPairOneCtx, standard);
            default: ;
          endcase
        end
      end
      if (ctx_wr_i[0].valid) bank[ctx_wr_i[0].addr] = ctx_wr_i[0].state;
      if (ctx_wr_i[1].valid) bank[ctx_wr_i[1].addr] = ctx_wr_i[1].state;
    end
  end

  // Job phase at each reset. A job is completing from its end until its completion
  // record has an OKAY response, and prepared while queued with nothing running. The
  // pin reset clears the engine at once, so it is judged on the phase of the cycle
  // before it.
  logic [4:0] desc_tail;
  logic [4:0] cmpl_count;
  logic completing;
  logic active_q;
  logic pin_rst_q;
  phase_e phase;
  phase_e phase_q;

  assign phase = job_active_i ? PhaseRunning : completing ? PhaseCompleting :
      (desc_tail != cmpl_count) ? PhasePrepared : PhaseIdle;

  always @(posedge clk_i) begin
    pin_rst_q <= pin_rst_ni;
    phase_q   <= phase;
    if (pin_rst_q && !pin_rst_ni) reset_cov.sample(ResetPin, phase_q);
    if (pin_rst_ni && psel_i && penable_i && pready_i && pwrite_i && paddr_i == RegCtrl &&
        pwdata_i[CtrlSoftReset])
      reset_cov.sample(ResetSoft, phase);

    if (!rst_ni) begin
      desc_tail  <= '0;
      cmpl_count <= '0;
      completing <= 0;
      active_q   <= 0;
    end else begin
      if (psel_i && penable_i && pready_i && pwrite_i && paddr_i == RegDescTail)
        desc_tail <= pwdata_i[4:0];
      if (bvalid_i && bready_i && bid_i == IdCmplWr && bresp_i == AxiRespOkay) begin
        cmpl_count <= cmpl_count + 1;
        completing <= 0;
      end else if (active_q && !job_active_i) begin
        completing <= 1;
      end
      active_q <= job_active_i;
    end
  end

endmodule
