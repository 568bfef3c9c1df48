// The overrun test holds an internal handshake of the block, which a netlist does not have.
module ykp_tb_overrun;

  task automatic test_overrun();
    $error("gate level: the overrun test needs the RTL");
  endtask

endmodule
