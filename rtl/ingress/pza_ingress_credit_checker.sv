// Receive credit pool checker

module pza_ingress_credit_checker
  import pza_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic started,
    input logic overrun,
    input logic [1:0][15:0] total,
    input logic [1:0][NUM_CLASSES-1:0][15:0] floor_credits,
    input logic [1:0][NUM_CLASSES-1:0][15:0] held,
    input logic [1:0][15:0] grant
);

  // Held counts follow the allocation one cycle later
  logic settled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= 1'b0;
    end else begin
      settled_q <= started && !overrun;
    end
  end

  // The pool is never promised beyond its size and its floors
  for (genvar kind = 0; kind < 2; kind++) begin : g_kind
    logic [17:0] held_sum;
    logic [17:0] floor_sum;
    assign held_sum = 18'(held[kind][0]) + 18'(held[kind][1]) + 18'(held[kind][2]);
    assign floor_sum = 18'(floor_credits[kind][0]) + 18'(floor_credits[kind][1]) +
        18'(floor_credits[kind][2]);

    a_pool_bound :
    assert property (@(posedge clk) disable iff (!rst_n || overrun)
        started && settled_q |-> held_sum <= 18'(total[kind]) + floor_sum);

    a_grant_fits :
    assert property (@(posedge clk) disable iff (!rst_n || overrun)
        settled_q && grant[kind] != '0 |-> held_sum + 18'(grant[kind]) <= 18'(total[kind]) + floor_sum);
  end

endmodule

bind pza_ingress_credit pza_ingress_credit_checker u_credit_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .started      (started_q),
    .overrun      (overrun_q),
    .total        (total),
    .floor_credits(floor_credits),
    .held         (held_q),
    .grant        (grant)
);
