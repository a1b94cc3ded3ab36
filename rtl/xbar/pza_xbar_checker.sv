// Crossbar checker

module pza_xbar_checker
  import pza_pkg::*;
  import pza_xbar_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_PORTS-1:0][NUM_PORTS-1:0] book_match,
    input port_mask_t route_push,
    input port_mask_t route_push_ready,
    input port_mask_t route_valid,
    input port_t [NUM_PORTS-1:0] route_head,
    input port_mask_t ingress_xbar_valid,
    input logic [NUM_PORTS-1:0][MAX_BITS-1:0] ingress_xbar_data,
    input port_mask_t ingress_xbar_first,
    input port_mask_t ingress_xbar_last,
    input port_mask_t ingress_xbar_bad_end,
    input xbar_side_t [NUM_PORTS-1:0] ingress_xbar_side,
    input port_mask_t xbar_ingress_ready,
    input port_mask_t input_move,
    input port_mask_t path_valid,
    input port_t [NUM_PORTS-1:0] path_source
);

  port_mask_t active_q;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] moves_to;

  for (genvar source = 0; source < NUM_PORTS; source++) begin : g_source
    logic [NUM_PORTS-1:0] booked_by;

    for (genvar egress = 0; egress < NUM_PORTS; egress++) begin : g_egress
      assign booked_by[egress] = book_match[egress][source];
      assign moves_to[egress][source] = input_move[source] && route_head[source] == port_t'(egress);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        active_q[source] <= 1'b0;
      end else if (input_move[source]) begin
        active_q[source] <= !ingress_xbar_last[source];
      end
    end

    // Count bookings not yet fully crossed
    logic [4:0] bookings_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bookings_q <= '0;
      end else begin
        bookings_q <= bookings_q + 5'(route_push[source])
            - 5'(input_move[source] && ingress_xbar_last[source]);
      end
    end

    a_source_bookings :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(bookings_q) <= slot_bookings(source));

    // One booking per ingress and cycle, always queued
    a_one_booking :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(booked_by));

    a_route_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        route_push[source] |-> route_push_ready[source]);

    // Ready only for the packet that holds its output's path
    a_ready_booked :
    assert property (@(posedge clk) disable iff (!rst_n)
        xbar_ingress_ready[source] |-> route_valid[source] &&
        path_valid[route_head[source]] && path_source[route_head[source]] == port_t'(source));

    // A presented row holds until it moves
    a_row_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        ingress_xbar_valid[source] && !xbar_ingress_ready[source] |=>
        ingress_xbar_valid[source] && $stable(
        ingress_xbar_data[source]
    ) && $stable(
        ingress_xbar_first[source]
    ) && $stable(
        ingress_xbar_last[source]
    ) && $stable(
        ingress_xbar_bad_end[source]
    ) && $stable(
        ingress_xbar_side[source]
    ));

    // A held path stays ready until the packet's last row moves
    a_path_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        input_move[source] && !ingress_xbar_last[source] |=> xbar_ingress_ready[source]);

    a_first_when_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        input_move[source] |-> ingress_xbar_first[source] == !active_q[source]);
  end

  // One writer per output and cycle
  for (genvar egress = 0; egress < NUM_PORTS; egress++) begin : g_output
    a_one_writer :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(moves_to[egress]));
  end

endmodule

bind pza_xbar pza_xbar_checker u_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .book_match          (book_match),
    .route_push          (route_push),
    .route_push_ready    (route_push_ready),
    .route_valid         (route_valid),
    .route_head          (route_head),
    .ingress_xbar_valid  (ingress_xbar_valid),
    .ingress_xbar_data   (ingress_xbar_data),
    .ingress_xbar_first  (ingress_xbar_first),
    .ingress_xbar_last   (ingress_xbar_last),
    .ingress_xbar_bad_end(ingress_xbar_bad_end),
    .ingress_xbar_side   (ingress_xbar_side),
    .xbar_ingress_ready  (xbar_ingress_ready),
    .input_move          (input_move),
    .path_valid          (path_valid),
    .path_source         (path_source)
);
