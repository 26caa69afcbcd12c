module tb_job_eng
  import slp_pkg::*;
  import tb_job_pkg::*;
#(
    parameter bit Encoder = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic head_valid_i,
    input logic [JobTagW-1:0] head_tag_i,
    output logic begin_o,
    input logic job_start_i,
    input slp_job_cfg_t job_cfg_i,
    input logic job_active_i,
    output logic job_end_o,
    output logic eng_idle_o,
    input logic drain_i,
    output logic port_idle_o,
    input logic abort_i,
    input slp_rd_beat_t in_beat_i,
    input logic in_valid_i,
    output logic in_ready_o,
    output slp_rec_beat_t rec_beat_o,
    output logic rec_valid_o,
    input logic rec_ready_i,
    output slp_byte_beat_t sout_beat_o,
    output logic sout_valid_o,
    input logic sout_ready_i,
    output logic overflow_o,
    output slp_job_stats_t stats_o,
    output slp_err_ev_t [ErrSrcN-1:0] ev_o,
    output logic [ErrSrcN-1:0] ev_take_o,
    output logic [31:0] byte_pos_o,
    output logic [15:0] blocks_o,
    output logic wait_o,
    input logic init_start_i,
    input slp_rd_beat_t init_beat_i,
    input logic init_valid_i,
    output logic init_ready_o,
    output slp_idle_e idle_state_o,
    input logic snap_room_i,
    output logic snap_take_o,
    output slp_snap_e snap_kind_o,
    output slp_snap_beat_t snap_beat_o,
    output logic snap_beat_valid_o,
    input logic snap_beat_ready_i,
    input logic tbl_load_i,
    input slp_rd_beat_t tbl_beat_i,
    input logic tbl_valid_i,
    output logic tbl_ready_o,
    output logic tables_valid_o,
    output logic tbl_busy_o
);

  typedef enum int {
    EngIdle,
    EngStarting,
    EngRun,
    EngAbort,
    EngEnd
  } eng_state_e;

  // set by the test
  plan_t plans[int];
  slp_job_cfg_t expect_cfg[int];
  int unsigned expect_block[int];
  bit begins_enabled = 1'b1;
  bit port_stuck = 1'b0;
  int unsigned ready_pct = 75;
  int unsigned valid_pct = 75;

  // observed
  drove_t drove[int];
  int unsigned in_sum[int];
  int unsigned in_count[int];
  int unsigned stray_beats;
  int started_tags[$];
  int unsigned errors = 0;
  bit consumed_all = 1'b0;
  bit output_done = 1'b0;
  int running_tag = -1;

  eng_state_e state;
  plan_t plan;
  slp_job_cfg_t cfg;
  int tag;
  int unsigned cycle;
  int unsigned begin_delay;
  bit own_live;
  bit own_done;
  int unsigned in_bytes;
  int unsigned sum;
  int unsigned out_done;
  int unsigned out_beats;
  int unsigned out_bytes;
  int unsigned block_beats;
  int unsigned block_index;
  int unsigned open_block;
  bit overflow_sent;
  bit aborted;
  int unsigned drain_delay;

  // record beats held behind the port, as a walk's output buffer holds them past the job's end
  localparam int unsigned LagDepth = 64;
  slp_rec_beat_t lag_q[$];
  int unsigned lag_count;
  int unsigned lag_peak = 0;

  // snapshot copies: a request waits for room, then 32 beats follow the handshake
  bit snap_req;
  slp_snap_e snap_req_kind;
  bit copying;
  int unsigned copy_beat;
  bit wpp_done;
  bit dep_done;
  int unsigned copies;
  int unsigned copy_waits;

  // context bank model
  slp_idle_e idle_state;
  int unsigned init_sum;
  int unsigned expect_init_sum[int];
  int unsigned init_beats;
  bit init_err;

  // table model
  int unsigned tbl_beats;
  bit tbl_bad;
  int unsigned tbl_wait;
  bit tbl_loading;

  function automatic void fail(input string msg);
    errors++;
    $error("tb_job_eng(%s): %s", Encoder ? "enc" : "dec", msg);
  endfunction

  function automatic int unsigned sub_blocks(input int unsigned block);
    return block % 3;
  endfunction

  function automatic int unsigned block_sum(input int unsigned block);
    int unsigned s;
    s = 0;
    for (int unsigned i = 0; i < InitBlockBytes; i++) begin
      s = s * 31 + 32'(init_byte(block, i));
    end
    return s;
  endfunction

  assign idle_state_o = idle_state;
  assign eng_idle_o   = ((state == EngIdle) || (state == EngStarting)) && (lag_count == 0);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state = EngIdle;
      tag = -1;
      running_tag = -1;
      own_live = 1'b0;
      own_done = 1'b0;
      idle_state = IdleEmpty;
      tbl_loading = 1'b0;
      tbl_wait = 0;
      drain_delay = 0;
      lag_q.delete();
      lag_count = 0;
      begin_o <= 1'b0;
      job_end_o <= 1'b0;
      port_idle_o <= 1'b0;
      in_ready_o <= 1'b0;
      rec_valid_o <= 1'b0;
      rec_beat_o <= '0;
      sout_valid_o <= 1'b0;
      sout_beat_o <= '0;
      overflow_o <= 1'b0;
      stats_o <= '0;
      ev_o <= '0;
      ev_take_o <= '0;
      byte_pos_o <= '0;
      blocks_o <= '0;
      wait_o <= 1'b0;
      init_ready_o <= 1'b0;
      snap_take_o <= 1'b0;
      snap_kind_o <= SnapWpp;
      snap_beat_o <= '0;
      snap_beat_valid_o <= 1'b0;
      snap_req  = 1'b0;
      copying   = 1'b0;
      copy_beat = 0;
      tbl_ready_o <= 1'b0;
      tables_valid_o <= 1'b0;
      tbl_busy_o <= 1'b0;
    end else begin
      bit in_take;
      in_take = in_valid_i && in_ready_o;
      if ((state == EngRun) && abort_i) begin
        state = EngAbort;
        aborted = 1'b1;
        drove[tag].aborted = 1'b1;
        own_live = 1'b0;
      end
      begin_o <= 1'b0;
      job_end_o <= 1'b0;
      ev_o <= '0;
      ev_take_o <= '0;
      overflow_o <= 1'b0;

      // input packets: the job unit passes only the running job's own packet, and none of it
      // after an abort
      if (in_valid_i && !own_live) begin
        stray_beats++;
        fail("input beat offered outside the running job's packet");
      end
      if (in_take && own_live) begin
        for (int unsigned i = 0; i < 32'(in_beat_i.count); i++) begin
          logic [7:0] b;
          b   = in_beat_i.data[8*(32'(in_beat_i.lo)+i)+:8];
          sum = sum * 31 + 32'(b);
          in_bytes++;
        end
        if (in_beat_i.last) begin
          own_done = 1'b1;
          own_live = 1'b0;
        end
      end

      // port: begin when the head is offered, one cycle late like the real port
      if (drain_i) begin
        if (drain_delay < 3) begin
          drain_delay++;
        end
        port_idle_o <= (drain_delay >= 3) && !port_stuck;
      end else begin
        drain_delay = 0;
        port_idle_o <= 1'b0;
      end
      case (state)
        EngIdle: begin
          if (head_valid_i && begins_enabled && !drain_i) begin
            if (begin_delay == 0) begin
              begin_o <= 1'b1;
              state = EngStarting;
              begin_delay = $urandom_range(3);
            end else begin
              begin_delay--;
            end
          end
        end
        EngStarting: begin
          if (job_start_i) begin
            tag = int'(job_cfg_i.tag);
            cfg = job_cfg_i;
            running_tag = tag;
            started_tags.push_back(tag);
            if (!plans.exists(tag)) begin
              fail($sformatf("job %h started without a plan", tag));
              plan = empty_plan();
            end else begin
              plan = plans[tag];
            end
            if (!expect_cfg.exists(tag) || (expect_cfg[tag] != job_cfg_i)) begin
              fail($sformatf("job %h started with an unexpected configuration", tag));
            end
            drove[tag] = '{default: 0};
            drove[tag].started = 1'b1;
            state = EngRun;
            cycle = 1;
            own_live = 1'b1;
            own_done = 1'b0;
            in_bytes = 0;
            sum = 0;
            out_done = 0;
            out_beats = 0;
            out_bytes = 0;
            block_beats = 0;
            block_index = 0;
            open_block = 0;
            overflow_sent = 1'b0;
            aborted = 1'b0;
            consumed_all = 1'b0;
            output_done = 1'b0;
            blocks_o <= '0;
            byte_pos_o <= '0;
            wait_o <= plan.wait_always;

            wpp_done = 1'b0;
            dep_done = 1'b0;

            // context bank swap
            if (idle_state != IdleTable) begin
              fail($sformatf("job %h started without a loaded bank", tag));
            end else if (cfg.init_saved) begin
              if (!expect_init_sum.exists(tag) || (init_sum != expect_init_sum[tag])) begin
                fail($sformatf("job %h started on the wrong saved set", tag));
              end
            end else if (!expect_block.exists(
                    tag
                ) || (init_sum != block_sum(
                    expect_block[tag]
                ))) begin
              fail($sformatf("job %h started on the wrong initial states", tag));
            end
          end else if (drain_i) begin
            state = EngIdle;
          end else if (!head_valid_i) begin
            // an offered head must stay offered until the begin is answered
            fail("head offer withdrawn before job start");
            state = EngIdle;
          end
        end
        EngRun, EngAbort: begin
          cycle++;
        end
        default: ;
      endcase

      // running job: output, errors, snapshot, end
      if (state inside {EngRun, EngAbort}) begin
        // decoder records: subs then the header of each block
        if (!Encoder && plan.record_lag) begin
          if ((state == EngRun) && (block_index < plan.out_count) && (lag_q.size() < LagDepth) &&
              ($urandom_range(
                  99
              ) < valid_pct)) begin
            slp_rec_beat_t beat;
            for (int i = 0; i < 16; i++) begin
              beat.data[8*i+:8] = out_byte(16'(tag), out_beats * 16 + 32'(i));
            end
            beat.hdr = (block_beats == 2 * sub_blocks(block_index));
            lag_q.push_back(beat);
            out_beats++;
            if (beat.hdr) begin
              open_block = 0;
              block_index++;
              block_beats = 0;
              blocks_o <= 16'(block_index);
            end else begin
              open_block = 1;
              block_beats++;
            end
          end
          out_done = (block_index >= plan.out_count) ? 1 : 0;
        end else if (!Encoder) begin
          if (rec_valid_o && rec_ready_i) begin
            out_beats++;
            if (rec_beat_o.hdr) begin
              open_block = 0;
              block_index++;
              block_beats = 0;
              blocks_o <= 16'(block_index);
            end else begin
              if (open_block == 0) begin
                open_block = 1;
              end
              block_beats++;
            end
          end
          if (!(rec_valid_o && !rec_ready_i)) begin
            if ((state == EngRun) && (block_index < plan.out_count) && ($urandom_range(
                    99
                ) < valid_pct)) begin
              rec_valid_o <= 1'b1;
              for (int i = 0; i < 16; i++) begin
                rec_beat_o.data[8*i+:8] <= out_byte(16'(tag), out_beats * 16 + 32'(i));
              end
              rec_beat_o.hdr <= (block_beats == 2 * sub_blocks(block_index));
            end else begin
              rec_valid_o <= 1'b0;
            end
          end
          out_done = (block_index >= plan.out_count) ? 1 : 0;
        end else begin
          // encoder bytes
          if (sout_valid_o && sout_ready_i) begin
            out_bytes += 32'(sout_beat_o.count);
            out_beats++;
            blocks_o <= 16'(out_beats);
          end
          if (!(sout_valid_o && !sout_ready_i)) begin
            if ((state == EngRun) && (out_bytes < plan.out_count) && ($urandom_range(
                    99
                ) < valid_pct)) begin
              int unsigned n;
              n = $urandom_range(16, 1);
              if (n > plan.out_count - out_bytes) begin
                n = plan.out_count - out_bytes;
              end
              sout_valid_o <= 1'b1;
              sout_beat_o.count <= 5'(n);
              sout_beat_o.last <= !plan.overflow && (out_bytes + n == plan.out_count);
              for (int i = 0; i < 16; i++) begin
                sout_beat_o.data[8*i+:8] <= out_byte(16'(tag), out_bytes + 32'(i));
              end
            end else begin
              sout_valid_o <= 1'b0;
            end
          end
          out_done = (out_bytes >= plan.out_count) ? 1 : 0;
          if (plan.overflow && out_done && !overflow_sent) begin
            overflow_o <= 1'b1;
            overflow_sent = 1'b1;
          end
          byte_pos_o <= 32'(out_bytes);
        end
        if (!Encoder) begin
          byte_pos_o <= 32'(in_bytes);
        end
        consumed_all = own_done;
        output_done  = (out_done != 0);

        if ((state == EngRun) && (plan.unit_err != ErrNone) && (cycle == plan.unit_err_cycle)) begin
          ev_o[plan.unit_err_src] <= '{valid: 1'b1, code: plan.unit_err};
          if (plan.unit_err2 != ErrNone) begin
            ev_o[plan.unit_err2_src] <= '{valid: 1'b1, code: plan.unit_err2};
          end
          drove[tag].err_pos = Encoder ? 32'(out_bytes) : 32'(in_bytes);
          // an event in the cycle of its take: the position of the next cycle
          ev_take_o[plan.unit_err_src] <= plan.unit_err_take;
        end
        if ((state == EngRun) && (plan.unit_err != ErrNone) && plan.unit_err_take &&
            (cycle == plan.unit_err_cycle + 1)) begin
          drove[tag].err_pos = 32'(in_bytes);
        end

        // snapshots: a wavefront set at a planned cycle, a dependent-slice set at the end
        snap_take_o <= 1'b0;
        if (copying) begin
          if (snap_beat_valid_o && snap_beat_ready_i) begin
            copy_beat++;
          end else if (snap_beat_valid_o) begin
            fail("snapshot beat not taken at once");
          end
          if (copy_beat == SnapBeats) begin
            copying = 1'b0;
            snap_beat_valid_o <= 1'b0;
          end else begin
            for (int i = 0; i < 16; i++) begin
              snap_beat_o.data[8*i+:8] <=
                  set_byte(16'(tag), int'(snap_req_kind), 16 * copy_beat + i);
            end
            snap_beat_o.last  <= (copy_beat == SnapBeats - 1);
            snap_beat_valid_o <= 1'b1;
          end
        end else if (snap_req && (state == EngRun) && !drain_i) begin
          if (snap_room_i) begin
            snap_req = 1'b0;
            snap_take_o <= 1'b1;
            snap_kind_o <= snap_req_kind;
            copying   = 1'b1;
            copy_beat = 0;
            copies++;
            drove[tag].saved[snap_req_kind] = 1'b1;
          end else begin
            copy_waits++;
          end
        end else if (!snap_req && (state == EngRun)) begin
          if (plan.snap_wpp && !wpp_done && (cycle >= plan.snap_cycle)) begin
            snap_req = 1'b1;
            snap_req_kind = SnapWpp;
            wpp_done = 1'b1;
          end else if (plan.snap_dep && !dep_done && own_done && out_done && !plan.hang &&
                       (cycle >= plan.run_cycles)) begin
            snap_req = 1'b1;
            snap_req_kind = SnapDep;
            dep_done = 1'b1;
          end
        end
        if (state == EngAbort) begin
          snap_req = 1'b0;
        end

        // end once the input is read, the output written, the time spent and every copy sent
        if ((plan.record_lag || !rec_valid_o) && !sout_valid_o && !copying && !snap_req &&
            ((state == EngAbort) || (own_done && out_done && !plan.hang &&
                                     (cycle >= plan.run_cycles) &&
                                     (dep_done || !plan.snap_dep)))) begin
          state = EngEnd;
          job_end_o <= 1'b1;
          if (lag_q.size() > lag_peak) begin
            lag_peak = lag_q.size();
          end
          wait_o <= 1'b0;
          drove[tag].stream_bytes = Encoder ? (plan.overflow ? 32'(plan.needed_bytes) :
                                               32'(out_bytes)) : 32'(in_bytes);
          drove[tag].record_bytes = Encoder ? 32'(in_bytes) :
              32'(16 * out_beats + (open_block != 0 ? 16 : 0));
          drove[tag].overflow = plan.overflow && overflow_sent;
          stats_o.regular_bins <= plan.regular_bins;
          stats_o.bypass_bins <= plan.bypass_bins;
          stats_o.term_bins <= plan.term_bins;
          stats_o.blocks <= Encoder ? 16'(out_beats) : 16'(block_index);
          stats_o.stream_bytes <= drove[tag].stream_bytes;
          stats_o.record_bytes <= 32'hDEAD_BEEF;
          drove[tag].stats.regular_bins = plan.regular_bins;
          drove[tag].stats.bypass_bins = plan.bypass_bins;
          drove[tag].stats.term_bins = plan.term_bins;
          drove[tag].stats.blocks = Encoder ? 16'(out_beats) : 16'(block_index);
          drove[tag].stats.stream_bytes = drove[tag].stream_bytes;
          in_sum[tag] = sum;
          in_count[tag] = in_bytes;
        end
      end else if (state == EngEnd) begin
        cycle++;
        drove[tag].cycles = cycle;
        state = EngIdle;
        running_tag = -1;
        if (job_active_i !== 1'b1) begin
          fail("job_end while the job was not active");
        end
      end

      // buffered records drain whatever state the job is in
      if (!Encoder && plan.record_lag) begin
        if (rec_valid_o && rec_ready_i) begin
          void'(lag_q.pop_front());
        end
        rec_valid_o <= (lag_q.size() != 0);
        if (lag_q.size() != 0) begin
          rec_beat_o <= lag_q[0];
        end
      end
      lag_count = lag_q.size();

      in_ready_o <= ($urandom_range(99) < ready_pct) && own_live;

      // context bank
      if (init_valid_i && (idle_state != IdleLoading)) begin
        fail("init beat outside a load");
      end
      if (job_start_i) begin
        idle_state = IdleEmpty;
      end else if (init_start_i) begin
        idle_state = IdleLoading;
        init_sum   = 0;
        init_beats = 0;
        init_err   = 1'b0;
      end else if (idle_state == IdleLoading) begin
        if (init_valid_i && init_ready_o) begin
          for (int unsigned i = 0; i < 16; i++) begin
            init_sum = init_sum * 31 + 32'(init_beat_i.data[8*i+:8]);
          end
          init_err = init_err || init_beat_i.err;
          init_beats++;
          if (init_beat_i.last) begin
            idle_state = init_err ? IdleEmpty : IdleTable;
            if (init_beats != InitBlockBeats) begin
              fail($sformatf("init block of %0d beats", init_beats));
            end
          end
        end
      end
      init_ready_o <= ($urandom_range(99) < ready_pct);

      // tables
      if (tbl_valid_i && !tbl_loading) begin
        fail("table beat outside a load");
      end
      if (tbl_load_i) begin
        tbl_loading = 1'b1;
        tbl_beats = 0;
        tbl_bad = 1'b0;
        tbl_busy_o <= 1'b1;
        tables_valid_o <= 1'b0;
      end else if (tbl_loading) begin
        if (tbl_valid_i && tbl_ready_o) begin
          for (int unsigned i = 0; i < 16; i++) begin
            if (tbl_beat_i.data[8*i+:8] != header_byte(16 * tbl_beats + i)) begin
              tbl_bad = 1'b1;
            end
          end
          tbl_bad = tbl_bad || tbl_beat_i.err;
          tbl_beats++;
          if (tbl_beat_i.last) begin
            tbl_loading = 1'b0;
            tbl_wait = 6;
            if (tbl_beats != TableUsedBeats) begin
              fail($sformatf("table load of %0d beats", tbl_beats));
            end
          end
        end
      end else if (tbl_wait != 0) begin
        tbl_wait--;
        if (tbl_wait == 0) begin
          tbl_busy_o <= 1'b0;
          tables_valid_o <= !tbl_bad;
        end
      end
      tbl_ready_o <= tbl_loading && ($urandom_range(99) < ready_pct);
    end
  end

endmodule
