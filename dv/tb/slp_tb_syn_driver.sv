module slp_tb_syn_driver
  import slp_pkg::*;
  import slp_tb_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    output logic         req_valid_o,
    input  logic         req_ready_i,
    output slp_syn_req_t req_o,
    input  logic         rsp_valid_i,
    output logic         rsp_ready_o,
    input  slp_syn_rsp_t rsp_i
);

  slp_syn_item_t send_q[$];
  slp_syn_item_t wait_q[$];
  slp_syn_item_t current;
  int unsigned gap = 0;
  slp_rng rng = new(64'h5E7);
  slp_stretcher stretcher = new(64'h5E75);

  // job state of the lenient check: after an abort or an end, only aborts follow
  bit job_closed = 0;
  int unsigned closed_tag = 0;

  // results
  int unsigned accepted = 0;
  int unsigned answered = 0;
  int unsigned aborted = 0;
  longint unsigned first_begin_cycle = 0;
  longint unsigned last_end_cycle = 0;
  longint unsigned last_accept_cycle = 0;
  bit seen_begin = 0;
  longint unsigned begin_cycle[int unsigned];
  longint unsigned end_cycle[int unsigned];
  slp_syn_rsp_t last_rsp;

  // acceptance and response cycles of every request, by job tag and index, when asked
  bit record_times = 0;
  longint unsigned accept_at[longint unsigned];
  longint unsigned answer_at[longint unsigned];
  slp_rsp_status_e answer_status[longint unsigned];
  int unsigned status_count[3] = '{0, 0, 0};
  int unsigned op_count[int unsigned];

  function automatic void seed(longint unsigned value);
    rng = new(value ^ 64'h5151);
    stretcher = new(value ^ 64'h5E75_0000);
  endfunction

  function automatic longint unsigned time_key(int unsigned job_tag, int unsigned index);
    return (longint'(job_tag) << 32) | longint'(index);
  endfunction

  function automatic void push(slp_syn_item_t item);
    send_q.push_back(item);
  endfunction

  function automatic bit idle();
    return send_q.size() == 0 && wait_q.size() == 0 && !req_valid_o;
  endfunction

  function automatic int unsigned pending();
    return send_q.size() + wait_q.size();
  endfunction

  // soft reset: every request not yet answered, sent or not, must come back aborted
  function automatic void expect_all_aborted();
    foreach (wait_q[i]) wait_q[i].mode = (i == 0 && rsp_valid_i) ? RspLenient : RspMustAbort;
    foreach (send_q[i]) send_q[i].mode = RspMustAbort;
    if (req_valid_o) current.mode = RspMustAbort;
  endfunction

  // the parser stops: requests not yet presented are dropped
  function automatic void drop_unsent();
    send_q.delete();
  endfunction

  function automatic int unsigned owed();
    return wait_q.size();
  endfunction

  // pin reset: the engine forgets every request
  function automatic void forget();
    send_q.delete();
    wait_q.delete();
  endfunction

  function automatic string req_image(slp_syn_req_t req);
    case (req.op)
      SynRegular: return $sformatf("regular ctx %0d", req.ctx);
      SynBypass: return $sformatf("bypass x%0d", req.count);
      SynTerminate: return $sformatf("terminate %s", req.term.name());
      SynResidual:
      return $sformatf(
          "residual cat %0d blk %0d c %0d log2 %0d scan %0d tag %0d",
          req.resid.cat,
          req.resid.blk_idx,
          req.resid.c_idx,
          req.resid.log2_size,
          req.resid.scan_idx,
          req.resid.blk_tag
      );
      SynRaw: return $sformatf("raw x%0d", req.count);
      default: return req.op.name();
    endcase
  endfunction

  function automatic logic [15:0] value_mask(slp_syn_req_t req);
    case (req.op)
      SynRegular, SynTerminate: return 16'h0001;
      SynBypass, SynRaw: return (req.count >= 16) ? 16'hFFFF : 16'((1 << req.count) - 1);
      default: return 16'h0000;
    endcase
  endfunction

  function automatic void check_rsp(slp_syn_item_t item, slp_syn_rsp_t rsp);
    string where;
    logic [15:0] mask;

    where =
        $sformatf("syntax job %0d item %0d (%s)", item.job_tag, item.index, req_image(item.req));
    if (rsp.op !== item.req.op) begin
      fail($sformatf("%s: response op %0d, expected %0d", where, rsp.op, item.req.op));
      return;
    end
    if (item.req.op == SynBegin) job_closed = 0;
    case (item.mode)
      RspExact: begin
        mask = value_mask(item.req);
        if (rsp.status !== item.rsp.status)
          fail($sformatf(
               "%s: status %s, expected %s", where, rsp.status.name(), item.rsp.status.name()));
        else if ((rsp.value & mask) !== (item.rsp.value & mask))
          fail($sformatf("%s: value %h, expected %h", where, rsp.value & mask, item.rsp.value & mask
               ));
        else if (item.req.op == SynResidual && rsp.status == RspOk &&
                 (rsp.cbf !== item.rsp.cbf || rsp.sb_count !== item.rsp.sb_count))
          fail($sformatf(
               "%s: cbf %0d sub-blocks %0d, expected cbf %0d sub-blocks %0d",
               where,
               rsp.cbf,
               rsp.sb_count,
               item.rsp.cbf,
               item.rsp.sb_count
               ));
      end
      RspLenient: begin
        if (job_closed && item.req.op != SynBegin)
          check(rsp.status == RspAborted, $sformatf(
                "%s: status %s after the job ended or failed", where, rsp.status.name()));
        check(rsp.status inside {RspOk, RspAborted, RspEnded}, $sformatf(
              "%s: status %0d", where, rsp.status));
        if (rsp.status == RspEnded)
          check(item.req.op == SynTerminate, $sformatf("%s: ended by a non-terminate", where));
      end
      // exact until the job is aborted, then aborted
      RspPrefix: begin
        mask = value_mask(item.req);
        if (rsp.status != RspAborted) begin
          if (job_closed && item.req.op != SynBegin)
            fail($sformatf(
                 "%s: status %s after the job ended or failed", where, rsp.status.name()));
          else if (rsp.status !== item.rsp.status)
            fail($sformatf(
                 "%s: status %s, expected %s or RspAborted",
                 where,
                 rsp.status.name(),
                 item.rsp.status.name()
                 ));
          else if ((rsp.value & mask) !== (item.rsp.value & mask))
            fail($sformatf(
                 "%s: value %h, expected %h", where, rsp.value & mask, item.rsp.value & mask));
          else if (item.req.op == SynResidual &&
                   (rsp.cbf !== item.rsp.cbf || rsp.sb_count !== item.rsp.sb_count))
            fail($sformatf(
                 "%s: cbf %0d sub-blocks %0d, expected cbf %0d sub-blocks %0d",
                 where,
                 rsp.cbf,
                 rsp.sb_count,
                 item.rsp.cbf,
                 item.rsp.sb_count
                 ));
        end
      end
      default: begin
        check(rsp.status == RspAborted, $sformatf(
              "%s: status %s, expected RspAborted", where, rsp.status.name()));
      end
    endcase
    if (rsp.status == RspAborted || rsp.status == RspEnded) job_closed = 1;
  endfunction

  // request channel
  always @(posedge clk_i) begin
    bit stall_req;
    if (!rst_ni) begin
      req_valid_o <= 0;
      gap = 0;
    end else begin
      stall_req = stretcher.held(StretchReq);
      if (req_valid_o && req_ready_i) begin
        wait_q.push_back(current);
        accepted++;
        last_accept_cycle = cycle;
        if (record_times) accept_at[time_key(current.job_tag, current.index)] = cycle;
        if (current.req.op == SynBegin) begin
          if (!seen_begin) first_begin_cycle = cycle;
          seen_begin = 1;
          begin_cycle[current.job_tag] = cycle;
        end
        req_valid_o <= 0;
        gap = rng.chance(syn_cfg.gap_pct) ? rng.range(1, syn_cfg.gap_max) : 0;
      end
      if (!req_valid_o || req_ready_i) begin
        if (gap != 0) begin
          gap--;
          req_valid_o <= 0;
        end else if (send_q.size() != 0 && !stall_req) begin
          current = send_q.pop_front();
          req_o <= current.req;
          req_valid_o <= 1;
        end else begin
          req_valid_o <= 0;
        end
      end
    end
  end

  // response channel
  always @(posedge clk_i) begin
    slp_syn_item_t item;
    bit ready;
    bit stall_rsp;
    if (!rst_ni) begin
      rsp_ready_o <= 0;
    end else begin
      stall_rsp = stretcher.held(StretchRsp);
      if (rsp_valid_i && rsp_ready_o) begin
        check(!$isunknown(rsp_i), "syntax response unknown");
        if (wait_q.size() == 0) begin
          fail($sformatf(
               "syntax response op %0d status %0d without a request", rsp_i.op, rsp_i.status));
        end else begin
          item = wait_q.pop_front();
          check_rsp(item, rsp_i);
          if (record_times) begin
            answer_at[time_key(item.job_tag, item.index)] = cycle;
            answer_status[time_key(item.job_tag, item.index)] = rsp_i.status;
          end
          if (rsp_i.status <= RspEnded) status_count[rsp_i.status]++;
          op_count[int'(rsp_i.op)] = op_count.exists(int'(rsp_i.op)) ?
              op_count[int'(rsp_i.op)] + 1 : 1;
          if (rsp_i.status == RspEnded) begin
            end_cycle[item.job_tag] = cycle;
            last_end_cycle = cycle;
          end
          if (rsp_i.status == RspAborted) aborted++;
        end
        answered++;
        last_rsp <= rsp_i;
      end
      ready = rng.chance(syn_cfg.rsp_ready_pct);
      rsp_ready_o <= ready && !stall_rsp;
    end
  end

  // a response holds until taken
  logic held;
  slp_syn_rsp_t held_rsp;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      held <= 0;
    end else begin
      if (held) begin
        check(rsp_valid_i === 1'b1, "syntax response valid dropped before ready");
        check(rsp_i === held_rsp, "syntax response changed while waiting for ready");
      end
      check(!$isunknown(rsp_valid_i), "syntax response valid unknown");
      held <= rsp_valid_i && !rsp_ready_o;
      held_rsp <= rsp_i;
    end
  end

endmodule
