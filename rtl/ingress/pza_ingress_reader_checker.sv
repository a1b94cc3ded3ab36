// Receive buffer reader checker

module pza_ingress_reader_checker (
    input logic clk,
    input logic rst_n,
    input logic [2:0] walk_count,
    input logic [2:0] fetch_pending,
    input logic [2:0] rows_in_flight,
    input logic [2:0] row_fifo_count,
    input logic [1:0] row_pop_count,
    input logic [2:0] release_count,
    input logic hi_done,
    input logic lo_done,
    input logic [3:0] hi_count,
    input logic [3:0] lo_count,
    input logic [3:0] hi_freed,
    input logic [3:0] lo_freed,
    input logic step_output,
    input logic step_abort,
    input logic step_header_only
);

  // Queues stay within their sizes
  a_walk_bound :
  assert property (@(posedge clk) disable iff (!rst_n) walk_count <= 3'd4);

  a_fetch_behind_tail :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_pending <= walk_count);

  a_rows_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rows_in_flight + row_fifo_count <= 3'd4);

  a_rows_popped_exist :
  assert property (@(posedge clk) disable iff (!rst_n) 3'(row_pop_count) <= row_fifo_count);

  a_release_bound :
  assert property (@(posedge clk) disable iff (!rst_n) release_count <= 3'd4);

  // A row never counts more than its eight positions
  a_hi_in_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      hi_done |-> hi_count != '0 && 5'(hi_freed) + 5'(hi_count) <= 5'd8);

  a_lo_in_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      lo_done |-> lo_count != '0 && 5'(lo_freed) + 5'(lo_count) <= 5'd8);

  // One crossbar step at a time
  a_one_step :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {step_output, step_abort, step_header_only}
  ));

endmodule

bind pza_ingress_reader pza_ingress_reader_checker u_reader_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .walk_count      (walk_count_q),
    .fetch_pending   (fetch_pending_q),
    .rows_in_flight  (rows_in_flight_q),
    .row_fifo_count  (row_fifo_count_q),
    .row_pop_count   (row_pop_count),
    .release_count   (release_count_q),
    .hi_done         (hi_done),
    .lo_done         (lo_done),
    .hi_count        (hi_count),
    .lo_count        (lo_count),
    .hi_freed        (row_freed_q[GROUP_INDEX_LOCAL_W'(hi_row.index)]),
    .lo_freed        (row_freed_q[GROUP_INDEX_LOCAL_W'(lo_row.index)]),
    .step_output     (step_output),
    .step_abort      (step_abort),
    .step_header_only(step_header_only)
);
