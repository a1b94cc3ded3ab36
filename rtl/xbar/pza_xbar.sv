// Crossbar with output staging

module pza_xbar
  import pza_pkg::*;
  import pza_xbar_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input lane_mode_e strap_lane_mode,

    // Inputs from every ingress reader
    input port_mask_t ingress_xbar_valid,
    input logic [NUM_PORTS-1:0][MAX_BITS-1:0] ingress_xbar_data,
    input port_mask_t ingress_xbar_first,
    input port_mask_t ingress_xbar_last,
    input port_mask_t ingress_xbar_bad_end,
    input xbar_side_t [NUM_PORTS-1:0] ingress_xbar_side,

    // Bookings set the paths
    input sched_book_t [NUM_PORTS-1:0] sched_book,
    output logic [NUM_PORTS-1:0][4:0] xbar_sched_rows_free,

    // Staged output per egress, converted to the egress slot width (low DWs used)
    output port_mask_t xbar_egress_valid,
    output logic [NUM_PORTS-1:0][MAX_BITS-1:0] xbar_egress_data,
    output port_mask_t xbar_egress_first,
    output port_mask_t xbar_egress_last,
    output port_mask_t xbar_egress_bad_end,
    output xbar_side_t [NUM_PORTS-1:0] xbar_egress_side,
    input port_mask_t egress_xbar_ready
);

  // Staging size of each output, as a table for the input side
  function automatic row_addr_t last_row_of(port_t egress);
    return row_addr_t'(stage_rows(int'(egress)) - 1);
  endfunction

  port_mask_t input_valid_q;
  xbar_row_t [NUM_PORTS-1:0] input_row_q;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] book_match;
  port_mask_t output_book;
  row_addr_t [NUM_PORTS-1:0] output_base;
  port_mask_t route_push;
  xbar_route_t [NUM_PORTS-1:0] route_push_data;
  // A push always finds room and every first row finds its route, which the
  // bound checker asserts, so these handshake flags feed only the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  port_mask_t route_push_ready;
  port_mask_t route_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  port_mask_t route_pop;
  xbar_route_t [NUM_PORTS-1:0] route_head;
  port_t [NUM_PORTS-1:0] dest_q;
  row_addr_t [NUM_PORTS-1:0] addr_q;
  port_mask_t input_start;
  port_t [NUM_PORTS-1:0] write_dest;
  row_addr_t [NUM_PORTS-1:0] write_addr;
  port_mask_t [NUM_PORTS-1:0] output_write;

  // Register the inputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_valid_q <= '0;
    end else begin
      input_valid_q <= ingress_xbar_valid;
    end
  end

  for (genvar source = 0; source < NUM_PORTS; source++) begin : g_input_reg
    always_ff @(posedge clk) begin
      if (ingress_xbar_valid[source]) begin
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

  // Match bookings to their ingress
  for (genvar egress = 0; egress < NUM_PORTS; egress++) begin : g_book
    for (genvar source = 0; source < NUM_PORTS; source++) begin : g_source
      assign book_match[egress][source] = sched_book[egress].valid &&
          sched_book[egress].requester == 4'(source);
    end
    assign output_book[egress] = |book_match[egress];
  end

  // Queue the destination of each booked packet per ingress
  for (genvar source = 0; source < NUM_PORTS; source++) begin : g_route
    always_comb begin
      route_push[source] = 1'b0;
      route_push_data[source] = '0;
      for (int egress = 0; egress < NUM_PORTS; egress++) begin
        if (book_match[egress][source]) begin
          route_push[source] = 1'b1;
          route_push_data[source] = '{
              egress: port_t'(egress),
              base: output_base[egress],
              rows: sched_book[egress].rows
          };
        end
      end
    end

    pza_fifo #(
        .WIDTH($bits(xbar_route_t)),
        .DEPTH(4)
    ) u_route (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(route_push[source]),
        .push_ready(route_push_ready[source]),
        .push_data (route_push_data[source]),
        .pop_valid (route_valid[source]),
        .pop_ready (route_pop[source]),
        .pop_data  (route_head[source])
    );
  end

  // Follow each packet's path from its first row to its last
  for (genvar source = 0; source < NUM_PORTS; source++) begin : g_input
    assign input_start[source] = input_valid_q[source] && input_row_q[source].first;
    assign route_pop[source]   = input_start[source];
    assign write_dest[source]  = input_start[source] ? route_head[source].egress : dest_q[source];
    assign write_addr[source]  = input_start[source] ? route_head[source].base : addr_q[source];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        dest_q[source] <= '0;
        addr_q[source] <= '0;
      end else if (input_valid_q[source]) begin
        dest_q[source] <= write_dest[source];
        addr_q[source] <= (write_addr[source] == last_row_of(
            write_dest[source]
        )) ? '0 : write_addr[source] + 1'b1;
      end
    end
  end

  // Steer each row to its output
  always_comb begin
    for (int egress = 0; egress < NUM_PORTS; egress++) begin
      for (int source = 0; source < NUM_PORTS; source++) begin
        output_write[egress][source] = input_valid_q[source] &&
            write_dest[source] == port_t'(egress);
      end
    end
  end

  // Stage and convert at each output
  for (genvar egress = 0; egress < NUM_PORTS; egress++) begin : g_output
    pza_xbar_output #(
        .SLOT(egress)
    ) u_output (
        .clk           (clk),
        .rst_n         (rst_n),
        .egress_beat_dw(beat_dw(strap_lane_mode, egress)),
        .book_valid    (output_book[egress]),
        .book_rows     (sched_book[egress].rows),
        .book_base     (output_base[egress]),
        .rows_free     (xbar_sched_rows_free[egress]),
        .write_valid   (output_write[egress]),
        .write_addr    (write_addr),
        .write_row     (input_row_q),
        .egress_valid  (xbar_egress_valid[egress]),
        .egress_data   (xbar_egress_data[egress]),
        .egress_first  (xbar_egress_first[egress]),
        .egress_last   (xbar_egress_last[egress]),
        .egress_bad_end(xbar_egress_bad_end[egress]),
        .egress_side   (xbar_egress_side[egress]),
        .egress_ready  (egress_xbar_ready[egress])
    );
  end

endmodule
