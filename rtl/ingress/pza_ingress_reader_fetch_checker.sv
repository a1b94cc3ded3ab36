// Receive buffer reader fetch checker

module pza_ingress_reader_fetch_checker (
    input logic clk,
    input logic rst_n,
    input logic [2:0] rows_in_flight,
    input logic [2:0] row_fifo_count,
    input logic early_issue,
    input logic fetch_free
);

  // Rows in flight and waiting stay within the row queue
  a_rows_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rows_in_flight + row_fifo_count <= 3'd4);

  // A row fetched ahead never overtakes rows of an older job
  a_early_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) early_issue |-> fetch_free);

endmodule

bind pza_ingress_reader_fetch pza_ingress_reader_fetch_checker u_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .rows_in_flight(rows_in_flight_q),
    .row_fifo_count(row_fifo_count_q),
    .early_issue   (early_issue),
    .fetch_free    (fetch_free)
);
