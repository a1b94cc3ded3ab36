// Crossbar output checker

module pza_xbar_output_checker
  import pza_pkg::*;
  import pza_xbar_pkg::*;
#(
    parameter int unsigned ROWS = 12
) (
    input logic clk,
    input logic rst_n,
    input logic book_valid,
    input book_rows_t book_rows,
    input logic [ROWS_FREE_W-1:0] rows_free_q,
    input logic order_push_ready,
    input logic order_valid,
    input row_addr_t order_base,
    input logic [ROWS-1:0][NUM_PORTS-1:0] row_hit,
    input logic [ROWS-1:0] arrived_q,
    input logic egress_valid,
    input logic egress_ready,
    input logic egress_first,
    input logic egress_last,
    input logic [MAX_BITS-1:0] egress_data
);

  logic in_packet_q;

  // Book only what fits
  a_book_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      book_valid |-> book_rows != '0 && ROWS_FREE_W'(book_rows) <= rows_free_q);

  a_order_room :
  assert property (@(posedge clk) disable iff (!rst_n) book_valid |-> order_push_ready);

  a_order_base_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      order_valid |-> order_base < row_addr_t'(ROWS));

  a_rows_free_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rows_free_q <= ROWS_FREE_W'(ROWS));

  // Write only free rows, one input per row
  for (genvar row = 0; row < ROWS; row++) begin : g_row
    a_one_writer :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(row_hit[row]));

    a_write_free_row :
    assert property (@(posedge clk) disable iff (!rst_n) |row_hit[row] |-> !arrived_q[row]);
  end

  // Hold an offered beat and frame packets
  a_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_valid && !egress_ready |=> egress_valid && $stable(
      egress_data
  ) && $stable(
      egress_first
  ) && $stable(
      egress_last
  ));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet_q <= 1'b0;
    end else if (egress_valid && egress_ready) begin
      in_packet_q <= !egress_last;
    end
  end

  a_first_framed :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_valid |-> egress_first == !in_packet_q);

endmodule

bind pza_xbar_output pza_xbar_output_checker #(
    .ROWS(ROWS)
) u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .book_valid      (book_valid),
    .book_rows       (book_rows),
    .rows_free_q     (rows_free_q),
    .order_push_ready(order_push_ready),
    .order_valid     (order_valid),
    .order_base      (order_head.base),
    .row_hit         (row_hit),
    .arrived_q       (arrived_q),
    .egress_valid    (egress_valid),
    .egress_ready    (egress_ready),
    .egress_first    (egress_first),
    .egress_last     (egress_last),
    .egress_data     (egress_data)
);
