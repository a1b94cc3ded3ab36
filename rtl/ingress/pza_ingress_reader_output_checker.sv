// Receive buffer reader output checker

module pza_ingress_reader_output_checker
  import pza_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input logic  ur_push,
    input logic  ur_room,
    input logic  ingress_queue_ur_valid,
    input desc_t ingress_queue_ur_desc,
    input logic  queue_ingress_ur_ready
);

  // A discarded request always finds room
  a_ur_room :
  assert property (@(posedge clk) disable iff (!rst_n) ur_push |-> ur_room);

  // UR hand-over holds until taken
  a_ur_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_queue_ur_valid && !queue_ingress_ur_ready |=> ingress_queue_ur_valid && $stable(
      ingress_queue_ur_desc
  ));

  a_ur_non_posted :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_queue_ur_valid |-> ingress_queue_ur_desc.tlp_class == CLASS_NP);

endmodule

bind pza_ingress_reader_output pza_ingress_reader_output_checker u_output_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .ur_push               (ur_push),
    .ur_room               (ur_room),
    .ingress_queue_ur_valid(ingress_queue_ur_valid),
    .ingress_queue_ur_desc (ingress_queue_ur_desc),
    .queue_ingress_ur_ready(queue_ingress_ur_ready)
);
