// Crossbar checker

module pza_xbar_checker
  import pza_pkg::*;
  import pza_xbar_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input xbar_take_t [NUM_PORTS-1:0] ingress_xbar_take,
    input port_mask_t xbar_ingress_take_accept,
    input xbar_pending_t [NUM_PORTS-1:0] xbar_ingress_pending,
    input port_mask_t xbar_ingress_discard,
    input port_mask_t hotplug_xbar_down,
    input port_mask_t route_push,
    input port_mask_t route_push_ready,
    input port_mask_t route_valid,
    input xbar_route_t [NUM_PORTS-1:0] route_head,
    input port_mask_t ingress_xbar_valid,
    input logic [NUM_PORTS-1:0][MAX_BITS-1:0] ingress_xbar_data,
    input port_mask_t ingress_xbar_first,
    input port_mask_t ingress_xbar_last,
    input port_mask_t ingress_xbar_bad_end,
    input xbar_side_t [NUM_PORTS-1:0] ingress_xbar_side,
    input port_mask_t xbar_ingress_ready,
    input port_mask_t input_move,
    input port_mask_t input_cross,
    input port_mask_t path_valid,
    input port_t [NUM_PORTS-1:0] path_source
);

  localparam int unsigned OrderDepth = 32;
  localparam int unsigned OrderW = $clog2(OrderDepth);
  localparam logic [31:0] PendingMax = 2 ** XBAR_PENDING_W - 1;

  port_mask_t active_q;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] moves_to;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] accepted_for;
  port_t [NUM_PORTS-1:0] take_egress_q;
  port_mask_t take_down_q;
  logic [NUM_PORTS-1:0][TAKE_HOLD_W-1:0] take_hold_q;

  // Remember each take and the down state of its output for the accept
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_egress_q <= '0;
      take_down_q   <= '0;
      take_hold_q   <= '0;
    end else begin
      for (int source = 0; source < NUM_PORTS; source++) begin
        take_egress_q[source] <= ingress_xbar_take[source].egress;
        take_hold_q[source] <= ingress_xbar_take[source].hold;
        take_down_q[source] <= ingress_xbar_take[source].valid &&
            hotplug_xbar_down[ingress_xbar_take[source].egress];
      end
    end
  end

  for (genvar source = 0; source < NUM_PORTS; source++) begin : g_source
    for (genvar egress = 0; egress < NUM_PORTS; egress++) begin : g_egress
      assign moves_to[egress][source] = input_cross[source] &&
          route_head[source].egress == port_t'(egress);
      assign accepted_for[egress][source] = xbar_ingress_take_accept[source] &&
          take_egress_q[source] == port_t'(egress);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        active_q[source] <= 1'b0;
      end else if (input_move[source]) begin
        active_q[source] <= !ingress_xbar_last[source];
      end
    end

    // Keep the takes of this ingress in accept order
    xbar_route_t route_model_q[OrderDepth];
    logic [OrderW-1:0] route_write_q;
    logic [OrderW-1:0] route_read_q;
    logic [OrderW:0] route_count_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        route_write_q <= '0;
        route_read_q  <= '0;
        route_count_q <= '0;
      end else begin
        if (xbar_ingress_take_accept[source]) begin
          route_model_q[route_write_q] <= '{
              discard: take_down_q[source],
              egress: take_egress_q[source]
          };
          route_write_q <= route_write_q + 1'b1;
        end
        if (input_move[source] && ingress_xbar_last[source]) route_read_q <= route_read_q + 1'b1;
        route_count_q <= route_count_q + (OrderW + 1)'(xbar_ingress_take_accept[source]) -
            (OrderW + 1)'(input_move[source] && ingress_xbar_last[source]);
      end
    end

    // Accept only what was taken
    a_accept_taken :
    assert property (@(posedge clk) disable iff (!rst_n) xbar_ingress_take_accept[source] |-> $past(
        ingress_xbar_take[source].valid
    ));

    // Rows of one ingress leave in accept order
    a_rows_in_accept_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        input_move[source] |-> route_count_q != '0 &&
        route_head[source] == route_model_q[route_read_q]);

    a_discard_as_accepted :
    assert property (@(posedge clk) disable iff (!rst_n)
        xbar_ingress_discard[source] |-> route_count_q != '0 &&
        route_model_q[route_read_q].discard);

    // Accepted takes never outnumber the bookings of the ingress
    a_source_bookings :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(route_count_q) <= slot_bookings(
        source
    ));

    a_route_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        route_push[source] |-> route_push_ready[source]);

    // Ready only for the packet that holds its output's path, or one being discarded
    a_ready_accepted :
    assert property (@(posedge clk) disable iff (!rst_n)
        xbar_ingress_ready[source] |-> route_valid[source] && (route_head[source].discard ||
        path_valid[route_head[source].egress] &&
        path_source[route_head[source].egress] == port_t'(source)));

    // A discarded packet moves a row every cycle
    a_discard_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
        xbar_ingress_discard[source] |-> xbar_ingress_ready[source]);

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

  for (genvar egress = 0; egress < NUM_PORTS; egress++) begin : g_output
    port_t order_model_q[OrderDepth];
    logic [TAKE_HOLD_W-1:0] hold_model_q[OrderDepth];
    logic [OrderW-1:0] order_write_q;
    logic [OrderW-1:0] order_read_q;
    logic [OrderW:0] order_count_q;
    logic order_started_q;
    logic [31:0] held_cycles_q;
    logic [31:0] holds_accepted_q;
    logic [31:0] holds_done_q;
    logic [31:0] head_crossed;
    logic [31:0] pending_expected;
    logic order_push;
    logic order_move;
    logic order_last;
    port_t accept_source;

    always_comb begin
      accept_source = '0;
      order_move = 1'b0;
      order_last = 1'b0;
      for (int source = 0; source < NUM_PORTS; source++) begin
        if (accepted_for[egress][source]) accept_source = port_t'(source);
        if (moves_to[egress][source]) begin
          order_move = 1'b1;
          order_last = ingress_xbar_last[source];
        end
      end
    end

    assign order_push = |accepted_for[egress] && !take_down_q[accept_source];

    // Keep the output's accepted takes and their holds in accept order
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        order_write_q <= '0;
        order_read_q <= '0;
        order_count_q <= '0;
        order_started_q <= 1'b0;
        held_cycles_q <= '0;
        holds_accepted_q <= '0;
        holds_done_q <= '0;
      end else begin
        if (order_push) begin
          order_model_q[order_write_q] <= accept_source;
          hold_model_q[order_write_q] <= take_hold_q[accept_source];
          order_write_q <= order_write_q + 1'b1;
          holds_accepted_q <= holds_accepted_q + 32'(take_hold_q[accept_source]);
        end
        if (order_move && order_last) begin
          order_read_q <= order_read_q + 1'b1;
          order_started_q <= 1'b0;
          held_cycles_q <= '0;
          holds_done_q <= holds_done_q + 32'(hold_model_q[order_read_q]);
        end else if (order_move || order_started_q) begin
          order_started_q <= 1'b1;
          held_cycles_q   <= held_cycles_q + 1;
        end
        order_count_q <= order_count_q + (OrderW + 1)'(order_push) -
            (OrderW + 1)'(order_move && order_last);
      end
    end

    // One accept per output and cycle
    a_one_accept :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(accepted_for[egress]));

    // Serve accepted takes in accept order, one writer at a time
    a_one_writer :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(moves_to[egress]));

    a_served_in_accept_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        order_move |-> order_count_q != '0 && moves_to[egress][order_model_q[order_read_q]]);

    // Published pending cycles are the holds accepted less the cycles crossed,
    // each packet crossing at most its hold
    assign head_crossed = (order_count_q == '0) ? '0 :
        ((held_cycles_q > 32'(hold_model_q[order_read_q])) ?
         32'(hold_model_q[order_read_q]) : held_cycles_q);
    assign pending_expected = holds_accepted_q - holds_done_q - head_crossed;

    a_pending_exact :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(xbar_ingress_pending[egress]) ==
        ((pending_expected > PendingMax) ? PendingMax : pending_expected));
  end

endmodule

bind pza_xbar pza_xbar_checker u_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .ingress_xbar_take       (ingress_xbar_take),
    .xbar_ingress_take_accept(xbar_ingress_take_accept),
    .xbar_ingress_pending    (xbar_ingress_pending),
    .xbar_ingress_discard    (xbar_ingress_discard),
    .hotplug_xbar_down       (hotplug_xbar_down),
    .route_push              (route_push),
    .route_push_ready        (route_push_ready),
    .route_valid             (route_valid),
    .route_head              (route_head),
    .ingress_xbar_valid      (ingress_xbar_valid),
    .ingress_xbar_data       (ingress_xbar_data),
    .ingress_xbar_first      (ingress_xbar_first),
    .ingress_xbar_last       (ingress_xbar_last),
    .ingress_xbar_bad_end    (ingress_xbar_bad_end),
    .ingress_xbar_side       (ingress_xbar_side),
    .xbar_ingress_ready      (xbar_ingress_ready),
    .input_move              (input_move),
    .input_cross             (input_cross),
    .path_valid              (path_valid),
    .path_source             (path_source)
);
