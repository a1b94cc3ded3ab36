// Link testbench, slot 1

module pza_link_tb_slot1;
  pza_link_tb #(.SLOT(1)) u_tb ();
endmodule
