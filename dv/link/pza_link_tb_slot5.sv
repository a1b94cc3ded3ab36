// Link testbench, slot 5

module pza_link_tb_slot5;
  pza_link_tb #(.SLOT(5)) u_tb ();
endmodule
