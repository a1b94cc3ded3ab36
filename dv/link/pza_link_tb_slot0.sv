// Link testbench, slot 0

module pza_link_tb_slot0;
  pza_link_tb #(.SLOT(0)) u_tb ();
endmodule
