module tb_bits;

  logic clk;
  logic dec_done;
  int   dec_errors;
  logic enc_done;
  int   enc_errors;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  bits_dec_test #(
      .Seed(32'hB175_0001),
      .Jobs(600)
  ) u_dec (
      .clk   (clk),
      .done  (dec_done),
      .errors(dec_errors)
  );

  bits_enc_test #(
      .Seed(32'hB175_0002),
      .Jobs(600)
  ) u_enc (
      .clk   (clk),
      .done  (enc_done),
      .errors(enc_errors)
  );

  initial begin
    wait (dec_done === 1'b1 && enc_done === 1'b1);
    if (dec_errors == 0 && enc_errors == 0) begin
      $display("PASS tb_bits");
    end else begin
      $display("FAIL tb_bits: %0d decoder errors, %0d encoder errors", dec_errors, enc_errors);
      $error("tb_bits failed");
    end
    $finish;
  end

  initial begin
    #50_000_000;
    $display("FAIL tb_bits: timeout");
    $error("tb_bits timeout");
    $finish;
  end

endmodule
