// Receive buffer reader checker

module pza_ingress_reader_checker
  import pza_pkg::*;
#(
    parameter int unsigned JOBS = 4,
    parameter int unsigned COPY_LIMIT = 8,
    parameter int unsigned COPY_COUNT_W = 4,
    localparam int unsigned JOB_COUNT_W = $clog2(JOBS + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic [JOB_COUNT_W-1:0] walk_count,
    input logic [JOB_COUNT_W-1:0] fetch_pending,
    input logic drop_push,
    input logic drop_push_ready,
    input logic [2:0] row_fifo_count,
    input logic [1:0] row_pop_count,
    input logic step_output,
    input logic step_abort,
    input logic step_header_only,
    input logic ingress_xbar_valid,
    input logic [MAX_BITS-1:0] ingress_xbar_data,
    input logic ingress_xbar_first,
    input logic ingress_xbar_last,
    input logic ingress_xbar_bad_end,
    input xbar_side_t ingress_xbar_side,
    input logic xbar_ingress_ready,
    input logic [COPY_COUNT_W-1:0] copies_reading,
    input logic copy_read,
    input logic queue_ingress_free_valid,
    input logic free_broadcast,
    input logic ingress_queue_free_ready
);

  // Queues stay within their sizes
  // A count that fills its width is bounded already
  if (JOBS < 2 ** JOB_COUNT_W - 1) begin : g_walk_bound
    a_walk_bound :
    assert property (@(posedge clk) disable iff (!rst_n) walk_count <= JOB_COUNT_W'(JOBS));
  end

  a_drop_taken :
  assert property (@(posedge clk) disable iff (!rst_n) drop_push |-> drop_push_ready);

  a_fetch_behind_tail :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_pending <= walk_count);

  a_rows_popped_exist :
  assert property (@(posedge clk) disable iff (!rst_n) 3'(row_pop_count) <= row_fifo_count);

  // Copies read were handed over, and a broadcast is released only behind them
  if (COPY_LIMIT < 2 ** COPY_COUNT_W - 1) begin : g_copies_bound
    a_copies_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        copies_reading <= COPY_COUNT_W'(COPY_LIMIT));
  end

  a_copy_counted :
  assert property (@(posedge clk) disable iff (!rst_n) copy_read |-> copies_reading != '0);

  a_broadcast_release_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_ingress_free_valid && ingress_queue_free_ready && free_broadcast
      |-> copies_reading == '0);

  // One crossbar step at a time
  a_one_step :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {step_output, step_abort, step_header_only}
  ));

  // A presented row holds until the crossbar takes it
  a_row_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_xbar_valid && !xbar_ingress_ready |=> ingress_xbar_valid && $stable(
      ingress_xbar_data
  ) && $stable(
      ingress_xbar_first
  ) && $stable(
      ingress_xbar_last
  ) && $stable(
      ingress_xbar_bad_end
  ) && $stable(
      ingress_xbar_side
  ));

endmodule

bind pza_ingress_reader pza_ingress_reader_checker #(
    .JOBS        (JOBS),
    .COPY_LIMIT  (READER_BOOKINGS),
    .COPY_COUNT_W(COPY_COUNT_W)
) u_reader_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .walk_count              (walk_count_q),
    .fetch_pending           (fetch_pending_q),
    .drop_push               (check_reader_free_valid),
    .drop_push_ready         (drop_push_ready),
    .row_fifo_count          (row_fifo_count_q),
    .row_pop_count           (row_pop_count),
    .step_output             (step_output),
    .step_abort              (step_abort),
    .step_header_only        (step_header_only),
    .ingress_xbar_valid      (ingress_xbar_valid),
    .ingress_xbar_data       (ingress_xbar_data),
    .ingress_xbar_first      (ingress_xbar_first),
    .ingress_xbar_last       (ingress_xbar_last),
    .ingress_xbar_bad_end    (ingress_xbar_bad_end),
    .ingress_xbar_side       (ingress_xbar_side),
    .xbar_ingress_ready      (xbar_ingress_ready),
    .copies_reading          (copies_reading_q),
    .copy_read               (copy_read),
    .queue_ingress_free_valid(queue_ingress_free_valid),
    .free_broadcast          (queue_ingress_free_desc.route == ROUTE_BROADCAST),
    .ingress_queue_free_ready(ingress_queue_free_ready)
);
