// Ordering queue enqueue checker

module pza_queue_enqueue_checker
  import pza_pkg::*;
  import pza_queue_pkg::*;
#(
    parameter int unsigned SLOT = 0,
    parameter int unsigned HDR_ENTRIES = 512
) (
    input logic clk,
    input logic rst_n,
    input logic ingress_take,
    input hdr_index_t ingress_hdr_index,
    input route_kind_e ingress_route,
    input port_t ingress_egress,
    input logic enqueue_valid,
    input logic local_push,
    input logic local_push_ready,
    input logic synth_select,
    input logic synth_enqueue,
    input logic [SYNTH_W-1:0] synth_alloc,
    input logic [SYNTH_ENTRIES-1:0] synth_free_q,
    input logic [SYNTH_ENTRIES-1:0] synth_release,
    input logic synth_pending,
    input logic synth_turn_q
);

  // Ingress descriptors name a header of this slot
  a_index_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_take |-> int'(ingress_hdr_index) < HDR_ENTRIES);

  // Only routed, broadcast (upstream slot) and unsupported descriptors reach the queue
  a_route_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_take |-> ingress_route == ROUTE_PORT || ingress_route == ROUTE_UNSUPPORTED
          || (ingress_route == ROUTE_BROADCAST && SLOT == UPSTREAM_PORT));

  // A routed descriptor names another port of the switch
  a_route_egress :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_take && ingress_route == ROUTE_PORT
      |-> int'(ingress_egress) < NUM_PORTS && ingress_egress != port_t'(SLOT));

  // One entry a cycle, and unsupported requests only with room
  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(ingress_take && synth_select));

  a_local_room :
  assert property (@(posedge clk) disable iff (!rst_n) local_push |-> local_push_ready);

  a_local_not_listed :
  assert property (@(posedge clk) disable iff (!rst_n) !(local_push && enqueue_valid));

  // Completer aborts go toward another port, and indices are taken only when free
  a_synth_to_port :
  assert property (@(posedge clk) disable iff (!rst_n) synth_select |-> synth_enqueue);

  a_synth_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) synth_enqueue |-> synth_free_q[synth_alloc]);

  a_synth_release_taken :
  assert property (@(posedge clk) disable iff (!rst_n) (synth_release & synth_free_q) == '0);

  // Switch-built entries wait at most one ingress descriptor while an index is free
  a_synth_turn_taken :
  assert property (@(posedge clk) disable iff (!rst_n) synth_pending && synth_turn_q |-> synth_select);

endmodule

bind pza_queue_enqueue pza_queue_enqueue_checker #(
    .SLOT       (SLOT),
    .HDR_ENTRIES(HDR_ENTRIES)
) u_enqueue_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .ingress_take     (ingress_take),
    .ingress_hdr_index(ingress_queue_desc.hdr_index),
    .ingress_route    (ingress_queue_desc.route),
    .ingress_egress   (ingress_queue_desc.egress),
    .enqueue_valid    (entry_valid),
    .local_push       (local_push),
    .local_push_ready (local_push_ready),
    .synth_select     (synth_select),
    .synth_enqueue    (synth_enqueue),
    .synth_alloc      (synth_alloc),
    .synth_free_q     (synth_free_q),
    .synth_release    (synth_release),
    .synth_pending    (synth_pending),
    .synth_turn_q     (synth_turn_q)
);
