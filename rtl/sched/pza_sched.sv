// Fabric scheduler

module pza_sched
  import pza_pkg::*;
#(
    parameter int unsigned BOOK_TO_CREDIT = 2,
    parameter int unsigned BOOK_TO_ROWS   = 2
) (
    input logic clk,
    input logic rst_n,

    // Requests: [ingress][egress] from the ordering queues, with the request
    // that follows an accept, and [egress] from each local queue
    input sched_req_t [NUM_PORTS-1:0][NUM_PORTS-1:0] queue_sched_req,
    input sched_req_t [NUM_PORTS-1:0][NUM_PORTS-1:0] queue_sched_req_taken,
    input sched_req_t [NUM_PORTS-1:0] egress_sched_local_req,

    // Egress eligibility: available partner credits, classes open, staging rows free
    input fc_credit_set_t [NUM_PORTS-1:0] egress_sched_credit,
    input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] egress_sched_class_open,
    input logic [NUM_PORTS-1:0][4:0] xbar_sched_rows_free,
    input port_mask_t hotplug_port_down,

    // Accepted grants: [ingress][egress], and local queue grants per egress
    output port_mask_t [NUM_PORTS-1:0] sched_queue_accept,
    output port_mask_t sched_egress_local_accept,

    // Bookings per egress, for the crossbar path and the egress credit debit
    output sched_book_t [NUM_PORTS-1:0] sched_book
);

  port_mask_t [NUM_PORTS-1:0] accept_q;
  port_mask_t local_accept_q;

  logic [NUM_PORTS-1:0][NUM_REQUESTERS-1:0] egress_cts;
  logic [NUM_PORTS-1:0][NUM_REQUESTERS-1:0] egress_accept;
  port_mask_t [NUM_PORTS-1:0] ingress_cts;
  port_mask_t [NUM_PORTS-1:0] ingress_accept;

  // One tree per egress
  for (genvar egress = 0; egress < NUM_PORTS; egress++) begin : g_egress
    sched_req_t [NUM_REQUESTERS-1:0] request;
    logic [NUM_REQUESTERS-1:0] request_blocked;

    // A queue's request was built before it saw the accept of the last cycle,
    // so after an accept the request that follows it is taken instead. The
    // local queue has no such request and waits a cycle.
    for (genvar ingress = 0; ingress < NUM_PORTS; ingress++) begin : g_gather
      assign request[ingress] = accept_q[ingress][egress] ?
          queue_sched_req_taken[ingress][egress] : queue_sched_req[ingress][egress];
      assign request_blocked[ingress] = 1'b0;
      assign ingress_cts[ingress][egress] = egress_cts[egress][ingress];
      assign egress_accept[egress][ingress] = ingress_accept[ingress][egress];
    end
    assign request[LOCAL_REQUESTER] = egress_sched_local_req[egress];
    assign request_blocked[LOCAL_REQUESTER] = local_accept_q[egress];
    assign egress_accept[egress][LOCAL_REQUESTER] = egress_cts[egress][LOCAL_REQUESTER];

    pza_sched_egress #(
        .EGRESS        (egress),
        .ROWS_CAPACITY (slot_staging_rows(egress)),
        .BOOK_TO_CREDIT(BOOK_TO_CREDIT),
        .BOOK_TO_ROWS  (BOOK_TO_ROWS)
    ) u_egress (
        .clk                 (clk),
        .rst_n               (rst_n),
        .request             (request),
        .request_blocked     (request_blocked),
        .egress_sched_credit (egress_sched_credit[egress]),
        .class_open          (egress_sched_class_open[egress]),
        .xbar_sched_rows_free(xbar_sched_rows_free[egress]),
        .port_down           (hotplug_port_down[egress]),
        .clear_to_send       (egress_cts[egress]),
        .accept              (egress_accept[egress]),
        .book_q              (sched_book[egress])
    );
  end

  // Each ingress takes one grant and releases the rest
  for (genvar ingress = 0; ingress < NUM_PORTS; ingress++) begin : g_ingress
    pza_rr_arb #(
        .N(NUM_PORTS)
    ) u_accept (
        .clk    (clk),
        .rst_n  (rst_n),
        .request(ingress_cts[ingress]),
        .advance(|ingress_cts[ingress]),
        .grant  (ingress_accept[ingress])
    );
  end

  // Register the accepts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_q <= '0;
      local_accept_q <= '0;
    end else begin
      accept_q <= ingress_accept;
      for (int egress = 0; egress < NUM_PORTS; egress++) begin
        local_accept_q[egress] <= egress_cts[egress][LOCAL_REQUESTER];
      end
    end
  end

  assign sched_queue_accept = accept_q;
  assign sched_egress_local_accept = local_accept_q;

endmodule
