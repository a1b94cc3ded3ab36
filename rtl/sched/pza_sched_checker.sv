// Scheduler checker

module pza_sched_checker
  import pza_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input port_mask_t [NUM_PORTS-1:0] accept_q,
    input port_mask_t local_accept_q,
    input sched_book_t [NUM_PORTS-1:0] sched_book,
    input port_mask_t hotplug_port_down,
    input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] egress_sched_class_open
);

  port_mask_t port_down_prev_q;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] class_open_prev_q;

  // Egress state seen by the trees when the bookings were made
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_down_prev_q  <= '1;
      class_open_prev_q <= '0;
    end else begin
      port_down_prev_q  <= hotplug_port_down;
      class_open_prev_q <= egress_sched_class_open;
    end
  end

  for (genvar ingress = 0; ingress < NUM_PORTS; ingress++) begin : g_ingress
    // Each ingress takes at most one grant a cycle
    a_one_accept :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(accept_q[ingress]));

  end

  for (genvar egress = 0; egress < NUM_PORTS; egress++) begin : g_egress
    logic [NUM_REQUESTERS-1:0] taken;

    for (genvar ingress = 0; ingress < NUM_PORTS; ingress++) begin : g_taken
      assign taken[ingress] = accept_q[ingress][egress];
    end
    assign taken[LOCAL_REQUESTER] = local_accept_q[egress];

    // A local queue shows no following request, so it is not accepted twice in a row
    a_local_spacing :
    assert property (@(posedge clk) disable iff (!rst_n)
        local_accept_q[egress] |=> !local_accept_q[egress]);

    // Every booking has exactly one accept, from its requester
    a_booking_accepted :
    assert property (@(posedge clk) disable iff (!rst_n) sched_book[egress].valid == (taken != '0));

    a_booking_requester :
    assert property (@(posedge clk) disable iff (!rst_n) sched_book[egress].valid |-> $onehot(
        taken
    ) && taken[sched_book[egress].requester]);

    // The egress never books its own ingress
    a_not_own_port :
    assert property (@(posedge clk) disable iff (!rst_n)
        sched_book[egress].valid |-> sched_book[egress].requester != 4'(egress));

    // Nothing is booked to a down port or a closed class
    a_not_down :
    assert property (@(posedge clk) disable iff (!rst_n)
        sched_book[egress].valid |-> !port_down_prev_q[egress]);

    a_class_open :
    assert property (@(posedge clk) disable iff (!rst_n)
        sched_book[egress].valid && sched_book[egress].tlp_class != tlp_class_e'(2'd3)
            |-> class_open_prev_q[egress][sched_book[egress].tlp_class]);
  end

endmodule

bind pza_sched pza_sched_checker u_sched_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .accept_q               (accept_q),
    .local_accept_q         (local_accept_q),
    .sched_book             (sched_book),
    .hotplug_port_down      (hotplug_port_down),
    .egress_sched_class_open(egress_sched_class_open)
);
