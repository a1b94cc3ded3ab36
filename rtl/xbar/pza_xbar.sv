// Crossbar with held paths in take order

module pza_xbar
  import pza_pkg::*;
  import pza_xbar_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input lane_mode_e strap_lane_mode,

    // Rows from every ingress reader
    input port_mask_t ingress_xbar_valid,
    input logic [NUM_PORTS-1:0][MAX_BITS-1:0] ingress_xbar_data,
    input port_mask_t ingress_xbar_first,
    input port_mask_t ingress_xbar_last,
    input port_mask_t ingress_xbar_bad_end,
    input xbar_side_t [NUM_PORTS-1:0] ingress_xbar_side,
    output port_mask_t xbar_ingress_ready,

    // Bookings reserve staging rows
    input sched_book_t [NUM_PORTS-1:0] sched_book,
    output logic [NUM_PORTS-1:0][ROWS_FREE_W-1:0] xbar_sched_rows_free,

    // Takes set the crossing order
    input xbar_take_t [NUM_PORTS-1:0] ingress_xbar_take,
    output port_mask_t xbar_ingress_take_accept,
    output xbar_pending_t [NUM_PORTS-1:0] xbar_ingress_pending,
    output port_mask_t xbar_ingress_discard,

    // Down outputs discard what they accept and return its partner credits
    input port_mask_t hotplug_xbar_down,
    output port_mask_t xbar_egress_discard_valid,
    output tlp_class_e [NUM_PORTS-1:0] xbar_egress_discard_class,
    output logic [NUM_PORTS-1:0][DATA_CREDIT_W-1:0] xbar_egress_discard_credits,
    output port_mask_t xbar_output_wait,

    // Staged output per egress, converted to the egress slot width (low DWs used)
    output port_mask_t xbar_egress_valid,
    output logic [NUM_PORTS-1:0][MAX_BITS-1:0] xbar_egress_data,
    output port_mask_t xbar_egress_first,
    output port_mask_t xbar_egress_last,
    output port_mask_t xbar_egress_bad_end,
    output xbar_side_t [NUM_PORTS-1:0] xbar_egress_side,
    input port_mask_t egress_xbar_ready,
    output port_mask_t xbar_egress_next_valid,
    output logic [NUM_PORTS-1:0][NEXT_BITS-1:0] xbar_egress_next_data,
    output xbar_side_t [NUM_PORTS-1:0] xbar_egress_next_side,
    input port_mask_t egress_xbar_next_ready
);

  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] book_match;
  port_mask_t output_book;
  port_mask_t [NUM_PORTS-1:0] accept_grant_q;
  port_mask_t accept_valid_q;
  port_mask_t accept_discard_q;
  port_t [NUM_PORTS-1:0] accept_source_q;
  xbar_take_t [NUM_PORTS-1:0] accept_take_q;
  port_mask_t route_push;
  xbar_route_t [NUM_PORTS-1:0] route_push_entry;
  // Takes are bounded by the bookings of each ingress, which the checker
  // asserts, so the push handshake feeds only the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  port_mask_t route_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  port_mask_t route_store_push;
  port_mask_t route_store_valid;
  xbar_route_t [NUM_PORTS-1:0] route_store_head;
  port_mask_t route_head_free;
  port_mask_t route_valid;
  xbar_route_t [NUM_PORTS-1:0] route_head;
  port_mask_t input_move;
  port_mask_t input_cross;
  xbar_row_t [NUM_PORTS-1:0] input_row_q;
  port_mask_t path_valid;
  port_t [NUM_PORTS-1:0] path_source;
  port_mask_t path_move;
  port_mask_t path_last;

  // Match bookings to their ingress. Local TLPs of the egress never cross.
  for (genvar egress = 0; egress < NUM_PORTS; egress++) begin : g_book
    for (genvar source = 0; source < NUM_PORTS; source++) begin : g_source
      assign book_match[egress][source] = sched_book[egress].valid &&
          sched_book[egress].requester == 4'(source);
    end
    assign output_book[egress] = |book_match[egress];
  end

  // Accept one take per output and cycle
  for (genvar egress = 0; egress < NUM_PORTS; egress++) begin : g_accept
    pza_xbar_accept #(
        .EGRESS(egress)
    ) u_accept (
        .clk              (clk),
        .rst_n            (rst_n),
        .ingress_xbar_take(ingress_xbar_take),
        .egress_down      (hotplug_xbar_down[egress]),
        .accept_grant_q   (accept_grant_q[egress]),
        .accept_valid_q   (accept_valid_q[egress]),
        .accept_discard_q (accept_discard_q[egress]),
        .accept_source_q  (accept_source_q[egress]),
        .accept_take_q    (accept_take_q[egress])
    );

    assign xbar_egress_discard_valid[egress]   = accept_valid_q[egress] && accept_discard_q[egress];
    assign xbar_egress_discard_class[egress]   = accept_take_q[egress].tlp_class;
    assign xbar_egress_discard_credits[egress] = accept_take_q[egress].data_credits;
  end

  // Keep each ingress's accepted takes in accept order
  for (genvar source = 0; source < NUM_PORTS; source++) begin : g_route
    always_comb begin
      route_push[source] = 1'b0;
      route_push_entry[source] = '0;
      for (int egress = 0; egress < NUM_PORTS; egress++) begin
        if (accept_grant_q[egress][source]) begin
          route_push[source] = 1'b1;
          route_push_entry[source] = '{
              discard: accept_discard_q[egress],
              egress: port_t'(egress)
          };
        end
      end
    end

    assign xbar_ingress_take_accept[source] = route_push[source];

    // Keep the oldest take in a register in front of the FIFO, so that the ready
    // and the path select start from a flop
    assign route_head_free[source] = !route_valid[source] ||
        (input_move[source] && ingress_xbar_last[source]);
    assign route_store_push[source] = route_push[source] &&
        !(route_head_free[source] && !route_store_valid[source]);

    pza_fifo #(
        .WIDTH($bits(xbar_route_t)),
        .DEPTH(route_depth(source))
    ) u_route (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(route_store_push[source]),
        .push_ready(route_push_ready[source]),
        .push_data (route_push_entry[source]),
        .pop_valid (route_store_valid[source]),
        .pop_ready (route_head_free[source]),
        .pop_data  (route_store_head[source])
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        route_valid[source] <= 1'b0;
      end else if (route_head_free[source]) begin
        route_valid[source] <= route_store_valid[source] || route_push[source];
      end
    end

    always_ff @(posedge clk) begin
      if (route_head_free[source] && (route_store_valid[source] || route_push[source])) begin
        route_head[source] <= route_store_valid[source] ? route_store_head[source] :
            route_push_entry[source];
      end
    end

    // Let a row move when its packet holds the path of its output, or at once
    // when its output is down
    always_comb begin
      xbar_ingress_ready[source] = 1'b0;
      for (int egress = 0; egress < NUM_PORTS; egress++) begin
        if (route_head[source].egress == port_t'(egress)) begin
          xbar_ingress_ready[source] = route_valid[source] && (route_head[source].discard ||
              (path_valid[egress] && path_source[egress] == port_t'(source)));
        end
      end
    end

    assign xbar_ingress_discard[source] = route_valid[source] && route_head[source].discard;
    assign input_move[source] = ingress_xbar_valid[source] && xbar_ingress_ready[source];
    assign input_cross[source] = input_move[source] && !route_head[source].discard;
  end

  // Register the moved rows
  for (genvar source = 0; source < NUM_PORTS; source++) begin : g_input_reg
    always_ff @(posedge clk) begin
      if (input_cross[source]) begin
        input_row_q[source] <= '{
            first: ingress_xbar_first[source],
            last: ingress_xbar_last[source],
            bad_end: ingress_xbar_bad_end[source],
            side: ingress_xbar_side[source],
            data: ingress_xbar_data[source]
        };
      end
    end
  end

  // Tell each output that its path moved a row
  always_comb begin
    for (int egress = 0; egress < NUM_PORTS; egress++) begin
      path_move[egress] = 1'b0;
      path_last[egress] = 1'b0;
      for (int source = 0; source < NUM_PORTS; source++) begin
        if (input_cross[source] && route_head[source].egress == port_t'(egress)) begin
          path_move[egress] = 1'b1;
          path_last[egress] = ingress_xbar_last[source];
        end
      end
    end
  end

  // Stage and convert at each output
  for (genvar egress = 0; egress < NUM_PORTS; egress++) begin : g_output
    pza_xbar_output #(
        .SLOT(egress)
    ) u_output (
        .clk              (clk),
        .rst_n            (rst_n),
        .egress_beat_dw   (beat_dw(strap_lane_mode, egress)),
        .book_valid       (output_book[egress]),
        .book_rows        (sched_book[egress].rows),
        .rows_free        (xbar_sched_rows_free[egress]),
        .accept_valid     (accept_valid_q[egress]),
        .accept_discard   (accept_discard_q[egress]),
        .accept_source    (accept_source_q[egress]),
        .accept_rows      (accept_take_q[egress].rows),
        .accept_hold      (accept_take_q[egress].hold),
        .pending          (xbar_ingress_pending[egress]),
        .output_wait      (xbar_output_wait[egress]),
        .path_valid       (path_valid[egress]),
        .path_source      (path_source[egress]),
        .path_move        (path_move[egress]),
        .path_last        (path_last[egress]),
        .input_row        (input_row_q),
        .egress_valid     (xbar_egress_valid[egress]),
        .egress_data      (xbar_egress_data[egress]),
        .egress_first     (xbar_egress_first[egress]),
        .egress_last      (xbar_egress_last[egress]),
        .egress_bad_end   (xbar_egress_bad_end[egress]),
        .egress_side      (xbar_egress_side[egress]),
        .egress_ready     (egress_xbar_ready[egress]),
        .egress_next_valid(xbar_egress_next_valid[egress]),
        .egress_next_data (xbar_egress_next_data[egress]),
        .egress_next_side (xbar_egress_next_side[egress]),
        .egress_next_ready(egress_xbar_next_ready[egress])
    );
  end

endmodule
