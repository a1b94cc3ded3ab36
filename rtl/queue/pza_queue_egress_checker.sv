// Egress ordering checker

module pza_queue_egress_checker
  import pza_pkg::*;
  import pza_queue_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input stamp_t posted_enqueue_q,
    input stamp_t posted_leave_q,
    input logic posted_enqueue,
    input logic broadcast_enqueue,
    input logic posted_leave,
    input logic accept,
    input logic shown_prev_valid_q,
    input source_e shown_prev_source_q,
    input source_pick_t shown_prev_pick_q,
    input logic current_valid_q,
    input tlp_class_e current_class_q,
    input logic [NUM_CLASSES-1:0] class_ready
);

  stamp_t outstanding;

  assign outstanding = posted_enqueue_q - posted_leave_q;

  // Posted departures never outrun arrivals
  a_outstanding_sane :
  assert property (@(posedge clk) disable iff (!rst_n) !outstanding[STAMP_W-1]);

  a_leave_has_posted :
  assert property (@(posedge clk) disable iff (!rst_n) posted_leave |-> outstanding != '0);

  a_one_arrival :
  assert property (@(posedge clk) disable iff (!rst_n) !(posted_enqueue && broadcast_enqueue));

  // An accept refers to a request shown in the cycle before
  a_accept_shown :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> shown_prev_valid_q);

  // The one-hot copy of the shown source matches the encoded one
  a_pick_matches_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      shown_prev_pick_q == source_pick_t'(1) << shown_prev_source_q);

  // A posted departure is the posted head or a broadcast copy
  a_posted_accept_leaves :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && (shown_prev_source_q == SOURCE_POSTED || shown_prev_source_q == SOURCE_BROADCAST)
      |-> posted_leave);

  // The shown class was one allowed to go when it was chosen
  logic [NUM_CLASSES-1:0] class_ready_prev_q;
  logic ready_known_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_ready_prev_q <= '0;
      ready_known_q <= 1'b0;
    end else begin
      class_ready_prev_q <= class_ready;
      ready_known_q <= 1'b1;
    end
  end

  a_shown_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      current_valid_q && ready_known_q |-> class_ready_prev_q[current_class_q]);

endmodule

bind pza_queue_egress pza_queue_egress_checker u_egress_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .posted_enqueue_q   (posted_enqueue_q),
    .posted_leave_q     (posted_leave_q),
    .posted_enqueue     (posted_enqueue),
    .broadcast_enqueue  (broadcast_enqueue),
    .posted_leave       (posted_leave),
    .accept             (accept),
    .shown_prev_valid_q (shown_prev_valid_q),
    .shown_prev_source_q(shown_prev_source_q),
    .shown_prev_pick_q  (shown_prev_pick_q),
    .current_valid_q    (current_valid_q),
    .current_class_q    (current_class_q),
    .class_ready        (class_ready)
);
