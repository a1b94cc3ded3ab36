// Header record queue checker

module pza_ingress_record_fifo_checker #(
    parameter int unsigned DEPTH   = 64,
    parameter int unsigned COUNT_W = 7
) (
    input logic clk,
    input logic rst_n,
    input logic push_valid,
    input logic push_ready,
    input logic pop_valid,
    input logic pop_ready,
    input logic [COUNT_W-1:0] stored_count,
    input logic [1:0] buffer_count,
    input logic direct,
    input logic read_issue_q1
);

  // Never push when full
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> push_ready);

  a_stored_bound :
  assert property (@(posedge clk) disable iff (!rst_n) stored_count <= COUNT_W'(DEPTH));

  a_buffer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_count <= 2'd2);

  // The buffer takes one entry a cycle
  a_one_fill :
  assert property (@(posedge clk) disable iff (!rst_n) !(direct && read_issue_q1));

  // Offered entries stay offered until taken
  a_pop_held :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid && !pop_ready |=> pop_valid);

endmodule

bind pza_ingress_record_fifo pza_ingress_record_fifo_checker #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_record_fifo_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .push_valid   (push_valid),
    .push_ready   (push_ready),
    .pop_valid    (pop_valid),
    .pop_ready    (pop_ready),
    .stored_count (stored_count_q),
    .buffer_count (buffer_count_q),
    .direct       (direct),
    .read_issue_q1(read_issue_q1)
);
