module dec_req_reset_wrap
  import slp_pkg::*;
  import slp_hevc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic halt_i,
    input slp_resid_t resid_i,
    input logic resid_valid_i,
    output logic resid_ready_o,
    output slp_bin_req_t bin_req_o,
    output logic bin_req_valid_o,
    input logic bin_req_ready_i,
    input slp_bin_res_t bin_res_i,
    input logic bin_res_valid_i,
    output slp_hevc_desc_t head_o,
    output logic take_o,
    input slp_hevc_decoded_t decoded_i,
    input logic [5:0] rec_used_i,
    output logic [1:0] busy_blk_o,
    output logic bad_req_o,
    output logic idle_o
);

  // an initial value, so the first cycle is in reset and both copies start from it
  logic started_q = 1'b0;
  logic start_rst_n;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign start_rst_n = rst_ni && started_q;

  slp_hevc_dec_req u_req (
      .clk_i          (clk_i),
      .rst_ni         (start_rst_n),
      .flush_i        (flush_i),
      .halt_i         (halt_i),
      .resid_i        (resid_i),
      .resid_valid_i  (resid_valid_i),
      .resid_ready_o  (resid_ready_o),
      .bin_req_o      (bin_req_o),
      .bin_req_valid_o(bin_req_valid_o),
      .bin_req_ready_i(bin_req_ready_i),
      .bin_res_i      (bin_res_i),
      .bin_res_valid_i(bin_res_valid_i),
      .head_o         (head_o),
      .take_o         (take_o),
      .decoded_i      (decoded_i),
      .rec_used_i     (rec_used_i),
      .busy_blk_o     (busy_blk_o),
      .bad_req_o      (bad_req_o),
      .idle_o         (idle_o)
  );

endmodule
