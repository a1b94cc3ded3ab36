// Round-robin arbiter checker

module pza_rr_arb_checker #(
    parameter int N = 9
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] request,
    input logic         advance,
    input logic [N-1:0] grant
);

  localparam int CountWidth = $clog2(N + 1);

  logic [CountWidth-1:0] wait_count_q[N];

  // Check the grant is one-hot, requested and never withheld
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~request) == '0);

  a_grant_given :
  assert property (@(posedge clk) disable iff (!rst_n) (request != '0) |-> (grant != '0));

  // Count used grants that pass over each held request
  for (genvar index = 0; index < N; index++) begin : g_requester
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_count_q[index] <= '0;
      end else if (!request[index] || (advance && grant[index])) begin
        wait_count_q[index] <= '0;
      end else if (advance && grant != '0 && wait_count_q[index] != CountWidth'(N)) begin
        wait_count_q[index] <= wait_count_q[index] + 1'b1;
      end
    end

    // Bound the wait of a held request to N used grants
    a_fair_within_n :
    assert property (@(posedge clk) disable iff (!rst_n)
        request[index] && advance && grant != '0 && wait_count_q[index] == CountWidth'(N - 1)
        |-> grant[index]);
  end

endmodule

bind pza_rr_arb pza_rr_arb_checker #(
    .N(N)
) u_rr_arb_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .request(request),
    .advance(advance),
    .grant  (grant)
);
