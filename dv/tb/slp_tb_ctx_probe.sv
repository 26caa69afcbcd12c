module slp_tb_ctx_probe
  import slp_pkg::*;
  import slp_model_pkg::*;
  import slp_tb_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           job_start_i,
    input logic                           job_active_i,
    input slp_job_cfg_t                   job_cfg_i,
    input slp_ctx_rd_t  [3:0]             ctx_rd_i,
    input logic         [3:0][StateW-1:0] ctx_state_i,
    input slp_ctx_wr_t  [1:0]             ctx_wr_i,
    input logic                           avc_done_i,
    input logic                           hevc_done_i
);

  // The bank is followed through its write port from the job's expected initial
  // states, so every read of the active bank can be checked against it.
  slp_bank_t shadow;
  bit known = 0;
  bit active_q = 0;
  slp_ctx_expect want;
  int unsigned matched = 0;
  int unsigned dones = 0;
  slp_bank_t at_done[$];
  int unsigned settle[$];
  slp_ctx_write_t write_row;

  function automatic void finish_job();
    if (want == null) return;
    want.finished = 1;
    if (want.check_blocks) begin
      if (matched < want.after_block.size()) begin
        fail($sformatf(
             "context states after block %0d of job %0d never seen;%s",
             matched,
             want.tag,
             bank_diff(
                 want.after_block[matched], (matched < at_done.size()) ? at_done[matched] : shadow
             )
             ));
      end else if (shadow !== want.final_bank) begin
        fail($sformatf(
             "context states at the end of job %0d differ;%s",
             want.tag,
             bank_diff(
                 want.final_bank, shadow
             )
             ));
      end else begin
        ctx_jobs_checked++;
        ctx_blocks_checked += matched;
      end
    end
    want = null;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      known <= 0;
      active_q <= 0;
      want = null;
      at_done.delete();
      settle.delete();
    end else begin
      // reads see the bank before this edge
      if (known && !job_start_i) begin
        for (int k = 0; k < 4; k++) begin
          if (ctx_rd_i[k].valid) begin
            ctx_reads_checked++;
            if (ctx_state_i[k] !== shadow[ctx_rd_i[k].addr])
              fail($sformatf(
                   "context read %0d of ctx %0d gave %02h, bank holds %02h",
                   k,
                   ctx_rd_i[k].addr,
                   ctx_state_i[k],
                   shadow[ctx_rd_i[k].addr]
                   ));
          end
        end
      end

      if (job_start_i) begin
        finish_job();
        at_done.delete();
        settle.delete();
        matched = 0;
        dones   = 0;
        if (ctx_expect.exists(int'(job_cfg_i.tag))) begin
          want   = ctx_expect[int'(job_cfg_i.tag)];
          shadow = want.init;
          known <= 1;
        end else begin
          want = null;
          known <= 0;
        end
      end else begin
        if (want != null && want.log_writes && (ctx_wr_i[0].valid || ctx_wr_i[1].valid)) begin
          write_row.count  = 32'(ctx_wr_i[0].valid) + 32'(ctx_wr_i[1].valid);
          write_row.addr0  = ctx_wr_i[0].valid ? ctx_wr_i[0].addr : ctx_wr_i[1].addr;
          write_row.state0 = ctx_wr_i[0].valid ? ctx_wr_i[0].state : ctx_wr_i[1].state;
          write_row.addr1  = ctx_wr_i[1].addr;
          write_row.state1 = ctx_wr_i[1].state;
          want.writes.push_back(write_row);
        end
        if (ctx_wr_i[0].valid && ctx_wr_i[1].valid) begin
          ctx_double_writes++;
          if (ctx_wr_i[0].addr == ctx_wr_i[1].addr) ctx_same_writes++;
        end
        if (ctx_wr_i[0].valid) shadow[ctx_wr_i[0].addr] = ctx_wr_i[0].state;
        if (ctx_wr_i[1].valid) shadow[ctx_wr_i[1].addr] = ctx_wr_i[1].state;
        if (want != null && want.check_blocks) begin
          while (matched < want.after_block.size() && shadow === want.after_block[matched])
          matched++;
        end
      end

      // keep the bank a few cycles after each block's end for messages
      foreach (settle[i]) if (settle[i] != 0) settle[i]--;
      if (settle.size() != 0 && settle[0] == 0) begin
        void'(settle.pop_front());
        at_done.push_back(shadow);
      end
      if (avc_done_i || hevc_done_i) begin
        dones++;
        settle.push_back(4);
      end

      if (active_q && !job_active_i && !job_start_i) finish_job();
      active_q <= job_active_i;
    end
  end

endmodule
