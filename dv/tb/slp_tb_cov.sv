module slp_tb_cov;

  import slp_pkg::*;
  import slp_model_pkg::*;
  import slp_tb_pkg::*;

`ifdef SLP_ENC
  localparam bit Encoder = 1'b1;
`else
  localparam bit Encoder = 1'b0;
`endif

  typedef enum int {
    NbrUnavailable,
    NbrNotCoded,
    NbrCoded
  } nbr_state_e;

  covergroup cg_hevc_block with function sample (
      int unsigned log2_size, int unsigned scan_idx, int unsigned c_idx, bit sign_hiding, bit hidden
  );
    cp_size: coverpoint log2_size {
      bins size_4x4 = {2}; bins size_8x8 = {3}; bins size_16x16 = {4}; bins size_32x32 = {5};
    }
    cp_scan: coverpoint scan_idx {bins diagonal = {0}; bins horizontal = {1}; bins vertical = {2};}
    cp_comp: coverpoint c_idx {bins luma = {0}; bins cb = {1}; bins cr = {2};}
    cp_sign_hiding: coverpoint sign_hiding {bins off = {0}; bins on = {1};}
    cp_hidden: coverpoint hidden {bins sign_hidden = {1};}
    size_scan_comp_sdh: cross cp_size, cp_scan, cp_comp, cp_sign_hiding;
  endgroup

  // category and component as one value (cat * 3 + c_idx), so that no cross needs binsof
  covergroup cg_avc_block with function sample (
      int unsigned cat, int unsigned cat_comp, bit field, nbr_state_e left, nbr_state_e above
  );
    cp_cat: coverpoint cat {bins cat[] = {[0 : 4]};}
    cp_cat_comp: coverpoint cat_comp {
      bins luma_dc = {0};
      bins luma_ac = {3};
      bins luma_4x4 = {6};
      bins chroma_dc_cb = {10};
      bins chroma_dc_cr = {11};
      bins chroma_ac_cb = {13};
      bins chroma_ac_cr = {14};
    }
    cp_scan: coverpoint field {bins frame = {0}; bins field = {1};}
    cp_left: coverpoint left {
      bins unavailable = {NbrUnavailable}; bins not_coded = {NbrNotCoded}; bins coded = {NbrCoded};
    }
    cp_above: coverpoint above {
      bins unavailable = {NbrUnavailable}; bins not_coded = {NbrNotCoded}; bins coded = {NbrCoded};
    }
    cat_left_above: cross cp_cat, cp_left, cp_above;
    block_scan: cross cp_cat_comp, cp_scan;
  endgroup

  covergroup cg_hevc_level with function sample (
      int unsigned rice, int unsigned prefix, bit escape
  );
    cp_rice: coverpoint rice {bins rice[] = {[0 : 4]};}
    cp_prefix: coverpoint prefix {bins prefix[] = {[0 : HevcRemPrefixMax]};}
    cp_escape: coverpoint escape {bins rice_only = {0}; bins escape = {1};}
    rice_escape: cross cp_rice, cp_escape;
  endgroup

  covergroup cg_avc_level with function sample (int unsigned prefix);
    cp_prefix: coverpoint prefix {bins prefix[] = {[0 : 14]};}
  endgroup

  covergroup cg_avc_escape with function sample (int unsigned ones);
    cp_suffix_prefix: coverpoint ones {bins ones[] = {[0 : AvcEg0PrefixMax]};}
  endgroup

  covergroup cg_terminate with function sample (slp_term_e term, bit value);
    cp_kind: coverpoint term {
      bins end_of_slice = {TermEndOfSlice}; bins pcm = {TermPcm}; bins must_end = {TermMustEnd};
    }
    cp_value: coverpoint value {bins zero = {0}; bins one = {1};}
    kind_value: cross cp_kind, cp_value;
  endgroup

  covergroup cg_bypass with function sample (int unsigned count);
    cp_count: coverpoint count {
      bins count_1 = {1};
      bins count_2 = {2};
      bins count_3 = {3};
      bins count_4 = {4};
      bins count_5 = {5};
      bins count_6 = {6};
      bins count_7 = {7};
      bins count_8 = {8};
      bins count_9 = {9};
      bins count_10 = {10};
      bins count_11 = {11};
      bins count_12 = {12};
      bins count_13 = {13};
      bins count_14 = {14};
      bins count_15 = {15};
      bins count_16 = {16};
    }
  endgroup

  // groups of at most four bins that the port issues for one bypass request
  covergroup cg_bypass_group with function sample (int unsigned size);
    cp_size: coverpoint size {bins one = {1}; bins two = {2}; bins three = {3}; bins four = {4};}
  endgroup

  covergroup cg_response with function sample (slp_syn_op_e op, slp_rsp_status_e status);
    cp_op: coverpoint op {
      bins begin_job = {SynBegin};
      bins regular = {SynRegular};
      bins bypass = {SynBypass};
      bins terminate = {SynTerminate};
      bins unit = {SynUnit};
      bins residual = {SynResidual};
      bins raw = {SynRaw};
      bins snapshot = {SynSnapshot};
      bins abort = {SynAbort};
    }
    cp_status: coverpoint status {
      bins ok = {RspOk}; bins aborted = {RspAborted}; bins ended = {RspEnded};
    }
  endgroup

  covergroup cg_completion with function sample (slp_err_e code, bit failed, int unsigned slot);
    cp_code: coverpoint code {
      bins none = {ErrNone};
      bins term_value = {ErrTermValue};
      bins axi_read = {ErrAxiRead};
      bins axi_write = {ErrAxiWrite};
      bins watchdog = {ErrWatchdog};
      bins bus_timeout = {ErrBusTimeout};
      bins desc = {ErrDesc};
      bins tables_invalid = {ErrTablesInvalid};
      bins snapshot_invalid = {ErrSnapshotInvalid};
      bins request = {ErrRequest};
      bins parser_abort = {ErrParserAbort};
      bins host_abort = {ErrHostAbort};
`ifdef SLP_ENC
      bins stream_overflow = {ErrStreamOverflow};
      bins record_field = {ErrRecordField};
      bins record_empty = {ErrRecordEmpty};
      bins sign_parity = {ErrSignParity};
      bins record_underrun = {ErrRecordUnderrun};
`else
      bins arith_range = {ErrArithRange};
      bins egk_prefix = {ErrEgkPrefix};
      bins level_range = {ErrLevelRange};
      bins slice_underrun = {ErrSliceUnderrun};
      bins trailing = {ErrTrailing};
      bins record_overflow = {ErrRecordOverflow};
`endif
    }
    cp_outcome: coverpoint failed {bins success = {0}; bins error = {1};}
    cp_slot: coverpoint slot {bins slot[] = {[0 : JobRing - 1]};}
    outcome_slot: cross cp_outcome, cp_slot;
  endgroup

  covergroup cg_axi_read with function sample (logic [AxiIdW-1:0] id, logic [1:0] resp);
    cp_id: coverpoint id {
      bins desc = {IdDesc};
      bins table_init = {IdTable};
`ifdef SLP_ENC
      bins record = {IdRecordRd};
`else
      bins slice = {IdSliceRd};
`endif
    }
    cp_resp: coverpoint resp {
      bins okay = {AxiRespOkay}; bins slverr = {AxiRespSlvErr}; bins decerr = {AxiRespDecErr};
    }
    id_resp: cross cp_id, cp_resp;
  endgroup

  covergroup cg_axi_write with function sample (logic [AxiIdW-1:0] id, logic [1:0] resp);
    cp_id: coverpoint id {
`ifdef SLP_ENC
      bins slice = {IdSliceWr};
`else
      bins record = {IdRecordWr};
`endif
      bins completion = {IdCmplWr};
      bins snapshot = {IdSnapWr};
    }
    cp_resp: coverpoint resp {
      bins okay = {AxiRespOkay}; bins slverr = {AxiRespSlvErr}; bins decerr = {AxiRespDecErr};
    }
    id_resp: cross cp_id, cp_resp;
  endgroup

  cg_hevc_block hevc_block_cov = new();
  cg_avc_block avc_block_cov = new();
  cg_hevc_level hevc_level_cov = new();
  cg_avc_level avc_level_cov = new();
  cg_avc_escape avc_escape_cov = new();
  cg_terminate terminate_cov = new();
  cg_bypass bypass_cov = new();
  cg_bypass_group bypass_group_cov = new();
  cg_response response_cov = new();
  cg_completion completion_cov = new();
  cg_axi_read axi_read_cov = new();
  cg_axi_write axi_write_cov = new();

  // coeff_abs_level_remaining of every coefficient that codes one, per sub-block in
  // reverse scan order, with the Rice parameter of the standard's update rule
  function automatic void sample_hevc_levels(slp_block blk, bit sign_hiding, output bit hidden);
    int unsigned sb_scan[$];
    int unsigned in_scan[$];
    int unsigned side;
    int unsigned sb_side;
    int unsigned abs_value[16];
    int unsigned num_gt1;
    int last_gt1;
    int first_sig;
    int last_sig;
    int unsigned num_sig;
    int unsigned base;
    int unsigned rice;
    int unsigned value;
    int unsigned ones;
    string text;

    hidden = 0;
    side = blk.side();
    sb_side = side / 4;
    hevc_scan(blk.log2_size - 2, blk.scan_idx, sb_scan);
    hevc_scan(2, blk.scan_idx, in_scan);
    foreach (sb_scan[s]) begin
      for (int unsigned p = 0; p < 16; p++) begin
        int coef;
        coef = blk.get((sb_scan[s] % sb_side) * 4 + in_scan[p] % 4,
                       (sb_scan[s] / sb_side) * 4 + in_scan[p] / 4);
        abs_value[p] = (coef < 0) ? -coef : coef;
      end

      num_gt1   = 0;
      last_gt1  = -1;
      first_sig = 16;
      last_sig  = -1;
      for (int p = 15; p >= 0; p--) begin
        if (abs_value[p] == 0) continue;
        if (num_gt1 < 8) begin
          num_gt1++;
          if (abs_value[p] > 1 && last_gt1 < 0) last_gt1 = p;
        end
        if (last_sig < 0) last_sig = p;
        first_sig = p;
      end
      if (last_sig < 0) continue;
      if (sign_hiding && !blk.tq_bypass && last_sig - first_sig > 3) hidden = 1;

      num_sig = 0;
      rice = 0;
      for (int p = 15; p >= 0; p--) begin
        if (abs_value[p] == 0) continue;
        if (num_sig < 8) base = (p == last_gt1) ? 3 : 2;
        else base = 1;
        num_sig++;
        if (abs_value[p] < base) continue;
        value = abs_value[p] - base;
        text  = hevc_remaining_bins(value, rice);
        ones  = 0;
        while (ones < text.len() && text[ones] == "1") ones++;
        hevc_level_cov.sample(rice, ones, ones >= 4);
        if (abs_value[p] > 3 * (1 << rice) && rice < 4) rice++;
      end
    end
  endfunction

  function automatic void sample_avc_levels(slp_block blk);
    int unsigned abs_minus1;
    int unsigned rest;
    int unsigned ones;

    foreach (blk.coef[i]) begin
      if (blk.coef[i] == 0) continue;
      abs_minus1 = ((blk.coef[i] < 0) ? -blk.coef[i] : blk.coef[i]) - 1;
      avc_level_cov.sample((abs_minus1 < 14) ? abs_minus1 : 14);
      if (abs_minus1 < 14) continue;
      rest = abs_minus1 - 14;
      ones = 0;
      while (rest >= (1 << ones)) begin
        rest -= 1 << ones;
        ones++;
      end
      avc_escape_cov.sample(ones);
    end
  endfunction

  // neighbor of an H.264 block: unavailable across a macroblock edge, else its condTermFlag
  slp_avc_walk avc_walk = new();

  function automatic nbr_state_e avc_neighbor(slp_resid_t resid, bit side);
    bit crosses;
    case (resid.cat)
      1, 2:
      crosses = (side == 0) ? slp_avc_walk::luma_x(resid.blk_idx) == 0 :
          slp_avc_walk::luma_y(resid.blk_idx) == 0;
      4: crosses = (side == 0) ? resid.blk_idx % 2 == 0 : resid.blk_idx / 2 == 0;
      default: crosses = 1;
    endcase
    if (crosses && !((side == 0) ? avc_walk.cur.unit.left_avail : avc_walk.cur.unit.above_avail))
      return NbrUnavailable;
    return avc_walk.cond_term(resid.cat, resid.blk_idx, resid.c_idx, side) ? NbrCoded : NbrNotCoded;
  endfunction

  // the testbench job that owns a syntax item
  slp_tb_job owner;

  function automatic slp_tb_job find_job(int unsigned tag);
    if (owner != null && owner.tag() == tag) return owner;
    foreach (tb_top.u_env.jobs[i])
    if (tb_top.u_env.jobs[i].tag() == tag) return tb_top.u_env.jobs[i];
    for (int i = tb_top.u_env.finished.size() - 1; i >= 0; i--)
    if (tb_top.u_env.finished[i].tag() == tag) return tb_top.u_env.finished[i];
    return null;
  endfunction

  // one answered syntax request; blocks count only where the job is checked exactly
  function automatic void sample_response(slp_syn_item_t item, slp_syn_rsp_t rsp);
    slp_block blk;
    bit hidden;
    bit value;

    response_cov.sample(rsp.op, rsp.status);
    case (item.req.op)
      SynBegin: avc_walk.start_job();
      SynUnit:  if (rsp.status == RspOk) avc_walk.unit(item.req.unit);
      SynBypass: begin
        if (rsp.status != RspAborted) begin
          bypass_cov.sample(item.req.count);
          for (int unsigned left = item.req.count; left > 0; left -= (left > 4) ? 4 : left)
          bypass_group_cov.sample((left > 4) ? 4 : left);
        end
      end
      SynTerminate: begin
        // a must-end bin of 0 is answered aborted, and counts where the job expects it
        value = Encoder ? item.req.value[0] : item.rsp.value[0];
        owner = find_job(item.job_tag);
        if (rsp.status != RspAborted ||
            (item.req.term == TermMustEnd && !value && owner != null &&
             owner.expect_code == ErrTermValue))
          terminate_cov.sample(item.req.term, value);
      end
      SynResidual: begin
        owner = find_job(item.job_tag);
        blk   = null;
        if (owner != null && owner.script != null && item.index < owner.script.items.size())
          blk = owner.script.items[item.index].blk;
        if (blk != null && item.mode == RspExact && rsp.status == RspOk) begin
          if (owner.script.standard == StdHevc) begin
            sample_hevc_levels(blk, owner.script.sign_hiding, hidden);
            hevc_block_cov.sample(blk.log2_size, blk.scan_idx, blk.c_idx,
                                  owner.script.sign_hiding && !blk.tq_bypass, hidden);
          end else begin
            sample_avc_levels(blk);
            avc_block_cov.sample(item.req.resid.cat, 3 * item.req.resid.cat + item.req.resid.c_idx,
                                 owner.script.field_pic, avc_neighbor(item.req.resid, 0),
                                 avc_neighbor(item.req.resid, 1));
          end
        end
        if (owner != null && owner.script != null && owner.script.standard == StdAvc &&
            rsp.status == RspOk)
          avc_walk.store_cbf(item.req.resid.cat, item.req.resid.blk_idx, item.req.resid.c_idx,
                             rsp.cbf);
      end
      default:  ;
    endcase
  endfunction

  // syntax port: accepted items in order, paired with their responses
  slp_syn_item_t accepted_q[$];
  bit accepted;
  bit answered;
  slp_syn_rsp_t answer;

  always @(posedge tb_top.clk_i) begin
    accepted <= tb_top.syn_rst_ni && tb_top.syn_req_valid && tb_top.syn_req_ready;
    answered <= tb_top.syn_rst_ni && tb_top.syn_rsp_valid && tb_top.syn_rsp_ready;
    answer   <= tb_top.syn_rsp;
  end

  // the driver has moved an accepted item to its wait queue by the falling edge
  always @(negedge tb_top.clk_i) begin
    slp_syn_item_t item;
    if (!tb_top.syn_rst_ni) begin
      accepted_q.delete();
    end else begin
      if (answered && accepted_q.size() != 0) begin
        item = accepted_q.pop_front();
        sample_response(item, answer);
      end
      if (accepted && tb_top.u_syn.wait_q.size() != 0) accepted_q.push_back(tb_top.u_syn.wait_q[$]);
    end
  end

  // AXI responses by stream, and completion records at their B
  longint unsigned cmpl_base = CmplRingAddr;
  longint unsigned write_addr[int unsigned][$];

  always @(posedge tb_top.clk_i) begin
    byte unsigned bytes[$];
    slp_cmpl_t record;
    longint unsigned addr;

    if (tb_top.psel && tb_top.penable && tb_top.pready && tb_top.pwrite) begin
      if (tb_top.paddr == RegCmplBaseLo) cmpl_base[31:0] = tb_top.pwdata;
      if (tb_top.paddr == RegCmplBaseHi) cmpl_base[39:32] = tb_top.pwdata[7:0];
    end
    if (!tb_top.mem_rst_ni) begin
      write_addr.delete();
    end else begin
      if (tb_top.rvalid && tb_top.rready && tb_top.rlast)
        axi_read_cov.sample(tb_top.rid, tb_top.rresp);
      if (tb_top.awvalid && tb_top.awready) write_addr[int'(tb_top.awid)].push_back(tb_top.awaddr);
      if (tb_top.bvalid && tb_top.bready) begin
        axi_write_cov.sample(tb_top.bid, tb_top.bresp);
        if (write_addr.exists(int'(tb_top.bid)) && write_addr[int'(tb_top.bid)].size() != 0) begin
          addr = write_addr[int'(tb_top.bid)].pop_front();
          if (tb_top.bid == IdCmplWr && tb_top.bresp == AxiRespOkay) begin
            tb_top.u_mem.read_bytes(addr, CmplBytes, bytes);
            record = cmpl_of(bytes);
            completion_cov.sample(record.code, record.code != ErrNone,
                                  ((addr - cmpl_base) / CmplBytes) % JobRing);
          end
        end
      end
    end
  end

endmodule
