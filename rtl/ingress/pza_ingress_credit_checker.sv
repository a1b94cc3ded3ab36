// Receive credit checker

module pza_ingress_credit_checker
  import pza_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic started,
    input logic link_down,
    input logic overrun,
    input logic scaled,
    input logic [1:0][NUM_CLASSES-1:0][15:0] share,
    input logic [1:0][NUM_CLASSES-1:0][15:0] allocated,
    input logic [1:0][NUM_CLASSES-1:0][15:0] consumed,
    input logic [1:0][NUM_CLASSES-1:0][15:0] released,
    input logic [1:0][15:0] bound,
    input logic [1:0][15:0] outstanding_sum,
    input logic [1:0] turn,
    input logic [1:0][15:0] grant,
    input logic [1:0][NUM_CLASSES-1:0][15:0] base,
    input fc_credit_set_t advertised
);

  // Track the link session from its first allocation to DL_Inactive
  logic session_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      session_q <= 1'b0;
    end else if (link_down) begin
      session_q <= 1'b0;
    end else if (started) begin
      session_q <= 1'b1;
    end
  end

  // The allocation stays in force while the link stays DL_Active
  a_session_kept :
  assert property (@(posedge clk) disable iff (!rst_n) session_q |-> started);

  for (genvar kind = 0; kind < 2; kind++) begin : g_kind
    // A grant keeps the advertisement within the fullest bank, as registered
    // when the room was taken a cycle earlier
    a_grant_within_bound :
    assert property (@(posedge clk) disable iff (!rst_n || overrun)
        grant[kind] != '0 |->
        17'(outstanding_sum[kind]) + 17'(grant[kind]) <= 17'($past(
        bound[kind]
    )));

    for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_class
      logic [15:0] outstanding;
      logic [15:0] granted_beyond_returns;

      assign outstanding = allocated[kind][class_index] - consumed[kind][class_index];
      assign granted_beyond_returns = allocated[kind][class_index] - released[kind][class_index];

      // No class is ever advertised beyond its own share; a partner that
      // overruns its credits makes the difference negative
      a_outstanding_within_share :
      assert property (@(posedge clk) disable iff (!rst_n || overrun)
          started |-> outstanding <= share[kind][class_index] || outstanding >= 16'h8000);

      // Returns never run ahead of consumption
      a_returns_follow_consumption :
      assert property (@(posedge clk) disable iff (!rst_n)
          consumed[kind][class_index] - released[kind][class_index] < 16'h8000);

      // A grant never takes a class past its share of what has come back
      a_grant_within_share :
      assert property (@(posedge clk) disable iff (!rst_n || overrun)
          grant[kind] != '0 && turn == 2'(class_index) |->
          granted_beyond_returns + grant[kind] <= share[kind][class_index]);

      // Credits returned to the partner never take the advertised count past
      // what the session consumed plus the class share
      logic [15:0] session_consumed;
      logic [HDR_CREDIT_W-1:0] hdr_advertised_room;
      logic [DATA_CREDIT_W-1:0] data_advertised_room;
      logic [15:0] advertised_room;

      assign session_consumed = consumed[kind][class_index] - base[kind][class_index];
      assign hdr_advertised_room = advertised[class_index].hdr - HDR_CREDIT_W'(session_consumed);
      assign data_advertised_room = advertised[class_index].data - session_consumed;
      assign advertised_room = (kind == 0) ? 16'(hdr_advertised_room) : data_advertised_room;

      a_returns_within_allocation :
      assert property (@(posedge clk) disable iff (!rst_n || overrun)
          session_q |->
          advertised_room <= share[kind][class_index] ||
          advertised_room >= ((kind == 0) ? 16'h0800 : 16'h8000));

      // Without Scaled Flow Control the unscaled fields must carry the share
      a_unscaled_cap :
      assert property (@(posedge clk) disable iff (!rst_n)
          started && !scaled |-> share[kind][class_index] <= ((kind == 0) ? 16'd127 : 16'd2047));
    end
  end

  // Advertisement held back by the fullest bank
  c_header_at_bank_bound :
  cover property (@(posedge clk) disable iff (!rst_n)
      session_q && 17'(outstanding_sum[0]) + 17'd8 > 17'(bound[0]));
  c_data_at_bank_bound :
  cover property (@(posedge clk) disable iff (!rst_n)
      session_q && 17'(outstanding_sum[1]) + 17'd8 > 17'(bound[1]));

endmodule

bind pza_ingress_credit pza_ingress_credit_checker u_credit_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .started        (started_q),
    .overrun        (overrun_q),
    .scaled         (scaled_q),
    .share          (share_q),
    .allocated      (allocated_q),
    .consumed       (consumed_q),
    .released       (released_q),
    .bound          (bound_q),
    .outstanding_sum(outstanding_sum_q),
    .turn           (turn_q),
    .grant          (grant),
    .link_down      (link_down),
    .base           (base_q),
    .advertised     (ingress_link_fc_allocated)
);
