module tb_job_env
  import slp_pkg::*;
  import tb_job_pkg::*;
#(
    parameter bit Encoder = 1'b0,
    parameter int unsigned Seed = 1
) (
    output logic done_o,
    output int unsigned errors_o
);

  typedef enum int {
    ExpOk,
    ExpNotRun,
    ExpRunErr,
    ExpAnyErr
  } exp_kind_e;

  typedef struct {
    int tag;
    int prev_tag;
    logic [1:0] standard;
    logic [1:0] init_type;
    logic [5:0] qp;
    bit field_pic;
    bit sign_hiding;
    bit init_saved;
    logic [39:0] init_addr;
    logic [1:0] save_en;
    logic [1:0][39:0] save_addr;
    logic [1:0] zero_prefix;
    logic [39:0] slice_addr;
    logic [31:0] slice_len;
    logic [39:0] record_addr;
    logic [31:0] record_len;
    fault_e fault;
    plan_t plan;
    exp_kind_e kind;
    slp_err_e code;
    bit pos_exact;
    bit skip_tag;
    bit skip_record_bytes;
    bit [SnapKinds-1:0] save_fail;
  } job_t;

  typedef struct {
    int tag;
    int kind;
  } writer_t;

  localparam logic [39:0] DescBase = 40'h03_0001_0000;
  localparam logic [39:0] CmplBase = 40'h03_0002_0000;
  localparam logic [39:0] TableBase = 40'h03_0100_0000;
  localparam logic [39:0] SliceArea = 40'h04_0000_0000;
  localparam logic [39:0] RecordArea = 40'h05_0000_0000;
  localparam logic [39:0] SetArea = 40'h06_0000_0000;
  localparam int unsigned PollLimit = 400000;

  // clock and resets
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic pin_rst_n;
  logic eng_rst_req;
  logic eng_rst_n;

  always #1 clk = ~clk;

  slp_rst_sync u_pin_rst (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .clear_i(1'b0),
      .rst_no (pin_rst_n)
  );

  slp_rst_sync u_eng_rst (
      .clk_i  (clk),
      .rst_ni (pin_rst_n),
      .clear_i(eng_rst_req),
      .rst_no (eng_rst_n)
  );

  // apb
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [ApbAddrW-1:0] paddr = '0;
  logic [ApbDataW-1:0] pwdata = '0;
  logic pready;
  logic [ApbDataW-1:0] prdata;
  logic pslverr;

  // axi
  logic [AxiIdW-1:0] awid;
  logic [AddrW-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic awvalid;
  logic awready;
  logic [AxiDataW-1:0] wdata;
  logic [AxiStrbW-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [AxiIdW-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [AxiIdW-1:0] arid;
  logic [AddrW-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic arvalid;
  logic arready;
  logic [AxiIdW-1:0] rid;
  logic [AxiDataW-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  // engine side
  logic irq;
  logic drain;
  logic port_idle;
  logic head_valid;
  logic [JobTagW-1:0] head_tag;
  logic begin_job;
  logic job_start;
  slp_job_cfg_t job_cfg;
  logic job_active;
  logic job_end;
  logic eng_idle;
  logic tbl_load;
  slp_rd_beat_t tbl_beat;
  logic tbl_valid;
  logic tbl_ready;
  logic tables_valid;
  logic tbl_busy;
  logic init_start;
  slp_rd_beat_t init_beat;
  logic init_valid;
  logic init_ready;
  slp_idle_e idle_state;
  logic snap_take;
  slp_snap_e snap_kind;
  slp_snap_beat_t snap_beat;
  logic snap_beat_valid;
  logic snap_beat_ready;
  logic snap_room;
  slp_rec_beat_t rec_beat;
  logic rec_valid;
  logic rec_ready;
  slp_byte_beat_t sout_beat;
  logic sout_valid;
  logic sout_ready;
  logic overflow;
  slp_err_ev_t job_err;
  slp_err_ev_t [ErrSrcN-1:0] model_ev;
  logic [ErrSrcN-1:0] model_take;
  slp_err_ev_t [ErrSrcN-1:0] err_ev;
  logic err_valid;
  slp_err_e err_code;
  logic [31:0] err_pos;
  slp_job_stats_t stats;
  logic [31:0] wdog_base;
  logic [31:0] wdog_per_byte;
  logic [31:0] wdog_per_block;
  logic wait_mem;
  logic model_wait;
  logic abort;
  logic [31:0] byte_pos;
  logic [15:0] blocks;
  logic [15:0] blocks_prev;
  slp_rd_beat_t in_beat;
  logic in_valid;
  logic in_ready;

  slp_job #(
      .Encoder(Encoder)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (pin_rst_n),
      .eng_rst_ni       (eng_rst_n),
      .psel_i           (psel),
      .penable_i        (penable),
      .pwrite_i         (pwrite),
      .paddr_i          (paddr),
      .pwdata_i         (pwdata),
      .pstrb_i          (4'hF),
      .pprot_i          (3'b000),
      .pready_o         (pready),
      .prdata_o         (prdata),
      .pslverr_o        (pslverr),
      .axi_awid_o       (awid),
      .axi_awaddr_o     (awaddr),
      .axi_awlen_o      (awlen),
      .axi_awsize_o     (awsize),
      .axi_awburst_o    (awburst),
      .axi_awcache_o    (awcache),
      .axi_awprot_o     (awprot),
      .axi_awvalid_o    (awvalid),
      .axi_awready_i    (awready),
      .axi_wdata_o      (wdata),
      .axi_wstrb_o      (wstrb),
      .axi_wlast_o      (wlast),
      .axi_wvalid_o     (wvalid),
      .axi_wready_i     (wready),
      .axi_bid_i        (bid),
      .axi_bresp_i      (bresp),
      .axi_bvalid_i     (bvalid),
      .axi_bready_o     (bready),
      .axi_arid_o       (arid),
      .axi_araddr_o     (araddr),
      .axi_arlen_o      (arlen),
      .axi_arsize_o     (arsize),
      .axi_arburst_o    (arburst),
      .axi_arcache_o    (arcache),
      .axi_arprot_o     (arprot),
      .axi_arvalid_o    (arvalid),
      .axi_arready_i    (arready),
      .axi_rid_i        (rid),
      .axi_rdata_i      (rdata),
      .axi_rresp_i      (rresp),
      .axi_rlast_i      (rlast),
      .axi_rvalid_i     (rvalid),
      .axi_rready_o     (rready),
      .irq_o            (irq),
      .eng_rst_req_o    (eng_rst_req),
      .drain_o          (drain),
      .port_idle_i      (port_idle),
      .head_valid_o     (head_valid),
      .head_tag_o       (head_tag),
      .begin_i          (begin_job),
      .job_start_o      (job_start),
      .job_cfg_o        (job_cfg),
      .job_active_o     (job_active),
      .job_end_i        (job_end),
      .eng_idle_i       (eng_idle),
      .tbl_load_o       (tbl_load),
      .tbl_beat_o       (tbl_beat),
      .tbl_valid_o      (tbl_valid),
      .tbl_ready_i      (tbl_ready),
      .tables_valid_i   (tables_valid),
      .tbl_busy_i       (tbl_busy),
      .init_start_o     (init_start),
      .init_beat_o      (init_beat),
      .init_valid_o     (init_valid),
      .init_ready_i     (init_ready),
      .idle_state_i     (idle_state),
      .snap_take_i      (snap_take),
      .snap_kind_i      (snap_kind),
      .snap_beat_i      (snap_beat),
      .snap_beat_valid_i(snap_beat_valid),
      .snap_beat_ready_o(snap_beat_ready),
      .snap_room_o      (snap_room),
      .in_beat_o        (in_beat),
      .in_valid_o       (in_valid),
      .in_ready_i       (in_ready),
      .rec_beat_i       (rec_beat),
      .rec_valid_i      (rec_valid),
      .rec_ready_o      (rec_ready),
      .sout_beat_i      (sout_beat),
      .sout_valid_i     (sout_valid),
      .sout_ready_o     (sout_ready),
      .overflow_i       (overflow),
      .err_o            (job_err),
      .err_valid_i      (err_valid),
      .err_code_i       (err_code),
      .err_pos_i        (err_pos),
      .stats_i          (stats),
      .wdog_base_o      (wdog_base),
      .wdog_per_byte_o  (wdog_per_byte),
      .wdog_per_block_o (wdog_per_block),
      .wait_mem_o       (wait_mem)
  );

  slp_err_ev_t extra_ev;
  bit align_abort = 1'b0;

  // a unit error timed to the access phase of a host abort
  always @(posedge clk) begin
    extra_ev <= '0;
    if (align_abort && psel && !penable && pwrite && (paddr == RegCtrl) && pwdata[CtrlAbort]) begin
      extra_ev <= '{valid: 1'b1, code: ErrEgkPrefix};
    end
  end

  always_comb begin
    err_ev = model_ev;
    err_ev[ErrSrcJob] = job_err;
    if (extra_ev.valid) begin
      err_ev[ErrSrcAvc] = extra_ev;
    end
  end

  slp_err u_err (
      .clk_i           (clk),
      .rst_ni          (eng_rst_n),
      .job_start_i     (job_start),
      .job_active_i    (job_active),
      .job_end_i       (job_end),
      .ev_i            (err_ev),
      .ev_take_i       (model_take),
      .byte_pos_i      (byte_pos),
      .wdog_base_i     (wdog_base),
      .wdog_per_byte_i (wdog_per_byte),
      .wdog_per_block_i(wdog_per_block),
      .slice_len_i     (job_cfg.slice_len),
      .block_i         (blocks == blocks_prev + 16'd1),
      .wait_i          (wait_mem || model_wait),
      .abort_o         (abort),
      .err_valid_o     (err_valid),
      .err_code_o      (err_code),
      .err_pos_o       (err_pos)
  );

  // the model engine counts blocks, the watchdog takes one pulse per block
  always @(posedge clk) blocks_prev <= (!eng_rst_n || job_start) ? 16'd0 : blocks;

  tb_job_mem u_mem (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .awid_i   (awid),
      .awaddr_i (awaddr),
      .awlen_i  (awlen),
      .awsize_i (awsize),
      .awburst_i(awburst),
      .awvalid_i(awvalid),
      .awready_o(awready),
      .wdata_i  (wdata),
      .wstrb_i  (wstrb),
      .wlast_i  (wlast),
      .wvalid_i (wvalid),
      .wready_o (wready),
      .bid_o    (bid),
      .bresp_o  (bresp),
      .bvalid_o (bvalid),
      .bready_i (bready),
      .arid_i   (arid),
      .araddr_i (araddr),
      .arlen_i  (arlen),
      .arsize_i (arsize),
      .arburst_i(arburst),
      .arvalid_i(arvalid),
      .arready_o(arready),
      .rid_o    (rid),
      .rdata_o  (rdata),
      .rresp_o  (rresp),
      .rlast_o  (rlast),
      .rvalid_o (rvalid),
      .rready_i (rready)
  );

  tb_job_eng #(
      .Encoder(Encoder)
  ) u_eng (
      .clk_i            (clk),
      .rst_ni           (eng_rst_n),
      .head_valid_i     (head_valid),
      .head_tag_i       (head_tag),
      .begin_o          (begin_job),
      .job_start_i      (job_start),
      .job_cfg_i        (job_cfg),
      .job_active_i     (job_active),
      .job_end_o        (job_end),
      .eng_idle_o       (eng_idle),
      .drain_i          (drain),
      .port_idle_o      (port_idle),
      .abort_i          (abort),
      .in_beat_i        (in_beat),
      .in_valid_i       (in_valid),
      .in_ready_o       (in_ready),
      .rec_beat_o       (rec_beat),
      .rec_valid_o      (rec_valid),
      .rec_ready_i      (rec_ready),
      .sout_beat_o      (sout_beat),
      .sout_valid_o     (sout_valid),
      .sout_ready_i     (sout_ready),
      .overflow_o       (overflow),
      .stats_o          (stats),
      .ev_o             (model_ev),
      .ev_take_o        (model_take),
      .byte_pos_o       (byte_pos),
      .blocks_o         (blocks),
      .wait_o           (model_wait),
      .init_start_i     (init_start),
      .init_beat_i      (init_beat),
      .init_valid_i     (init_valid),
      .init_ready_o     (init_ready),
      .idle_state_o     (idle_state),
      .snap_room_i      (snap_room),
      .snap_take_o      (snap_take),
      .snap_kind_o      (snap_kind),
      .snap_beat_o      (snap_beat),
      .snap_beat_valid_o(snap_beat_valid),
      .snap_beat_ready_i(snap_beat_ready),
      .tbl_load_i       (tbl_load),
      .tbl_beat_i       (tbl_beat),
      .tbl_valid_i      (tbl_valid),
      .tbl_ready_o      (tbl_ready),
      .tables_valid_o   (tables_valid),
      .tbl_busy_o       (tbl_busy)
  );

  // scoreboard state
  int unsigned errors = 0;
  int unsigned checked = 0;
  job_t jobs[int];
  int order_q[$];
  int next_tag = 'h100;
  int last_tag = -1;
  logic [4:0] desc_tail = '0;
  logic [4:0] cmpl_tail = '0;
  bit block_written[int];
  longint unsigned cycle_count = 0;
  longint unsigned eng_rst_cycles = 0;
  int unsigned race_seen = 0;
  bit auto_collect = 1'b1;
  bit race_check = 1'b0;

  assign errors_o = errors + u_eng.errors + u_mem.protocol_errors;

  longint unsigned last_end = 0;
  longint unsigned min_gap = 0;

  // saved sets: the last job before a reader that writes each address, and the snapshot
  // bursts without their B response, by set address
  writer_t set_writer[logic [39:0]];
  int unsigned set_bursts[logic [39:0]];
  logic [39:0] snap_aw_q[$];
  bit saved_reader[logic [39:0]];
  int unsigned saved_reads;
  int unsigned saved_reads_in_job;
  longint unsigned end_cycle[int];
  longint unsigned start_cycle[int];
  int end_tag = -1;

  function automatic int unsigned expected_set_sum(input logic [39:0] addr);
    int unsigned sum;
    sum = 0;
    for (int unsigned i = 0; i < SnapBytes; i++) begin
      sum = sum * 31 + 32'(set_writer.exists(addr) ?
                           set_byte(16'(set_writer[addr].tag), set_writer[addr].kind, i) :
                           u_mem.peek(addr + 40'(i)));
    end
    return sum;
  endfunction

  always @(posedge clk) begin
    if (awvalid && awready && (awid == IdSnapWr)) begin
      logic [39:0] set;
      set = {awaddr[39:9], 9'd0};
      snap_aw_q.push_back(set);
      set_bursts[set] = set_bursts.exists(set) ? set_bursts[set] + 1 : 1;
    end
    if (bvalid && bready && (bid == IdSnapWr) && (snap_aw_q.size() != 0)) begin
      set_bursts[snap_aw_q[0]]--;
      void'(snap_aw_q.pop_front());
    end
    if (arvalid && arready && (arid == IdTable) && saved_reader.exists({araddr[39:9], 9'd0})) begin
      logic [39:0] set;
      set = {araddr[39:9], 9'd0};
      saved_reads++;
      saved_reads_in_job += job_active;
      if (set_bursts.exists(set) && (set_bursts[set] != 0)) begin
        fail($sformatf("saved set %h read with %0d of its bursts unanswered", set, set_bursts[set]
             ));
      end
    end
    if (!eng_rst_n) begin
      snap_aw_q.delete();
      set_bursts.delete();
    end
  end

  always @(posedge clk) begin
    cycle_count++;
    if (job_start) begin
      start_cycle[int'(job_cfg.tag)] = cycle_count;
    end
    if (job_end) begin
      last_end = cycle_count;
      end_cycle[u_eng.running_tag] = cycle_count;
    end
    if (job_start && (last_end != 0) &&
        ((min_gap == 0) || (cycle_count - last_end < min_gap))) begin
      min_gap = cycle_count - last_end;
    end
  end

  function automatic void fail(input string msg);
    errors++;
    $error("tb_job_env(%s): %s", Encoder ? "enc" : "dec", msg);
  endfunction

  // state for a timeout report
  function automatic void dump_state();
    $display(
        "  next job state %0d err %h, running %b, closing %b closed %b, queue %0d, cmpl state %0d",
        u_dut.u_fetch.nx_state_q, u_dut.u_fetch.err_q, u_dut.u_seq.run_valid_q,
        u_dut.u_seq.cls_valid_q, u_dut.u_seq.cls_closed_q, u_dut.u_seq.cq_count_q,
        u_dut.u_seq.cw_state_q);
    $display("  head %b idle %b idle state %0d, model state %0d tag %h own done %b, skips %0d",
             head_valid, eng_idle, idle_state, u_eng.state, u_eng.running_tag, u_eng.own_done,
             u_dut.u_gate.skip_q);
    $display("  ring full %b hold %b pending %h out cmd %b slot %0d tail %0d head %0d",
             u_dut.u_seq.ring_full, u_dut.u_seq.hold_q, u_dut.wr_pending,
             u_dut.u_seq.out_cmd_pend_q, u_dut.u_seq.cq_q[0].slot, u_dut.cmpl_tail,
             u_dut.cmpl_head);
  endfunction

  // apb host
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     output logic [31:0] value, output logic err);
    @(posedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= data;
    @(posedge clk);
    penable <= 1'b1;
    forever begin
      @(posedge clk);
      if (pready) begin
        break;
      end
    end
    value = prdata;
    err   = pslverr;
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] value;
    logic err;
    apb(1'b1, addr, data, value, err);
    if (err) begin
      fail($sformatf("write to %h answered with PSLVERR", addr));
    end
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] value);
    logic err;
    apb(1'b0, addr, '0, value, err);
    if (err) begin
      fail($sformatf("read of %h answered with PSLVERR", addr));
    end
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] mask,
                            input logic [31:0] value, input string what);
    logic [31:0] got;
    rd(addr, got);
    if ((got & mask) != (value & mask)) begin
      fail($sformatf("%s: register %h reads %h, expected %h (mask %h)", what, addr, got, value, mask
           ));
    end
  endtask

  task automatic wait_cycles(input int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  // poll a register until (value & mask) == want
  task automatic poll(input logic [11:0] addr, input logic [31:0] mask, input logic [31:0] want,
                      input string what);
    logic [31:0] got;
    longint unsigned start;
    start = cycle_count;
    forever begin
      rd(addr, got);
      if ((got & mask) == want) begin
        break;
      end
      if (cycle_count - start > PollLimit) begin
        fail($sformatf("timeout waiting for %s (register %h reads %h)", what, addr, got));
        break;
      end
      wait_cycles(8);
    end
  endtask

  // memory images
  task automatic write_tables();
    for (int unsigned i = 0; i < TableHeaderBytes; i++) begin
      u_mem.poke(TableBase + 40'(i), header_byte(i));
    end
  endtask

  function automatic int unsigned block_of(input job_t j);
    return {j.standard[0], j.init_type, j.qp};
  endfunction

  function automatic void write_block(input int unsigned block);
    if (!block_written.exists(int'(block))) begin
      for (int unsigned i = 0; i < InitBlockBytes; i++) begin
        u_mem.poke(TableBase + 40'(TableHeaderBytes) + 40'(block * InitBlockBytes + i), init_byte(
                   block, i));
      end
      block_written[int'(block)] = 1'b1;
    end
  endfunction

  function automatic slp_job_cfg_t cfg_of(input job_t j);
    slp_job_cfg_t c;
    c.standard = slp_std_e'(j.standard);
    c.init_type = j.init_type;
    c.slice_qp = j.qp;
    c.field_pic = j.field_pic;
    c.sign_hiding = j.sign_hiding;
    c.init_saved = j.init_saved;
    c.init_addr = j.init_saved ? j.init_addr : '0;
    c.save_en = j.save_en;
    c.save_addr = j.save_addr;
    c.zero_prefix = j.zero_prefix;
    c.tag = 16'(j.tag);
    c.slice_addr = j.slice_addr;
    c.slice_len = j.slice_len;
    c.record_addr = j.record_addr;
    c.record_len = j.record_len;
    return c;
  endfunction

  // a valid job with a random plan
  function automatic job_t new_job();
    job_t j;
    int unsigned n;
    j.tag = next_tag++;
    j.prev_tag = -1;
    j.standard = 2'($urandom_range(1));
    j.init_type = (j.standard == 2'd0) ? 2'($urandom_range(3)) : 2'($urandom_range(2));
    j.qp = 6'($urandom_range(QpMax));
    j.field_pic = (j.standard == 2'd0) && ($urandom_range(1) == 1);
    j.sign_hiding = (j.standard == 2'd1) && ($urandom_range(1) == 1);
    j.init_saved = 1'b0;
    j.init_addr = '0;
    j.save_en = '0;
    j.save_addr = '0;
    j.zero_prefix = 2'($urandom_range(2));
    n = j.tag - 'h100;
    j.slice_addr = SliceArea + 40'(n * 'h2000) + 40'($urandom_range(15));
    j.record_addr = RecordArea + 40'(n * 'h2000);
    j.fault = FaultNone;
    j.plan = empty_plan();
    j.plan.run_cycles = $urandom_range(200, 10);
    j.plan.regular_bins = $urandom;
    j.plan.bypass_bins = $urandom;
    j.plan.term_bins = 16'($urandom);
    if (Encoder) begin
      j.record_len = 32'(16 * $urandom_range(40, 1));
      j.plan.out_count = $urandom_range(300, 0);
      j.slice_len = 32'(j.plan.out_count + $urandom_range(64));
    end else begin
      j.slice_len = 32'($urandom_range(700, 1));
      j.plan.out_count = $urandom_range(12, 0);
      j.record_len = 32'(16 * (3 * j.plan.out_count + 4));
    end
    j.kind = ExpOk;
    j.code = ErrNone;
    j.pos_exact = 1'b0;
    j.skip_tag = 1'b0;
    j.skip_record_bytes = 1'b0;
    j.save_fail = '0;
    return j;
  endfunction

  // decoder record capacity for the planned blocks
  function automatic void fit_record(inout job_t j);
    if (!Encoder) begin
      j.record_len = 32'(16 * (3 * j.plan.out_count + 4));
    end
  endfunction

  function automatic void apply_fault(input fault_e fault, inout logic [15:0][31:0] w);
    case (fault)
      FaultStandard: w[0][1:0] = 2'd2 + 2'($urandom_range(1));
      FaultInitType: begin
        w[0][1:0] = 2'd1;
        w[0][3:2] = 2'd3;
        w[0][10]  = 1'b0;
      end
      FaultQp: w[0][9:4] = 6'($urandom_range(63, 52));
      FaultZeroPrefix: w[0][14:13] = 2'd3;
      FaultRecordAlign: w[4][3:0] = 4'($urandom_range(15, 1));
      FaultRecordLen: w[6][3:0] = 4'($urandom_range(15, 1));
      FaultFieldPic: begin
        w[0][1:0] = 2'd1;
        w[0][3:2] = 2'd0;
        w[0][10]  = 1'b1;
      end
      FaultSignHiding: begin
        w[0][1:0] = 2'd0;
        w[0][11]  = 1'b1;
      end
      FaultSliceLen: w[3] = '0;
      FaultReserved15: w[0][15] = 1'b1;
      FaultReservedWord: begin
        case ($urandom_range(
            5
        ))
          0: w[8][8+$urandom_range(23)] = 1'b1;
          1: w[10][8+$urandom_range(23)] = 1'b1;
          2: w[12][8+$urandom_range(23)] = 1'b1;
          3: w[13][2+$urandom_range(29)] = 1'b1;
          default: w[14+$urandom_range(1)][$urandom_range(31)] = 1'b1;
        endcase
      end
      FaultInitAlign: begin
        w[0][12]  = 1'b1;
        w[7][8:0] = 9'($urandom_range(511, 1));
      end
      FaultSaveAlign: begin
        if ($urandom_range(1) == 0) begin
          w[13][0]  = 1'b1;
          w[9][8:0] = 9'($urandom_range(511, 1));
        end else begin
          w[13][1]   = 1'b1;
          w[11][8:0] = 9'($urandom_range(511, 1));
        end
      end
      FaultSliceHiRsvd: w[2][8+$urandom_range(23)] = 1'b1;
      default: ;
    endcase
  endfunction

  // write the descriptor and buffers, then advance DESC_TAIL
  task automatic submit(input job_t j);
    logic [15:0][31:0] w;
    logic [31:0] head;
    logic [39:0] at;
    longint unsigned start;
    start = cycle_count;
    forever begin
      rd(RegDescHead, head);
      if (5'(desc_tail - 5'(head)) < 5'd16) begin
        break;
      end
      if (cycle_count - start > PollLimit) begin
        fail("descriptor ring never drained");
        dump_state();
        break;
      end
      if (auto_collect) begin
        collect(0);
      end
      wait_cycles(16);
    end
    if (last_tag >= 0) begin
      j.prev_tag = last_tag;
    end
    last_tag = j.tag;
    if (Encoder) begin
      u_mem.poke(j.record_addr, 8'(j.tag));
      u_mem.poke(j.record_addr + 1, 8'(j.tag >> 8));
    end else begin
      u_mem.poke(j.slice_addr, 8'(j.tag));
      u_mem.poke(j.slice_addr + 1, 8'(j.tag >> 8));
    end
    if (!j.init_saved) begin
      write_block(block_of(j));
    end else begin
      u_eng.expect_init_sum[j.tag] = expected_set_sum(j.init_addr);
      saved_reader[j.init_addr] = 1'b1;
    end
    for (int k = 0; k < SnapKinds; k++) begin
      if (j.save_en[k] && (k == SnapWpp ? j.plan.snap_wpp : j.plan.snap_dep) &&
          (j.kind == ExpOk)) begin
        set_writer[j.save_addr[k]] = '{tag: j.tag, kind: k};
      end
    end
    w = '0;
    w[0] = {
      16'(j.tag),
      1'b0,
      j.zero_prefix,
      j.init_saved,
      j.sign_hiding,
      j.field_pic,
      j.qp,
      j.init_type,
      j.standard
    };
    w[1] = j.slice_addr[31:0];
    w[2] = 32'(j.slice_addr[39:32]);
    w[3] = j.slice_len;
    w[4] = j.record_addr[31:0];
    w[5] = 32'(j.record_addr[39:32]);
    w[6] = j.record_len;
    w[7] = j.init_addr[31:0];
    w[8] = 32'(j.init_addr[39:32]);
    w[9] = j.save_addr[SnapWpp][31:0];
    w[10] = 32'(j.save_addr[SnapWpp][39:32]);
    w[11] = j.save_addr[SnapDep][31:0];
    w[12] = 32'(j.save_addr[SnapDep][39:32]);
    w[13] = 32'(j.save_en);
    if (j.fault != FaultNone) begin
      apply_fault(j.fault, w);
      j.kind = ExpNotRun;
      j.code = ErrDesc;
    end
    at = DescBase + 40'(64 * desc_tail[3:0]);
    for (int i = 0; i < 16; i++) begin
      u_mem.poke32(at + 40'(4 * i), w[i]);
    end
    jobs[j.tag] = j;
    u_eng.plans[j.tag] = j.plan;
    u_eng.expect_cfg[j.tag] = cfg_of(j);
    u_eng.expect_block[j.tag] = block_of(j);
    order_q.push_back(j.tag);
    desc_tail = desc_tail + 5'd1;
    wr(RegDescTail, 32'(desc_tail));
  endtask

  function automatic int unsigned mem_sum(input logic [39:0] addr, input int unsigned len);
    int unsigned s;
    s = 0;
    for (int unsigned i = 0; i < len; i++) begin
      s = s * 31 + 32'(u_mem.peek(addr + 40'(i)));
    end
    return s;
  endfunction

  function automatic void check_output(input job_t j);
    if (Encoder) begin
      for (int unsigned i = 0; i < j.plan.out_count; i++) begin
        if (u_mem.peek(j.slice_addr + 40'(i)) != out_byte(16'(j.tag), i)) begin
          fail($sformatf("job %h: slice byte %0d wrong", j.tag, i));
          break;
        end
      end
    end else begin
      int unsigned pos;
      int unsigned beat;
      pos  = 0;
      beat = 0;
      for (int unsigned b = 0; b < j.plan.out_count; b++) begin
        int unsigned subs;
        subs = 2 * (b % 3);
        for (int unsigned k = 0; k <= subs; k++) begin
          int unsigned slot;
          slot = (k == subs) ? pos : pos + 1 + k;
          for (int unsigned i = 0; i < 16; i++) begin
            if (u_mem.peek(
                    j.record_addr + 40'(16 * slot + i)
                ) != out_byte(
                    16'(j.tag), 16 * beat + i
                )) begin
              fail($sformatf("job %h: record beat %0d wrong", j.tag, beat));
              return;
            end
          end
          beat++;
        end
        pos += 1 + subs;
      end
    end
  endfunction

  // compare one completion record with the expectation
  task automatic check_record(input int tag, input logic [39:0] at);
    logic [7:0][31:0] w;
    job_t j;
    exp_kind_e kind;
    slp_err_e code;
    bit not_run;
    bit overflow_flag;
    drove_t d;
    for (int i = 0; i < 8; i++) begin
      w[i] = u_mem.peek32(at + 40'(4 * i));
    end
    j = jobs[tag];
    kind = j.kind;
    code = j.code;
    checked++;
    if (!j.skip_tag && (w[0][15:0] != 16'(tag))) begin
      fail($sformatf("record at %h has tag %h, expected %h", at, w[0][15:0], tag));
      return;
    end
    not_run = w[0][24+CmplFlagNotRun];
    overflow_flag = w[0][24+CmplFlagOverflow];
    if (w[0][23:16] != 8'(code)) begin
      fail($sformatf("job %h: code %h, expected %h", tag, w[0][23:16], code));
    end
    if (w[0][24+CmplFlagError] != (code != ErrNone)) begin
      fail($sformatf("job %h: error flag %b", tag, w[0][24+CmplFlagError]));
    end
    if (w[0][31:29] != '0) begin
      fail($sformatf("job %h: reserved flags %h", tag, w[0][31:24]));
    end
    if (w[0][24+CmplFlagWppSaved+:SnapKinds] != ((not_run || !u_eng.drove.exists(
            tag
        )) ? '0 : u_eng.drove[tag].saved & ~j.save_fail)) begin
      fail($sformatf("job %h: saved-set flags %b", tag, w[0][24+CmplFlagWppSaved+:SnapKinds]));
    end
    case (kind)
      ExpNotRun: begin
        if (!not_run || overflow_flag || (w[7:1] != '0)) begin
          fail($sformatf("job %h: not-run record wrong (flags %h)", tag, w[0][31:24]));
        end
        if (u_eng.drove.exists(tag)) begin
          fail($sformatf("job %h ran although it must not", tag));
        end
      end
      ExpAnyErr: ;
      default: begin
        if (not_run || !u_eng.drove.exists(tag)) begin
          fail($sformatf("job %h did not run", tag));
          return;
        end
        d = u_eng.drove[tag];
        if (overflow_flag != d.overflow) begin
          fail($sformatf("job %h: overflow flag %b", tag, overflow_flag));
        end
        if (j.skip_record_bytes) begin
          d.record_bytes = w[3];
        end
        // an overflow counts the blocks up to the first one that does not fit
        if (!Encoder && (j.code == ErrRecordOverflow)) begin
          int unsigned used;
          used = 0;
          for (int unsigned b = 0; b < 16'hFFFF; b++) begin
            used += 16 * (2 * u_eng.sub_blocks(b) + 1);
            if (used > j.record_len) begin
              d.stats.blocks = 16'(b + 1);
              break;
            end
          end
        end
        if ((w[2] != d.stream_bytes) || (w[3] != d.record_bytes) ||
            (w[4] != d.stats.regular_bins) || (w[5] != d.stats.bypass_bins) ||
            (w[6] != {d.stats.blocks, d.stats.term_bins}) || (w[7] != d.cycles)) begin
          fail($sformatf(
               "job %h: statistics %h %h %h %h %h %h, expected %h %h %h %h %h %h",
               tag,
               w[2],
               w[3],
               w[4],
               w[5],
               w[6],
               w[7],
               d.stream_bytes,
               d.record_bytes,
               d.stats.regular_bins,
               d.stats.bypass_bins,
               {
                 d.stats.blocks, d.stats.term_bins
               },
               d.cycles
               ));
        end
        if (kind == ExpOk) begin
          if (w[1] != '0) begin
            fail($sformatf("job %h: error position %h without an error", tag, w[1]));
          end
          if ((u_eng.in_count[tag] != (Encoder ? j.record_len : j.slice_len)) ||
              (u_eng.in_sum[tag] != mem_sum(
                  Encoder ? j.record_addr : j.slice_addr, Encoder ? j.record_len : j.slice_len
              ))) begin
            fail($sformatf("job %h: input packet differs from memory", tag));
          end
          check_output(j);
        end else if (j.pos_exact && (w[1] != d.err_pos)) begin
          fail($sformatf("job %h: error position %h, expected %h", tag, w[1], d.err_pos));
        end
      end
    endcase
  endtask

  // take every completion that is ready, waiting until wait_for of them came
  task automatic collect(input int unsigned wait_for);
    logic [31:0] head;
    int unsigned got;
    longint unsigned start;
    got   = 0;
    start = cycle_count;
    forever begin
      rd(RegCmplHead, head);
      while (5'(head) != cmpl_tail) begin
        if (order_q.size() == 0) begin
          fail("completion without a submitted job");
          break;
        end
        check_record(order_q.pop_front(), CmplBase + 40'(32 * cmpl_tail[3:0]));
        cmpl_tail = cmpl_tail + 5'd1;
        got++;
      end
      wr(RegCmplTail, 32'(cmpl_tail));
      if (got >= wait_for) begin
        break;
      end
      if (cycle_count - start > PollLimit) begin
        fail($sformatf("timeout waiting for %0d completions (%0d came)", wait_for, got));
        dump_state();
        break;
      end
      wait_cycles(20);
    end
  endtask

  task automatic run_batch(input job_t list[$]);
    int unsigned total;
    total = list.size() + order_q.size();
    foreach (list[i]) begin
      submit(list[i]);
      if ($urandom_range(3) == 0) begin
        collect(0);
      end
    end
    collect(order_q.size());
  endtask

  task automatic wait_running(input int tag);
    longint unsigned start;
    start = cycle_count;
    while (!((u_eng.running_tag == tag) && u_eng.consumed_all && u_eng.output_done)) begin
      @(posedge clk);
      if (cycle_count - start > PollLimit) begin
        fail($sformatf("job %h never ran", tag));
        break;
      end
    end
  endtask

  task automatic program_bases();
    wr(RegDescBaseLo, DescBase[31:0]);
    wr(RegDescBaseHi, 32'(DescBase[39:32]));
    wr(RegCmplBaseLo, CmplBase[31:0]);
    wr(RegCmplBaseHi, 32'(CmplBase[39:32]));
    wr(RegTableBaseLo, TableBase[31:0]);
    wr(RegTableBaseHi, 32'(TableBase[39:32]));
    wr(RegIrqEnable, 32'h7F);
    desc_tail = '0;
    cmpl_tail = '0;
    last_tag  = -1;
  endtask

  task automatic load_tables();
    wr(RegIrqStatus, 32'(1 << IrqTableDone) | 32'(1 << IrqTableError));
    wr(RegCtrl, 32'(1 << CtrlTableLoad) | 32'(1 << CtrlEnable));
    poll(RegIrqStatus, 32'(1 << IrqTableDone), 32'(1 << IrqTableDone), "table load");
    expect_reg(RegStatus, 32'(1 << StatusTablesValid), 32'(1 << StatusTablesValid), "tables");
    wr(RegIrqStatus, 32'(1 << IrqTableDone));
  endtask

  // every register after a reset
  task automatic check_reset_values(input bit bus_hang);
    expect_reg(RegId, '1, Encoder ? IdValueEnc : IdValueDec, "id");
    expect_reg(RegCtrl, '1, '0, "ctrl reset");
    expect_reg(RegStatus, '1, 32'(bus_hang) << StatusBusHang, "status reset");
    expect_reg(RegIrqEnable, '1, '0, "irq enable reset");
    expect_reg(RegDescBaseLo, '1, '0, "desc base reset");
    expect_reg(RegDescBaseHi, '1, '0, "desc base hi reset");
    expect_reg(RegDescTail, '1, '0, "desc tail reset");
    expect_reg(RegDescHead, '1, '0, "desc head reset");
    expect_reg(RegCmplBaseLo, '1, '0, "cmpl base reset");
    expect_reg(RegCmplBaseHi, '1, '0, "cmpl base hi reset");
    expect_reg(RegCmplHead, '1, '0, "cmpl head reset");
    expect_reg(RegCmplTail, '1, '0, "cmpl tail reset");
    expect_reg(RegTableBaseLo, '1, '0, "table base reset");
    expect_reg(RegTableBaseHi, '1, '0, "table base hi reset");
    expect_reg(RegWdogBase, '1, WdogBaseReset, "wdog base reset");
    expect_reg(RegWdogPerByte, '1, WdogPerByteReset, "wdog per byte reset");
    expect_reg(RegWdogPerBlock, '1, WdogPerBlockReset, "wdog per block reset");
    expect_reg(RegBusTimeout, '1, BusTimeoutReset, "bus timeout reset");
    expect_reg(RegJobCount, '1, '0, "job count reset");
  endtask

  // an APB read issued while the engine is in reset completes in the first ready cycle
  task automatic read_through_reset();
    logic [31:0] value;
    logic err;
    longint unsigned released;
    fork
      begin
        @(posedge clk iff (eng_rst_n === 1'b1));
        released = cycle_count;
      end
      apb(1'b0, RegId, '0, value, err);
    join
    if (err || (value != (Encoder ? IdValueEnc : IdValueDec))) begin
      fail("read through reset returned a wrong value");
    end
    if (cycle_count > released + 2) begin
      fail($sformatf("read through reset ended %0d cycles after the release", cycle_count - released
           ));
    end
  endtask

  // register fields
  task automatic phase_registers();
    logic [31:0] v;
    logic err;
    check_reset_values(1'b0);

    wr(RegIrqEnable, '1);
    expect_reg(RegIrqEnable, '1, 32'h7F, "irq enable mask");
    wr(RegDescBaseLo, '1);
    expect_reg(RegDescBaseLo, '1, 32'hFFFF_FFC0, "desc base lo mask");
    wr(RegDescBaseHi, '1);
    expect_reg(RegDescBaseHi, '1, 32'hFF, "desc base hi mask");
    wr(RegCmplBaseLo, '1);
    expect_reg(RegCmplBaseLo, '1, 32'hFFFF_FFE0, "cmpl base lo mask");
    wr(RegCmplBaseHi, '1);
    expect_reg(RegCmplBaseHi, '1, 32'hFF, "cmpl base hi mask");
    wr(RegTableBaseLo, '1);
    expect_reg(RegTableBaseLo, '1, 32'hFFFF_FFF0, "table base lo mask");
    wr(RegTableBaseHi, '1);
    expect_reg(RegTableBaseHi, '1, 32'hFF, "table base hi mask");
    for (int i = 0; i < 4; i++) begin
      logic [11:0] a;
      a = (i == 0) ? RegWdogBase : (i == 1) ? RegWdogPerByte : (i == 2) ? RegWdogPerBlock :
          RegBusTimeout;
      wr(a, 32'hA5C3_5A3C);
      expect_reg(a, '1, 32'hA5C3_5A3C, "full word register");
    end
    wr(RegCtrl, 32'hFFFF_FFE1);
    expect_reg(RegCtrl, '1, 32'h1, "ctrl reads enable only");
    wr(RegCtrl, '0);

    // read-only registers ignore writes
    for (int i = 0; i < 5; i++) begin
      logic [11:0] a;
      a = (i == 0) ? RegId : (i == 1) ? RegStatus : (i == 2) ? RegDescHead : (i == 3) ?
          RegCmplHead : RegJobCount;
      rd(a, v);
      wr(a, ~v);
      expect_reg(a, '1, v, "read-only register");
    end

    // ring pointer writes past 16 entries are ignored
    wr(RegDescTail, 32'd17);
    expect_reg(RegDescTail, '1, '0, "desc tail beyond 16");
    wr(RegDescTail, 32'd16);
    expect_reg(RegDescTail, '1, 32'd16, "desc tail of 16");
    wr(RegDescTail, 32'd0);
    expect_reg(RegDescTail, '1, 32'd0, "desc tail back to 0");
    wr(RegCmplTail, 32'd5);
    expect_reg(RegCmplTail, '1, '0, "cmpl tail ahead of head");
    wr(RegCmplTail, 32'd20);
    expect_reg(RegCmplTail, '1, 32'd20, "cmpl tail 12 behind head");
    wr(RegCmplTail, 32'd0);

    // unmapped and misaligned offsets
    for (int i = 0; i < 4; i++) begin
      logic [11:0] a;
      a = (i == 0) ? 12'h050 : (i == 1) ? 12'hFFC : (i == 2) ? 12'h006 : 12'h100;
      apb(1'b0, a, '0, v, err);
      if (!err || (v != '0)) begin
        fail($sformatf("unmapped read of %h: err %b value %h", a, err, v));
      end
      apb(1'b1, a, '1, v, err);
      if (!err) begin
        fail($sformatf("unmapped write of %h without PSLVERR", a));
      end
    end
    expect_reg(RegWdogBase, '1, 32'hA5C3_5A3C, "unmapped write changed a register");

    // restore
    wr(RegIrqEnable, '0);
    wr(RegWdogBase, WdogBaseReset);
    wr(RegWdogPerByte, WdogPerByteReset);
    wr(RegWdogPerBlock, WdogPerBlockReset);
    wr(RegBusTimeout, BusTimeoutReset);
    expect_reg(RegIrqStatus, '1, '0, "no interrupt yet");
  endtask

  // jobs before any table load never run
  task automatic phase_no_tables();
    job_t q [$];
    job_t j;
    program_bases();
    wr(RegIrqEnable, '0);
    wr(RegCtrl, 32'(1 << CtrlEnable));
    for (int i = 0; i < 2; i++) begin
      j = new_job();
      j.kind = ExpNotRun;
      j.code = ErrTablesInvalid;
      q.push_back(j);
    end
    run_batch(q);
    expect_reg(RegIrqStatus, '1, 32'(1 << IrqJobDone) | 32'(1 << IrqJobError), "irq after jobs");
    if (irq !== 1'b0) begin
      fail("irq high while disabled");
    end
    wr(RegIrqEnable, 32'(1 << IrqJobError));
    wait_cycles(2);
    if (irq !== 1'b1) begin
      fail("irq low with JOB_ERROR enabled");
    end
    wr(RegIrqStatus, 32'(1 << IrqJobError));
    wait_cycles(2);
    if (irq !== 1'b0) begin
      fail("irq high after W1C");
    end
    expect_reg(RegIrqStatus, '1, 32'(1 << IrqJobDone), "W1C clears one bit");
    wr(RegIrqStatus, '1);
    expect_reg(RegJobCount, '1, 32'd2, "job count");
    expect_reg(RegDescHead, '1, 32'd2, "desc head");
    expect_reg(RegCmplHead, '1, 32'd2, "cmpl head");
  endtask

  task automatic phase_tables();
    write_tables();

    // a read error leaves the tables invalid
    u_mem.add_region(TableBase + 40'd128, TableBase + 40'd143, 1'b1, 1'b0, AxiRespSlvErr, 0, 1'b0);
    wr(RegCtrl, 32'(1 << CtrlTableLoad) | 32'(1 << CtrlEnable));
    poll(RegIrqStatus, 32'(1 << IrqTableError), 32'(1 << IrqTableError), "table error");
    expect_reg(RegStatus, 32'(1 << StatusTablesValid), '0, "tables invalid after error");
    wr(RegIrqStatus, '1);
    u_mem.clear_regions();
    load_tables();
  endtask

  // random jobs of every kind
  task automatic phase_random(input int unsigned count);
    job_t q [$];
    job_t j;
    for (int unsigned i = 0; i < count; i++) begin
      int unsigned pick;
      j = new_job();
      pick = $urandom_range(99);
      if (pick < 12) begin
        j.fault = fault_e'($urandom_range(NumFaults - 1, 1));
        if (!Encoder && (j.fault == FaultSliceLen)) begin
          j.fault = FaultSliceLen;
        end else if (Encoder && (j.fault == FaultSliceLen)) begin
          j.fault = FaultQp;
        end
      end else if (pick < 30) begin
        // a set that no job writes, so memory holds it
        j.init_saved = 1'b1;
        j.init_addr  = SetArea + 40'h100_0000 + 40'(512 * $urandom_range(63));
      end else if (pick < 40) begin
        j.plan.unit_err = ($urandom_range(1) == 1) ? ErrArithRange : ErrTrailing;
        j.plan.unit_err_src = $urandom_range(ErrSrcN - 1, 1);
        j.plan.unit_err_cycle = $urandom_range(30, 2);
        j.plan.unit_err_take = !Encoder && ($urandom_range(1) == 1);
        if (j.plan.run_cycles < j.plan.unit_err_cycle + 5) begin
          j.plan.run_cycles = j.plan.unit_err_cycle + 5;
        end
        j.kind = ExpRunErr;
        j.code = j.plan.unit_err;
        j.pos_exact = 1'b1;
      end else if (pick < 48 && Encoder) begin
        j.plan.overflow = 1'b1;
        j.plan.needed_bytes = j.plan.out_count + $urandom_range(5000, 1);
        j.kind = ExpRunErr;
        j.code = ErrStreamOverflow;
      end else if (pick < 48) begin
        j.plan.out_count = $urandom_range(12, 4);
        j.record_len = 32'(16 * $urandom_range(3, 0));
        j.kind = ExpRunErr;
        j.code = ErrRecordOverflow;
        j.skip_record_bytes = 1'b1;
      end
      if ($urandom_range(99) < 30) begin
        give_sets(j, $urandom_range(3, 1));
      end
      q.push_back(j);
    end
    run_batch(q);
  endtask

  // every descriptor check once, between good jobs
  task automatic phase_desc_faults();
    job_t q [$];
    job_t j;
    for (int f = 1; f < NumFaults; f++) begin
      j = new_job();
      j.fault = fault_e'(f);
      if (Encoder && (j.fault == FaultSliceLen)) begin
        j.fault = FaultNone;
      end
      q.push_back(j);
      if (f % 3 == 0) begin
        q.push_back(new_job());
      end
    end
    run_batch(q);
  endtask

  // fresh save addresses for the kinds in mask, each taken once by the engine model
  int unsigned next_set = 0;

  function automatic void give_sets(inout job_t j, input int unsigned mask);
    for (int k = 0; k < SnapKinds; k++) begin
      if (mask[k]) begin
        j.save_en[k]   = 1'b1;
        j.save_addr[k] = SetArea + 40'(512 * next_set);
        next_set++;
      end
    end
    j.plan.snap_wpp   = mask[SnapWpp];
    j.plan.snap_dep   = mask[SnapDep];
    j.plan.snap_cycle = $urandom_range(20, 2);
  endfunction

  // a job restoring the set that the job before it writes
  function automatic job_t reader_of(input job_t writer, input slp_snap_e kind);
    job_t j;
    j = new_job();
    j.init_saved = 1'b1;
    j.init_addr = writer.save_addr[kind];
    return j;
  endfunction

  // saved sets: chains of writers and readers, the read held behind the write, the delays
  int unsigned delay_wpp;
  int unsigned delay_dep;

  task automatic phase_saved();
    job_t q[$];
    job_t a;
    job_t b;
    job_t c;
    int unsigned reads_before;

    // a wavefront set taken in mid-job and a dependent-slice set at the end, each restored
    a = new_job();
    a.plan.run_cycles = 300;
    give_sets(a, 3);
    a.plan.snap_cycle = 40;
    b = reader_of(a, SnapDep);
    give_sets(b, 1);
    c = reader_of(b, SnapWpp);
    q = '{a, b, c};
    run_batch(q);
    reads_before = saved_reads;

    // the same address for every link of a chain, as a stream that reuses one set
    a = new_job();
    give_sets(a, 2);
    b = reader_of(a, SnapDep);
    b.save_en[SnapDep] = 1'b1;
    b.save_addr[SnapDep] = a.save_addr[SnapDep];
    b.plan.snap_dep = 1'b1;
    c = reader_of(b, SnapDep);
    q = '{a, b, c};
    run_batch(q);

    // a reader whose set no running job writes starts its read while the writer still runs
    a = new_job();
    a.plan.run_cycles = 2000;
    give_sets(a, 1);
    a.plan.snap_cycle = 1500;
    b = new_job();
    b.init_saved = 1'b1;
    b.init_addr = SetArea + 40'h100_0000;
    q = '{a, b};
    run_batch(q);
    if (saved_reads_in_job == 0) begin
      fail("no saved-set read overlapped a running job");
    end

    // a job taking both kinds, descriptor checks of saved-set jobs, a write error on a set
    a = new_job();
    give_sets(a, 3);
    a.plan.snap_cycle = 2;
    q = '{a};
    a = new_job();
    a.fault = FaultInitAlign;
    q.push_back(a);
    a = new_job();
    a.fault = FaultSaveAlign;
    q.push_back(a);
    a = new_job();
    give_sets(a, 1);
    a.save_en = 2'b00;
    a.plan.snap_wpp = 1'b0;
    a.save_addr[SnapWpp] = a.save_addr[SnapWpp] + 40'd3;
    q.push_back(a);
    run_batch(q);

    // an error response on the dependent-slice set clears its flag but not the wavefront one
    a = new_job();
    give_sets(a, 3);
    a.kind = ExpRunErr;
    a.code = ErrAxiWrite;
    a.save_fail[SnapDep] = 1'b1;
    u_mem.add_region(a.save_addr[SnapDep] + 40'd256, a.save_addr[SnapDep] + 40'd271, 1'b0, 1'b1,
                     AxiRespSlvErr, 0, 1'b0);
    q = '{a};
    run_batch(q);
    u_mem.clear_regions();

    if (saved_reads < reads_before + 2) begin
      fail($sformatf("%0d saved-set reads", saved_reads));
    end
  endtask

  // start of a job restoring the set its writer takes, after the writer's end, at a fixed
  // memory latency of 100 cycles
  task automatic phase_saved_delay();
    job_t q[$];
    job_t a;
    job_t b;
    int saved_latency;
    saved_latency = u_mem.max_latency;
    u_mem.max_latency = 0;
    u_mem.add_region('0, '1, 1'b1, 1'b1, AxiRespOkay, 100, 1'b0);
    for (int k = 0; k < SnapKinds; k++) begin
      a = new_job();
      a.plan.run_cycles = 400;
      give_sets(a, 1 << k);
      a.plan.snap_cycle = 200;
      b = reader_of(a, slp_snap_e'(k));
      q = '{a, b};
      run_batch(q);
      if (k == SnapWpp) begin
        delay_wpp = int'(start_cycle[b.tag] - end_cycle[a.tag]);
      end else begin
        delay_dep = int'(start_cycle[b.tag] - end_cycle[a.tag]);
      end
    end
    u_mem.clear_regions();
    u_mem.max_latency = saved_latency;
  endtask

  // Decoder jobs that end with record beats still buffered in the engine. Record writes get
  // their B responses 3,000 cycles late, so the write stream is full when each job ends.
  task automatic phase_record_lag();
    job_t q [$];
    job_t j;
    if (Encoder) begin
      return;
    end
    u_mem.add_region(RecordArea, RecordArea + 40'hFF_FFFF, 1'b0, 1'b1, AxiRespOkay, 3000, 1'b0);
    for (int i = 0; i < 6; i++) begin
      j = new_job();
      j.plan.record_lag = 1'b1;
      j.plan.out_count = $urandom_range(24, 16);
      fit_record(j);
      q.push_back(j);
    end
    run_batch(q);
    if (u_eng.lag_peak == 0) begin
      fail("no job ended with record beats buffered in the engine");
    end
    u_mem.clear_regions();
  endtask

  // host abort of a running job, and with nothing running
  task automatic phase_abort();
    job_t h;
    job_t n;
    job_t q [$];
    h = new_job();
    h.plan.hang = 1'b1;
    h.kind = ExpRunErr;
    h.code = ErrHostAbort;
    h.pos_exact = 1'b1;
    n = new_job();
    submit(h);
    submit(n);
    wait_running(h.tag);

    // a table load while jobs are queued is rejected
    wr(RegIrqStatus, '1);
    wr(RegCtrl, 32'(1 << CtrlTableLoad) | 32'(1 << CtrlEnable));
    expect_reg(RegIrqStatus, 32'(1 << IrqTableError), 32'(1 << IrqTableError), "table load busy");
    expect_reg(RegStatus,
               32'(1 << StatusTablesValid) | 32'(1 << StatusRunning) | 32'(1 << StatusBusy),
               32'(1 << StatusTablesValid) | 32'(1 << StatusRunning) | 32'(1 << StatusBusy),
               "status while running");

    u_eng.drove[h.tag].err_pos = Encoder ? 32'(h.plan.out_count) : h.slice_len;
    wr(RegCtrl, 32'(1 << CtrlAbort) | 32'(1 << CtrlEnable));
    collect(2);

    // nothing to abort
    wr(RegCtrl, 32'(1 << CtrlAbort) | 32'(1 << CtrlEnable));
    q.push_back(new_job());
    run_batch(q);

    // an abort during a completion write does not touch that job
    n = new_job();
    u_mem.add_region(CmplBase + 40'(32 * cmpl_tail[3:0]), CmplBase + 40'(32 * cmpl_tail[3:0] + 31),
                     1'b0, 1'b1, AxiRespOkay, 300, 1'b0);
    submit(n);
    wait_cycles(20);
    while (u_eng.drove.exists(
        n.tag
    ) == 0 || u_eng.running_tag == n.tag) begin
      wait_cycles(4);
    end
    wr(RegCtrl, 32'(1 << CtrlAbort) | 32'(1 << CtrlEnable));
    collect(1);
    u_mem.clear_regions();
  endtask

  // AXI errors charged to the job of the transaction
  task automatic phase_bus_errors();
    job_t j;
    job_t h;
    logic [39:0] at;

    // input read error while the job runs
    j = new_job();
    if (Encoder) begin
      j.record_len = 32'(16 * 190);
      at = j.record_addr + 40'd2500;
    end else begin
      j.slice_len = 32'd3000;
      at = j.slice_addr + 40'd2500;
    end
    j.kind = ExpRunErr;
    j.code = ErrAxiRead;
    u_mem.add_region(at, at + 40'd15, 1'b1, 1'b0, AxiRespDecErr, 0, 1'b0);
    submit(j);
    collect(1);
    u_mem.clear_regions();

    // input read error of the prefetched job
    h = new_job();
    h.plan.hang = 1'b1;
    h.kind = ExpRunErr;
    h.code = ErrHostAbort;
    j = new_job();
    j.kind = ExpNotRun;
    j.code = ErrAxiRead;
    at = Encoder ? j.record_addr : j.slice_addr;
    u_mem.add_region(at, at, 1'b1, 1'b0, AxiRespSlvErr, 0, 1'b0);
    u_eng.stray_beats = 0;
    submit(h);
    submit(j);
    wait_running(h.tag);
    wait_cycles(600);
    wr(RegCtrl, 32'(1 << CtrlAbort) | 32'(1 << CtrlEnable));
    collect(2);
    u_mem.clear_regions();
    wait_cycles(50);
    if (u_eng.stray_beats != 0) begin
      fail("input of the failed prefetched job reached the engine");
    end

    // the job behind them reads exactly its own packet
    j = new_job();
    submit(j);
    collect(1);

    // descriptor read error
    j = new_job();
    j.kind = ExpNotRun;
    j.code = ErrAxiRead;
    j.skip_tag = 1'b1;
    at = DescBase + 40'(64 * desc_tail[3:0]);
    u_mem.add_region(at + 40'd16, at + 40'd31, 1'b1, 1'b0, AxiRespSlvErr, 0, 1'b0);
    submit(j);
    collect(1);
    u_mem.clear_regions();

    // initial state read error
    j = new_job();
    j.standard = 2'd1;
    j.init_type = 2'd2;
    j.qp = 6'd51;
    j.field_pic = 1'b0;
    j.kind = ExpNotRun;
    j.code = ErrAxiRead;
    at = TableBase + 40'(TableHeaderBytes) + 40'(block_of(j) * InitBlockBytes);
    u_mem.add_region(at + 40'd256, at + 40'd271, 1'b1, 1'b0, AxiRespSlvErr, 0, 1'b0);
    submit(j);
    collect(1);
    u_mem.clear_regions();

    // output write error
    j = new_job();
    if (Encoder) begin
      j.plan.out_count = 200;
      j.slice_len = 32'd300;
      at = j.slice_addr;
    end else begin
      j.plan.out_count = 10;
      j.record_len = 32'(16 * 40);
      at = j.record_addr;
    end
    j.kind = ExpRunErr;
    j.code = ErrAxiWrite;
    u_mem.add_region(at + 40'd48, at + 40'd63, 1'b0, 1'b1, AxiRespSlvErr, 0, 1'b0);
    submit(j);
    collect(1);
    u_mem.clear_regions();
  endtask

  // first error and its priority
  task automatic phase_unit_errors();
    job_t j;
    job_t h;
    longint unsigned abort_cycle;
    longint unsigned event_cycle;

    // two units in one cycle: the lower source index wins
    j = new_job();
    j.plan.unit_err = ErrLevelRange;
    j.plan.unit_err_src = ErrSrcHevc;
    j.plan.unit_err2 = ErrArithRange;
    j.plan.unit_err2_src = ErrSrcArith;
    j.plan.unit_err_cycle = 12;
    j.kind = ExpRunErr;
    j.code = ErrArithRange;
    j.pos_exact = 1'b1;
    submit(j);
    collect(1);

    // a unit error beats a host abort of the same cycle
    h = new_job();
    h.plan.hang = 1'b1;
    h.kind = ExpRunErr;
    h.code = ErrEgkPrefix;
    h.pos_exact = 1'b1;
    submit(h);
    wait_running(h.tag);
    u_eng.drove[h.tag].err_pos = Encoder ? 32'(h.plan.out_count) : h.slice_len;
    abort_cycle = 0;
    event_cycle = 0;
    align_abort = 1'b1;
    fork
      begin
        @(posedge clk iff (job_err.valid && (job_err.code == ErrHostAbort)));
        abort_cycle = cycle_count;
      end
      begin
        @(posedge clk iff extra_ev.valid);
        event_cycle = cycle_count;
      end
      wr(RegCtrl, 32'(1 << CtrlAbort) | 32'(1 << CtrlEnable));
    join
    align_abort = 1'b0;
    if (abort_cycle != event_cycle) begin
      fail($sformatf("abort and unit error not aligned (%0d, %0d)", abort_cycle, event_cycle));
    end
    collect(1);

    // a host abort retires a head job that the parser never begins, and the next job runs
    j = new_job();
    j.kind = ExpNotRun;
    j.code = ErrHostAbort;
    u_eng.begins_enabled = 1'b0;
    submit(j);
    while (!head_valid) begin
      @(posedge clk);
    end
    wait_cycles(40);
    wr(RegCtrl, 32'(1 << CtrlAbort) | 32'(1 << CtrlEnable));
    collect(1);
    u_eng.begins_enabled = 1'b1;
    if (u_eng.drove.exists(j.tag)) begin
      fail("the aborted head job started");
    end
    j = new_job();
    submit(j);
    collect(1);
  endtask

  // watchdog budget, and waits that do not count
  task automatic phase_watchdog();
    job_t j;
    int unsigned budget;
    wr(RegWdogBase, 32'd400);
    wr(RegWdogPerByte, 32'd3);
    wr(RegWdogPerBlock, 32'd20);
    j = new_job();
    j.plan.hang = 1'b1;
    if (Encoder) begin
      j.plan.out_count = 40;
      j.slice_len = 32'd100;
    end else begin
      j.slice_len = 32'd100;
      j.plan.out_count = 3;
    end
    fit_record(j);
    j.kind = ExpRunErr;
    j.code = ErrWatchdog;
    submit(j);
    collect(1);
    budget = 400 + 3 * j.slice_len + 20 * u_eng.drove[j.tag].stats.blocks;
    if ((u_eng.drove[j.tag].cycles < budget) || (u_eng.drove[j.tag].cycles > budget + 400)) begin
      fail($sformatf(
           "watchdog fired after %0d cycles for a budget of %0d", u_eng.drove[j.tag].cycles, budget
           ));
    end

    // a job that waits on memory or the port is not charged for it
    j = new_job();
    j.plan.wait_always = 1'b1;
    j.plan.run_cycles = 3000;
    j.slice_len = 32'd100;
    j.plan.out_count = Encoder ? 20 : 2;
    fit_record(j);
    submit(j);
    collect(1);
    wr(RegWdogBase, WdogBaseReset);
    wr(RegWdogPerByte, WdogPerByteReset);
    wr(RegWdogPerBlock, WdogPerBlockReset);
  endtask

  // a full completion ring stops further jobs until the host reads
  task automatic phase_cmpl_full();
    logic [31:0] head;
    int unsigned started;
    job_t j;
    auto_collect = 1'b0;
    for (int i = 0; i < 18; i++) begin
      j = new_job();
      j.plan.run_cycles = 20;
      submit(j);
    end
    auto_collect = 1'b1;
    poll(RegCmplHead, 32'h1F, 32'(5'(cmpl_tail + 5'd16)), "completion ring full");
    wait_cycles(300);
    started = u_eng.started_tags.size();
    wait_cycles(2000);
    rd(RegCmplHead, head);
    if (5'(head) != 5'(cmpl_tail + 5'd16)) begin
      fail("completion head moved past a full ring");
    end
    if (u_eng.started_tags.size() != started) begin
      fail("a job started while the completion ring was full");
    end
    collect(18);
  endtask

  // an error response on a completion write holds the engine until cleared
  task automatic phase_cmpl_error();
    logic [39:0] at;
    job_t a;
    job_t b;
    int unsigned started;
    logic [31:0] head;
    at = CmplBase + 40'(32 * cmpl_tail[3:0]);
    u_mem.add_region(at, at + 40'd31, 1'b0, 1'b1, AxiRespSlvErr, 0, 1'b0);
    wr(RegIrqStatus, '1);
    a = new_job();
    b = new_job();
    submit(a);
    poll(RegStatus, 32'(1 << StatusCmplErr), 32'(1 << StatusCmplErr), "completion error");
    expect_reg(RegStatus, 32'hF00, 32'(desc_tail[3:0] - 4'd1) << StatusCmplErrSlotLsb,
               "completion error slot");
    expect_reg(RegIrqStatus, 32'(1 << IrqCmplErr), 32'(1 << IrqCmplErr), "completion error irq");
    rd(RegCmplHead, head);
    if (5'(head) != cmpl_tail) begin
      fail("completion head moved after an error response");
    end
    submit(b);
    wait_cycles(1500);
    started = u_eng.started_tags.size();
    if (u_eng.drove.exists(b.tag)) begin
      fail("a job started while a completion error was pending");
    end
    u_mem.clear_regions();
    wr(RegCtrl, 32'(1 << CtrlCmplErrClear) | 32'(1 << CtrlEnable));
    expect_reg(RegStatus, 32'(1 << StatusCmplErr), '0, "completion error cleared");
    collect(2);
    if (u_eng.started_tags.size() != started + 1) begin
      fail("held job did not start after the clear");
    end
  endtask

  // W1C in the cycle the engine sets the same bit
  always @(posedge clk) begin
    if (race_check && eng_rst_n && u_dut.u_regs.irq_set_i[IrqJobDone] && psel && penable &&
        pready && pwrite && (paddr == RegIrqStatus) && pwdata[IrqJobDone]) begin
      race_seen++;
      @(posedge clk);
      if (!u_dut.u_regs.irq_status_q[IrqJobDone]) begin
        fail("JOB_DONE lost to a W1C of the same cycle");
      end
    end
  end

  task automatic phase_w1c_race();
    job_t j;
    race_check = 1'b1;
    for (int i = 0; (i < 60) && (race_seen == 0); i++) begin
      j = new_job();
      j.plan.run_cycles = 10;
      j.plan.out_count = 1;
      fit_record(j);
      submit(j);
      repeat (120) begin
        wr(RegIrqStatus, 32'(1 << IrqJobDone));
      end
      collect(1);
    end
    race_check = 1'b0;
    if (race_seen == 0) begin
      fail("no W1C race was produced");
    end
  endtask

  // soft reset with jobs in flight
  task automatic phase_soft_reset(input bit bus_hang);
    job_t j;
    for (int i = 0; i < 4; i++) begin
      j = new_job();
      j.plan.run_cycles = 400;
      j.plan.out_count = Encoder ? 250 : 10;
      fit_record(j);
      submit(j);
    end
    while (u_eng.running_tag < 0) begin
      @(posedge clk);
    end
    wait_cycles($urandom_range(150, 20));
    fork
      wr(RegCtrl, 32'(1 << CtrlSoftReset) | 32'(1 << CtrlEnable));
      begin
        @(posedge clk iff (eng_rst_n === 1'b0));
      end
    join
    read_through_reset();
    order_q.delete();
    expect_reg(RegIrqStatus, '1, 32'(1 << IrqSoftResetDone), "soft reset done");
    wr(RegIrqStatus, '1);
    check_reset_values(bus_hang);
    program_bases();
    wr(RegCtrl, 32'(1 << CtrlEnable));
    load_tables();
    phase_random(6);
  endtask

  // a slow slave times out its job and sets BUS_HANG for good
  task automatic phase_timeout();
    job_t j;
    logic [39:0] at;
    wr(RegBusTimeout, 32'd150);
    wr(RegIrqStatus, '1);
    j = new_job();
    j.kind = ExpAnyErr;
    j.code = ErrBusTimeout;
    at = Encoder ? j.record_addr : j.slice_addr;
    u_mem.add_region(at, at + 40'd15, 1'b1, 1'b0, AxiRespOkay, 400, 1'b0);
    submit(j);
    collect(1);
    u_mem.clear_regions();
    expect_reg(RegStatus, 32'(1 << StatusBusHang), 32'(1 << StatusBusHang), "bus hang status");
    expect_reg(RegIrqStatus, 32'(1 << IrqBusHang), 32'(1 << IrqBusHang), "bus hang irq");
    phase_soft_reset(1'b1);
  endtask

  // pin reset with the memory reset with it, and an access through the release
  task automatic pin_reset();
    u_mem.clear_regions();
    @(posedge clk);
    rst_n <= 1'b0;
    wait_cycles(5);
    fork
      begin
        @(posedge clk);
        rst_n <= 1'b1;
      end
      read_through_reset();
    join
    order_q.delete();
    check_reset_values(1'b0);
    expect_reg(RegIrqStatus, '1, '0, "no interrupt after the pin reset");
    program_bases();
    wr(RegCtrl, 32'(1 << CtrlEnable));
    load_tables();
  endtask

  // a drain that never ends: only the pin reset recovers
  task automatic expect_drain_hang();
    wait_cycles(1000);
    expect_reg(RegStatus, 32'(1 << StatusSoftReset) | 32'(1 << StatusBusHang),
               32'(1 << StatusSoftReset) | 32'(1 << StatusBusHang), "drain timed out");
    expect_reg(RegIrqStatus, 32'(1 << IrqBusHang), 32'(1 << IrqBusHang), "drain timeout irq");
    expect_reg(RegCtrl, 32'(1 << CtrlSoftReset), 32'(1 << CtrlSoftReset), "soft reset in progress");
    if (!drain) begin
      fail("drain released after a timeout");
    end
  endtask

  task automatic phase_hang();
    job_t j;
    logic [39:0] at;

    // a slave that never answers
    wr(RegBusTimeout, 32'd200);
    wr(RegIrqStatus, '1);
    j  = new_job();
    at = Encoder ? j.record_addr : j.slice_addr;
    u_mem.add_region(at, at + 40'd15, 1'b1, 1'b0, AxiRespOkay, 0, 1'b1);
    submit(j);
    poll(RegIrqStatus, 32'(1 << IrqBusHang), 32'(1 << IrqBusHang), "bus hang");
    wr(RegIrqStatus, '1);
    wr(RegCtrl, 32'(1 << CtrlSoftReset) | 32'(1 << CtrlEnable));
    expect_drain_hang();
    pin_reset();
    phase_random(6);

    // the port never goes idle, so the drain times out with the bus idle and BUS_HANG clear
    expect_reg(RegStatus, 32'(1 << StatusBusHang), '0, "bus hang cleared by the pin reset");
    wr(RegBusTimeout, 32'd200);
    wr(RegIrqStatus, '1);
    u_eng.port_stuck = 1'b1;
    wr(RegCtrl, 32'(1 << CtrlSoftReset) | 32'(1 << CtrlEnable));
    expect_drain_hang();
    u_eng.port_stuck = 1'b0;
    pin_reset();
    phase_random(4);
  endtask

  initial begin
    int unsigned offset;
    done_o = 1'b0;
    offset = 0;
    void'($value$plusargs("seed=%d", offset));
    void'($urandom(Seed + offset));
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    read_through_reset();

    phase_registers();
    phase_no_tables();
    phase_tables();
    phase_desc_faults();
    phase_saved();
    phase_saved_delay();
    phase_record_lag();
    phase_random(40);
    phase_abort();
    phase_bus_errors();
    phase_unit_errors();
    phase_watchdog();
    phase_cmpl_full();
    phase_cmpl_error();
    phase_w1c_race();
    phase_random(30);
    phase_soft_reset(1'b0);
    phase_timeout();
    phase_hang();

    $display("tb_job_env(%s): %0d completion records checked, %0d errors", Encoder ? "enc" : "dec",
             checked, errors_o);
    $display("tb_job_env(%s): next job start %0d cycles after a job end at the earliest",
             Encoder ? "enc" : "dec", min_gap);
    $display("tb_job_env(%s): %0d saved-set reads (%0d during a job), %0d copies, %0d waits",
             Encoder ? "enc" : "dec", saved_reads, saved_reads_in_job, u_eng.copies,
             u_eng.copy_waits);
    $display(
        "tb_job_env(%s): saved-set job start after its writer's end at latency 100: %0d cycles (wavefront set in mid-job), %0d cycles (dependent-slice set at the end)",
        Encoder ? "enc" : "dec", delay_wpp, delay_dep);
    done_o = 1'b1;
  end

endmodule
