// Single-port RAM checker

module pza_ram_1p_checker (
    input logic clk,
    input logic read_enable,
    input logic write_enable
);

  // Allow one access a cycle on the single port. The first edge is skipped,
  // because the RAM has no reset and the flops driving it take their reset
  // values only at that edge.
  a_read_or_write :
  assert property (@(posedge clk) 1'b1 |=> !(read_enable && write_enable));

endmodule

bind pza_ram_1p pza_ram_1p_checker u_ram_1p_checker (
    .clk         (clk),
    .read_enable (read_enable),
    .write_enable(write_enable)
);
