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
    input xbar_route_t [NUM_PORTS-1:0] route_head,
    input port_mask_t input_valid_q,
    input xbar_row_t [NUM_PORTS-1:0] input_row_q,
    input port_mask_t input_start
);

  port_mask_t active_q;
  book_rows_t [NUM_PORTS-1:0] left_q;

  for (genvar source = 0; source < NUM_PORTS; source++) begin : g_source
    logic [NUM_PORTS-1:0] booked_by;
    book_rows_t rows_left;

    for (genvar egress = 0; egress < NUM_PORTS; egress++) begin : g_egress
      assign booked_by[egress] = book_match[egress][source];
    end

    assign rows_left = input_start[source] ? route_head[source].rows : left_q[source];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        active_q[source] <= 1'b0;
        left_q[source]   <= '0;
      end else if (input_valid_q[source]) begin
        active_q[source] <= !input_row_q[source].last;
        left_q[source]   <= rows_left - 1'b1;
      end
    end

    // One booking per ingress and cycle, always queued
    a_one_booking :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(booked_by));

    a_route_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        route_push[source] |-> route_push_ready[source]);

    // Every packet was booked, and its rows match the booking
    a_packet_booked :
    assert property (@(posedge clk) disable iff (!rst_n)
        input_start[source] |-> route_valid[source]);

    a_first_when_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        input_valid_q[source] |-> input_row_q[source].first == !active_q[source]);

    a_rows_as_booked :
    assert property (@(posedge clk) disable iff (!rst_n)
        input_valid_q[source] |-> rows_left != '0 &&
        (input_row_q[source].last || rows_left != book_rows_t'(1)));

    a_short_only_bad :
    assert property (@(posedge clk) disable iff (!rst_n)
        input_valid_q[source] && input_row_q[source].last && rows_left != book_rows_t'(1) |->
        input_row_q[source].bad_end);
  end

endmodule

bind pza_xbar pza_xbar_checker u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .book_match      (book_match),
    .route_push      (route_push),
    .route_push_ready(route_push_ready),
    .route_valid     (route_valid),
    .route_head      (route_head),
    .input_valid_q   (input_valid_q),
    .input_row_q     (input_row_q),
    .input_start     (input_start)
);
