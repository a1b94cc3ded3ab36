// INTx aggregation checker

module pza_egress_intx_checker
  import pza_pkg::*;
  import pza_egress_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear_all,
    input logic decide_valid,
    input intx_op_e decide_op,
    input logic [1:0] decide_pin,
    input logic [INTX_WIRES-1:0] send_wires,
    input logic [NUM_PORTS-1:0][INTX_WIRES-1:0] source_q
);

  logic [INTX_WIRES-1:0] wire_or;

  always_comb begin
    wire_or = '0;
    for (int source = 0; source < NUM_PORTS; source++) wire_or |= source_q[source];
  end

  // Send only for a decision, and only on the message's pin unless clearing
  a_send_decided :
  assert property (@(posedge clk) disable iff (!rst_n) send_wires != '0 |-> decide_valid);

  a_send_pin :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide_valid && decide_op != INTX_CLEAR && send_wires != '0 |->
      send_wires == INTX_WIRES'(1) << decide_pin);

  // A wire changes only in the direction of the message
  a_send_changes :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_wires != '0 |-> (decide_op == INTX_ASSERT ? (send_wires & wire_or) == '0 :
      (send_wires & ~wire_or) == '0));

  // An upstream reset leaves no source set
  a_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) clear_all |=> source_q == '0);

endmodule

bind pza_egress_intx pza_egress_intx_checker u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear_all   (clear_all),
    .decide_valid(decide_valid),
    .decide_op   (decide_op),
    .decide_pin  (decide_pin),
    .send_wires  (send_wires),
    .source_q    (source_q)
);
