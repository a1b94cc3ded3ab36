// Receive buffer write side checker

module pza_ingress_store_checker
  import pza_pkg::*;
  import pza_ingress_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [2:0] pending_count,
    input logic [1:0] pending_push_count,
    input logic pending_pop,
    input logic [MAX_BEAT_GRANULES-1:0] granule_placed,
    input logic [MAX_BEAT_GRANULES-1:0] granule_refused,
    input logic [MAX_BEAT_GRANULES-1:0][3:0] granule_tag,
    input logic [3:0] continuing_placed,
    input logic continuing_refused,
    input logic store_overflow,
    input logic beat,
    input logic [4:0] end_position
);

  // Closed rows wait in a short queue for the group table
  a_pending_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      pending_count - 3'(pending_pop) + 3'(pending_push_count) <= 3'd4);

  // A beat moves the stream by at most nine granules
  a_stream_step :
  assert property (@(posedge clk) disable iff (!rst_n) beat |-> end_position <= 5'd16);

  // Count the carried TLP from its own granules
  logic [MAX_BEAT_GRANULES-1:0] carried;
  logic [3:0] carried_placed;
  logic carried_refused;

  for (genvar slot = 0; slot < MAX_BEAT_GRANULES; slot++) begin : g_carried
    assign carried[slot] = granule_tag[slot] == 4'(MAX_BEAT_HEADERS);
  end

  assign carried_placed  = 4'($countones(granule_placed & carried));
  assign carried_refused = (granule_refused & carried) != '0;

  a_carried_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat |-> continuing_placed == carried_placed && continuing_refused == carried_refused);

  // Refusals are reported
  a_refusal_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat && granule_refused != '0 |=> store_overflow);

endmodule

bind pza_ingress_store pza_ingress_store_checker u_store_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .pending_count     (pending_count_q),
    .pending_push_count(pending_push_count),
    .pending_pop       (pending_pop),
    .granule_placed    (granule_placed),
    .granule_refused   (granule_refused),
    .granule_tag       (granule_tag),
    .continuing_placed (continuing_placed),
    .continuing_refused(continuing_refused),
    .store_overflow    (store_overflow),
    .beat              (beat),
    .end_position      (end_position)
);
