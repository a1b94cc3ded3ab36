// Free list checker

module pza_ingress_free_list_checker #(
    parameter int unsigned CAPACITY = 320,
    parameter int unsigned COUNT_W  = 9
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0] head_valid,
    input logic [1:0] pop,
    input logic push_valid,
    input logic [COUNT_W-1:0] handed_out,
    input logic [2:0] buffer_count
);

  // Take only offered entries, in order
  a_pop_offered :
  assert property (@(posedge clk) disable iff (!rst_n) (pop & ~head_valid) == '0);

  a_pop_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) pop[1] |-> pop[0]);

  // Never return more than was handed out
  a_no_double_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid |-> handed_out + COUNT_W'(pop[0]) + COUNT_W'(pop[1]) != '0);

  a_handed_out_bound :
  assert property (@(posedge clk) disable iff (!rst_n) handed_out <= COUNT_W'(CAPACITY));

  a_buffer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_count <= 3'd4);

  // Registered head valids follow the count
  a_head_valid_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid == {buffer_count > 3'd1, buffer_count != '0});

endmodule

bind pza_ingress_free_list pza_ingress_free_list_checker #(
    .CAPACITY(CAPACITY),
    .COUNT_W (COUNT_W)
) u_free_list_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .head_valid  (head_valid),
    .pop         (pop),
    .push_valid  (push_valid),
    .handed_out  (handed_out_q),
    .buffer_count(buffer_count_q)
);
