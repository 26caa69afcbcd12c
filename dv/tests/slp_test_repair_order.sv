module slp_test_repair_order;

  import slp_pkg::*;
  import slp_model_pkg::*;
  import slp_tb_pkg::*;

  task automatic run(input string name, output bit found);
    found = 1;
    case (name)
      default: found = 0;
    endcase
  endtask

endmodule
