// Crossbar output take accept

module pza_xbar_accept
  import pza_pkg::*;
  import pza_xbar_pkg::*;
#(
    parameter int unsigned EGRESS = 0
) (
    input logic clk,
    input logic rst_n,
    input xbar_take_t [NUM_PORTS-1:0] ingress_xbar_take,
    input logic egress_down,

    // Winner of the previous cycle
    output port_mask_t accept_grant_q,
    output logic accept_valid_q,
    output logic accept_discard_q,
    output port_t accept_source_q,
    output xbar_take_t accept_take_q
);

  port_mask_t take_request;
  port_mask_t take_grant;
  xbar_take_t take_winner;
  port_t take_source;

  // Gather the takes for this output
  for (genvar source = 0; source < NUM_PORTS; source++) begin : g_request
    assign take_request[source] = ingress_xbar_take[source].valid &&
        ingress_xbar_take[source].egress == port_t'(EGRESS);
  end

  // Pick one take a cycle. Every pick is used, so the tree advances on each grant.
  pza_rr_arb #(
      .N(NUM_PORTS)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(take_request),
      .advance(1'b1),
      .grant  (take_grant)
  );

  // Select the winning take
  always_comb begin
    take_winner = '0;
    take_source = '0;
    for (int source = 0; source < NUM_PORTS; source++) begin
      take_winner = take_winner |
          (ingress_xbar_take[source] & {$bits(xbar_take_t) {take_grant[source]}});
      take_source = take_source | (port_t'(source) & {PORT_W{take_grant[source]}});
    end
  end

  // Register the accept
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_grant_q   <= '0;
      accept_valid_q   <= 1'b0;
      accept_discard_q <= 1'b0;
    end else begin
      accept_grant_q   <= take_grant;
      accept_valid_q   <= take_grant != '0;
      accept_discard_q <= egress_down && take_grant != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (take_grant != '0) begin
      accept_source_q <= take_source;
      accept_take_q   <= take_winner;
    end
  end

endmodule
