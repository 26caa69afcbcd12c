module tb_arith;

  logic clk;
  logic rst_n;
  logic dec_done;
  logic enc_done;
  int   dec_errors;
  int   enc_errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
  end

  tb_arith_dec u_dec (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (dec_done),
      .errors_o(dec_errors)
  );

  tb_arith_enc u_enc (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (enc_done),
      .errors_o(enc_errors)
  );

  initial begin
    wait (dec_done && enc_done);
    repeat (2) @(posedge clk);
    if (dec_errors != 0 || enc_errors != 0) begin
      $display("tb_arith: FAIL, %0d decoder and %0d encoder errors", dec_errors, enc_errors);
      $fatal(1, "tb_arith failed");
    end
    $display("tb_arith: PASS");
    $finish;
  end

  initial begin
    #50ms;
    $display("tb_arith: FAIL, timeout");
    $fatal(1, "tb_arith timeout");
  end

endmodule
