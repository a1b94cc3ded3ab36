// Link testbench, slot 3

module pza_link_tb_slot3;
  pza_link_tb #(.SLOT(3)) u_tb ();
endmodule
