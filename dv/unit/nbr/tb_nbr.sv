module tb_nbr;
  import slp_pkg::*;

  typedef struct {
    bit is_start;
    bit is_end;
    slp_nbr_req_t req;
  } step_t;

  typedef struct {
    bit known;
    logic [NbrFlagsW-1:0] flags;
  } expect_t;

  logic clk;
  logic rst_n;
  logic job_start;
  logic job_end;
  slp_nbr_req_t req;
  logic req_ready;
  logic rsp_valid;
  logic [NbrFlagsW-1:0] rsp;
  logic idle;

  slp_nbr dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .job_start_i(job_start),
      .job_end_i  (job_end),
      .req_i      (req),
      .req_ready_o(req_ready),
      .rsp_valid_o(rsp_valid),
      .rsp_o      (rsp),
      .idle_o     (idle)
  );

  int errors;
  int seed;
  longint cycle;
  step_t steps[$];
  bit known[NbrCols];
  logic [NbrFlagsW-1:0] model[NbrCols];
  expect_t pending[$];
  int reads;
  int checked_reads;
  int ram_reads;
  int ram_writes;
  int jobs;

  task automatic fail(string text);
    errors++;
    $display("%0d: ERROR %s", cycle, text);
    if (errors > 20) begin
      $display("FAIL tb_nbr");
      $finish;
    end
  endtask

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // scripts

  function automatic step_t rd(int col);
    step_t s;
    s.is_start = 0;
    s.is_end = 0;
    s.req = '0;
    s.req.rd = 1'b1;
    s.req.col = 9'(col);
    return s;
  endfunction

  function automatic step_t wr(int col);
    step_t s;
    s.is_start = 0;
    s.is_end = 0;
    s.req = '0;
    s.req.wr = 1'b1;
    s.req.col = 9'(col);
    s.req.flags = NbrFlagsW'($urandom);
    return s;
  endfunction

  function automatic step_t boundary(bit start);
    step_t s;
    s.is_start = start;
    s.is_end = !start;
    s.req = '0;
    return s;
  endfunction

  // a slice as the walk sees it: per macroblock, write the previous one and read the one above
  task automatic walk_slice(int width, int first_mb, int mbs);
    int prev;
    steps.push_back(boundary(1));
    prev = -1;
    for (int mb = first_mb; mb < first_mb + mbs; mb++) begin
      if (prev >= 0) steps.push_back(wr(prev % width));
      if (mb - width >= first_mb) steps.push_back(rd(mb % width));
      prev = mb;
    end
    steps.push_back(boundary(0));
  endtask

  // any order of reads and writes
  task automatic random_job(int count);
    steps.push_back(boundary(1));
    for (int i = 0; i < count; i++) begin
      int col;
      col = ($urandom_range(0, 3) == 0) ? $urandom_range(0, NbrCols - 1) : $urandom_range(0, 7);
      if ($urandom_range(0, 1) != 0) steps.push_back(rd(col));
      else steps.push_back(wr(col));
    end
    steps.push_back(boundary(0));
  endtask

  // driver

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req <= '0;
      job_start <= 1'b0;
      job_end <= 1'b0;
    end else begin
      logic busy;
      busy = req.rd || req.wr;
      job_start <= 1'b0;
      job_end   <= 1'b0;
      if (busy && req_ready) begin
        void'(steps.pop_front());
        busy = 1'b0;
        req <= '0;
      end
      if (!busy && steps.size() != 0 && $urandom_range(0, 2) != 0) begin
        if (steps[0].is_start || steps[0].is_end) begin
          // boundaries come only once the walk side is quiet
          if (pending.size() == 0) begin
            job_start <= steps[0].is_start;
            job_end   <= steps[0].is_end;
            void'(steps.pop_front());
          end
        end else begin
          req <= steps[0].req;
        end
      end
    end
  end

  // checker

  always @(posedge clk) begin
    if (rst_n) begin
      expect_t exp;
      if (job_start) jobs++;
      if (rsp_valid) begin
        if (pending.size() == 0) begin
          fail("response without a read");
        end else begin
          exp = pending.pop_front();
          if (exp.known && rsp !== exp.flags) begin
            fail($sformatf("read flags %h, expected %h", rsp, exp.flags));
          end
          if (exp.known) checked_reads++;
        end
      end else if (pending.size() != 0) begin
        fail("read response missing one cycle after the read");
        void'(pending.pop_front());
      end
      if ((req.rd || req.wr) && req_ready) begin
        if (req.rd) begin
          exp.known = known[req.col];
          exp.flags = model[req.col];
          pending.push_back(exp);
          reads++;
        end
        if (req.wr) begin
          known[req.col] = 1'b1;
          model[req.col] = req.flags;
        end
      end
    end
  end

  // memory port: never a stale half and never a read of the held dirty word
  always @(posedge clk) begin
    if (rst_n && dut.ram_req) begin
      if (dut.ram_we) begin
        ram_writes++;
        for (int h = 0; h < 2; h++) begin
          int col;
          logic [NbrFlagsW-1:0] value;
          col   = 2 * int'(dut.ram_addr) + h;
          value = dut.ram_wdata[16*h+:NbrFlagsW];
          if (known[col] && value !== model[col]) begin
            fail($sformatf(
                 "word %0d written with column %0d = %h, last written %h",
                 dut.ram_addr,
                 col,
                 value,
                 model[col]
                 ));
          end
        end
      end else begin
        ram_reads++;
        if (dut.held_q && dut.dirty_q && dut.ram_addr == dut.word_idx_q) begin
          fail("read of a word with a pending write");
        end
      end
    end
  end

  // main

  initial begin
    int widths  [5] = '{1, 2, 3, 45, 512};
    int timeout;
    errors = 0;
    cycle  = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_nbr seed %0d", seed);
    foreach (known[i]) known[i] = 1'b0;
    rst_n = 1'b0;

    // pictures 1, 2, 3, 45 and 512 macroblocks wide, slices from a row start and from mid-row
    foreach (widths[w]) begin
      walk_slice(widths[w], 0, widths[w] * 4 + 1);
      walk_slice(widths[w], widths[w] * 4 + 1, widths[w] * 3 + $urandom_range(0, widths[w]));
      walk_slice(widths[w], $urandom_range(0, widths[w] - 1), widths[w] * 2 + 3);
    end
    for (int j = 0; j < 40; j++) begin
      int width;
      width = $urandom_range(1, 64);
      walk_slice(width, $urandom_range(0, 3 * width), $urandom_range(1, 5 * width));
      random_job($urandom_range(1, 60));
    end

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    timeout = 0;
    while ((steps.size() != 0 || pending.size() != 0) && timeout < 200000) begin
      @(posedge clk);
      timeout++;
    end
    if (timeout >= 200000) fail("timeout");
    repeat (4) @(posedge clk);
    if (!idle) fail("not idle at the end");

    // reset in mid job: the held word is lost, so nothing is known afterwards
    walk_slice(7, 3, 30);
    repeat (40) @(posedge clk);
    rst_n <= 1'b0;
    steps.delete();
    @(posedge clk);
    pending.delete();
    foreach (known[i]) known[i] = 1'b0;
    walk_slice(5, 0, 25);
    steps.insert(1, wr(9));
    steps.insert(2, rd(9));
    rst_n <= 1'b1;
    timeout = 0;
    while ((steps.size() != 0 || pending.size() != 0) && timeout < 20000) begin
      @(posedge clk);
      timeout++;
    end
    if (timeout >= 20000) fail("timeout after reset");

    $display("jobs %0d, reads %0d (%0d checked), memory reads %0d, memory writes %0d", jobs, reads,
             checked_reads, ram_reads, ram_writes);
    if (checked_reads < 1000) fail("too few checked reads");
    if (errors == 0) $display("PASS tb_nbr");
    else $display("FAIL tb_nbr");
    $finish;
  end

endmodule
