// behavioral macro for the proof: exact for the watched word only, any value elsewhere
module fakeram7_256x32 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);

  logic [31:0] watch_data_q;
  logic exact_q;

  // The watched word and the free read data come from the harness by hierarchical name,
  // because the wrapper fixes the macro's ports. Read data is defined only in the cycle
  // after a read, as on the macro.
  always_ff @(posedge clk) begin
    if (ce_in && we_in && addr_in == nbr_props.watch_word_i) begin
      watch_data_q <= wd_in;
    end
    exact_q <= ce_in && !we_in && addr_in == nbr_props.watch_word_i;
  end

  assign rd_out = exact_q ? watch_data_q : nbr_props.ram_noise_i;

endmodule
