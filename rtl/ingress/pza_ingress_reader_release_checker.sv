// Receive buffer reader release checker

module pza_ingress_reader_release_checker (
    input logic clk,
    input logic rst_n,
    input logic [2:0] release_count,
    input logic hi_done,
    input logic lo_done,
    input logic [3:0] hi_count,
    input logic [3:0] lo_count,
    input logic [3:0] hi_freed,
    input logic [3:0] lo_freed
);

  // The return queue stays within its size
  a_release_bound :
  assert property (@(posedge clk) disable iff (!rst_n) release_count <= 3'd4);

  // A row never counts more than its eight positions
  a_hi_in_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      hi_done |-> hi_count != '0 && 5'(hi_freed) + 5'(hi_count) <= 5'd8);

  a_lo_in_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      lo_done |-> lo_count != '0 && 5'(lo_freed) + 5'(lo_count) <= 5'd8);

endmodule

bind pza_ingress_reader_release pza_ingress_reader_release_checker u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .release_count(release_count_q),
    .hi_done      (hi_done),
    .lo_done      (lo_done),
    .hi_count     (hi_count),
    .lo_count     (lo_count),
    .hi_freed     (row_freed_q[GROUP_INDEX_LOCAL_W'(hi_index)]),
    .lo_freed     (row_freed_q[GROUP_INDEX_LOCAL_W'(lo_index)])
);
