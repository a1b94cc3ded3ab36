// INTx aggregation checker

module pza_egress_intx_checker
  import pza_pkg::*;
  import pza_egress_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear_all,
    input logic book_valid,
    input intx_op_e book_op,
    input logic [1:0] book_pin,
    input logic [INTX_WIRES-1:0] send_wires,
    input logic [NUM_PORTS-1:0][INTX_WIRES-1:0] source_q
);

  // Send only for a booking, and only on the booked pin unless clearing
  a_send_booked :
  assert property (@(posedge clk) disable iff (!rst_n) send_wires != '0 |-> book_valid);

  a_send_pin :
  assert property (@(posedge clk) disable iff (!rst_n)
      book_valid && book_op != INTX_CLEAR && send_wires != '0 |->
      send_wires == INTX_WIRES'(1) << book_pin);

  // An upstream reset leaves no source set
  a_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) clear_all |=> source_q == '0);

endmodule

bind pza_egress_intx pza_egress_intx_checker u_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .clear_all (clear_all),
    .book_valid(book_valid),
    .book_op   (book_op),
    .book_pin  (book_pin),
    .send_wires(send_wires),
    .source_q  (source_q)
);
