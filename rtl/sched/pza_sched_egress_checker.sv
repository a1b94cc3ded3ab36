// Egress tree checker

module pza_sched_egress_checker
  import pza_pkg::*;
#(
    parameter int unsigned EGRESS = 0,
    localparam int unsigned RequesterW = $clog2(NUM_REQUESTERS)
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_REQUESTERS-1:0] tree_request,
    input logic [NUM_REQUESTERS-1:0] tree_grant,
    input logic tree_advance,
    input logic [NUM_REQUESTERS-1:0] clear_to_send,
    input logic [NUM_REQUESTERS-1:0] accept,
    input sched_req_t [NUM_REQUESTERS-1:0] request,
    input logic [NUM_CLASSES-1:0] hold_valid_q,
    input logic [NUM_CLASSES-1:0][RequesterW-1:0] hold_requester_q
);

  localparam int unsigned Fairness = NUM_REQUESTERS - 1;

  logic [3:0] wait_count_q[NUM_REQUESTERS];

  // The own port never requests, and grants are used only from clear-to-send
  a_own_port_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !tree_request[EGRESS]);

  a_accept_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) (accept & ~clear_to_send) == '0 && $onehot0(
      accept
  ));

  a_advance_on_accept :
  assert property (@(posedge clk) disable iff (!rst_n) tree_advance == (accept != '0));

  for (genvar requester = 0; requester < NUM_REQUESTERS; requester++) begin : g_requester
    // Count used grants that pass a held tree request
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_count_q[requester] <= '0;
      end else if (!tree_request[requester] || (tree_advance && tree_grant[requester])) begin
        wait_count_q[requester] <= '0;
      end else if (tree_advance && wait_count_q[requester] != 4'(Fairness)) begin
        wait_count_q[requester] <= wait_count_q[requester] + 1'b1;
      end
    end

    // A request held in the tree is granted within nine used grants
    a_fair_within_nine :
    assert property (@(posedge clk) disable iff (!rst_n)
        tree_request[requester] && tree_advance && wait_count_q[requester] == 4'(Fairness - 1)
        |-> tree_grant[requester]);

    // A held class clears only its holder
    for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_hold
      a_hold_exclusive :
      assert property (@(posedge clk) disable iff (!rst_n)
          clear_to_send[requester] && hold_valid_q[class_index]
              && request[requester].tlp_class == tlp_class_e'(class_index)
          |-> hold_requester_q[class_index] == RequesterW'(requester));
    end
  end

endmodule

bind pza_sched_egress pza_sched_egress_checker #(
    .EGRESS(EGRESS)
) u_egress_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .tree_request    (tree_request),
    .tree_grant      (tree_grant),
    .tree_advance    (tree_advance),
    .clear_to_send   (clear_to_send),
    .accept          (accept),
    .request         (request),
    .hold_valid_q    (hold_valid_q),
    .hold_requester_q(hold_requester_q)
);
