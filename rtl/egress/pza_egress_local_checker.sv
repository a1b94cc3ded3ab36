// Local TLP queue checker

module pza_egress_local_checker
  import pza_pkg::*;
  import pza_egress_pkg::*;
#(
    parameter int unsigned POINTER_W = 3
) (
    input logic clk,
    input logic rst_n,
    input logic [POINTER_W-1:0] write_q,
    input logic [POINTER_W-1:0] request_q,
    input logic [POINTER_W-1:0] read_q,
    input logic push,
    input logic space,
    input logic request_valid,
    input logic local_accept,
    input logic head_valid,
    input logic head_pop
);

  logic [POINTER_W-1:0] stored;
  logic [POINTER_W-1:0] unbooked;

  assign stored   = write_q - read_q;
  assign unbooked = write_q - request_q;

  // Keep read, request and write pointers in order
  a_stored_bound :
  assert property (@(posedge clk) disable iff (!rst_n) stored <= POINTER_W'(LOCAL_DEPTH));

  a_pointers_ordered :
  assert property (@(posedge clk) disable iff (!rst_n) unbooked <= stored);

  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> space);

  // Accept only what is requested, send only what is booked
  a_accept_requested :
  assert property (@(posedge clk) disable iff (!rst_n) local_accept |-> $past(request_valid));

  a_accept_stored :
  assert property (@(posedge clk) disable iff (!rst_n) local_accept |-> unbooked != '0);

  a_pop_booked :
  assert property (@(posedge clk) disable iff (!rst_n) head_pop |-> head_valid);

endmodule

bind pza_egress_local pza_egress_local_checker #(
    .POINTER_W(PointerW)
) u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .write_q      (write_q),
    .request_q    (request_q),
    .read_q       (read_q),
    .push         (push),
    .space        (space),
    .request_valid(request_valid),
    .local_accept (local_accept),
    .head_valid   (head_valid),
    .head_pop     (head_pop)
);
