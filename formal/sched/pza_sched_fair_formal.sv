// Egress tree fairness proof

module pza_sched_fair_formal
  import pza_pkg::*;
#(
    parameter int unsigned EGRESS = 1
) (
    input logic clk,
    input logic [NUM_REQUESTERS-1:0] request_free,
    input logic advance_free
);

  localparam int unsigned Fairness = NUM_REQUESTERS - 1;

  logic rst_n = 1'b0;
  logic [NUM_REQUESTERS-1:0] request;
  logic [NUM_REQUESTERS-1:0] grant;
  logic [3:0] wait_count_q[NUM_REQUESTERS];

  // Leave reset after the first cycle
  always_ff @(posedge clk) rst_n <= 1'b1;

  // The egress never requests its own port
  assign request = request_free & ~(NUM_REQUESTERS'(1) << EGRESS);

  pza_rr_arb #(
      .N(NUM_REQUESTERS)
  ) u_tree (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(request),
      .advance(advance_free),
      .grant  (grant)
  );

  for (genvar requester = 0; requester < NUM_REQUESTERS; requester++) begin : g_requester
    // Count used grants that pass a request held since its last grant
    always_ff @(posedge clk) begin
      if (!rst_n || !request[requester] || (advance_free && grant[requester])) begin
        wait_count_q[requester] <= '0;
      end else if (advance_free && grant != '0 && wait_count_q[requester] != 4'(Fairness)) begin
        wait_count_q[requester] <= wait_count_q[requester] + 1'b1;
      end
    end

    // A held request is granted within nine used grants
    always_comb begin
      if (rst_n && request[requester] && advance_free
          && wait_count_q[requester] == 4'(Fairness - 1)) begin
        a_fair_within_nine : assert (grant[requester]);
      end
      if (rst_n) begin
        a_wait_bounded : assert (wait_count_q[requester] < 4'(Fairness));
      end
    end
  end

  // Grants are one-hot and only to requesters
  always_comb begin
    if (rst_n) begin
      a_grant_onehot : assert ((grant & (grant - 1'b1)) == '0);
      a_grant_requested : assert ((grant & ~request) == '0);
      a_grant_given : assert (request == '0 || grant != '0);
    end
  end

endmodule
