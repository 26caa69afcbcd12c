module tb_job;

  logic dec_done;
  logic enc_done;
  int unsigned dec_errors;
  int unsigned enc_errors;

  tb_job_env #(
      .Encoder(1'b0),
      .Seed   (11)
  ) u_dec (
      .done_o  (dec_done),
      .errors_o(dec_errors)
  );

  tb_job_env #(
      .Encoder(1'b1),
      .Seed   (23)
  ) u_enc (
      .done_o  (enc_done),
      .errors_o(enc_errors)
  );

  initial begin
    fork
      wait (dec_done && enc_done);
      begin
        #20_000_000;
        $display("tb_job: timeout");
      end
    join_any
    if (dec_done && enc_done && (dec_errors == 0) && (enc_errors == 0)) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL");
      $fatal(1, "tb_job: %0d decoder and %0d encoder errors", dec_errors, enc_errors);
    end
  end

endmodule
