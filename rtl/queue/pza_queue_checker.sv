// Ordering queue checker

module pza_queue_checker
  import pza_pkg::*;
  import pza_queue_pkg::*;
#(
    parameter int unsigned SLOT = 0,
    parameter int unsigned HDR_ENTRIES = 512,
    parameter int unsigned UR_DEPTH = 4,
    parameter int unsigned FREE_DEPTH = 4,
    localparam int unsigned UrCountW = $clog2(UR_DEPTH + 1),
    localparam int unsigned FreeCountW = $clog2(FREE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input sched_req_t [NUM_PORTS-1:0] queue_sched_req,
    input port_mask_t sched_queue_accept,
    input port_mask_t shown_prev_valid,
    input logic ingress_queue_xfer_lead,
    input logic [HANDOVER_W-1:0] booked_q,
    input logic transfer_push,
    input logic transfer_push_ready,
    input logic ur_push,
    input logic ur_push_ready,
    input logic [UrCountW-1:0] ur_reserved_q,
    input logic free_push,
    input logic free_push_ready,
    input logic [FreeCountW-1:0] free_reserved_q,
    input logic queue_ingress_xfer_valid,
    input desc_t queue_ingress_xfer_desc,
    input logic ingress_queue_xfer_ready,
    input logic queue_egress_ur_valid,
    input cpl_gen_t queue_egress_ur,
    input logic egress_queue_ur_ready,
    input logic ingress_queue_ur_valid,
    input desc_t ingress_queue_ur_desc,
    input logic queue_ingress_ur_ready,
    input logic released_move,
    input logic queue_ingress_free_valid,
    input desc_t queue_ingress_free_desc,
    input logic ingress_queue_free_ready
);

  port_mask_t request_valid;
  logic lead_prev_q;
  logic lead_known_q;

  for (genvar egress = 0; egress < NUM_PORTS; egress++) begin : g_request
    assign request_valid[egress] = queue_sched_req[egress].valid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_prev_q  <= 1'b0;
      lead_known_q <= 1'b0;
    end else begin
      lead_prev_q  <= ingress_queue_xfer_lead;
      lead_known_q <= 1'b1;
    end
  end

  // Accepts come one at a time and only for a shown request
  a_accept_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sched_queue_accept));

  a_accept_shown :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sched_queue_accept & ~shown_prev_valid) == '0);

  // Requests only with the reader's lead, never toward the own port
  a_request_lead :
  assert property (@(posedge clk) disable iff (!rst_n)
      request_valid != '0 && lead_known_q |-> lead_prev_q);

  a_no_own_request :
  assert property (@(posedge clk) disable iff (!rst_n) !request_valid[SLOT]);

  // Hand over at most the queue's share of the bookings, and every FIFO has room when pushed
  a_booked_bound :
  assert property (@(posedge clk) disable iff (!rst_n) booked_q <= HANDOVER_W'(handover_bookings(
      SLOT
  )));

  // A shown request always leaves room for its own accept
  a_request_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      request_valid != '0 |-> booked_q < HANDOVER_W'(handover_bookings(
      SLOT
  )));

  a_transfer_room :
  assert property (@(posedge clk) disable iff (!rst_n) transfer_push |-> transfer_push_ready);

  a_ur_room :
  assert property (@(posedge clk) disable iff (!rst_n) ur_push |-> ur_push_ready);

  a_free_room :
  assert property (@(posedge clk) disable iff (!rst_n) free_push |-> free_push_ready);

  a_reserved_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      ur_reserved_q <= UrCountW'(UR_DEPTH) && free_reserved_q <= FreeCountW'(FREE_DEPTH));

  // Offers are held until taken
  a_transfer_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_ingress_xfer_valid && !ingress_queue_xfer_ready
      |=> queue_ingress_xfer_valid && $stable(
      queue_ingress_xfer_desc
  ));

  a_ur_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_egress_ur_valid && !egress_queue_ur_ready
      |=> queue_egress_ur_valid && $stable(
      queue_egress_ur
  ));

  a_free_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_ingress_free_valid && !ingress_queue_free_ready
      |=> queue_ingress_free_valid && $stable(
      queue_ingress_free_desc
  ));

  // A released request is held until taken and answered in the cycle it is taken
  a_released_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_queue_ur_valid && !queue_ingress_ur_ready
      |=> ingress_queue_ur_valid && $stable(
      ingress_queue_ur_desc
  ));

  a_released_non_posted :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_queue_ur_valid |-> ingress_queue_ur_desc.tlp_class == CLASS_NP);

  a_released_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_queue_ur_valid && queue_ingress_ur_ready |-> released_move && ur_push);

  // Answers go to the own port with status UR
  a_ur_own_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_egress_ur_valid |-> queue_egress_ur.egress == port_t'(SLOT)
          && queue_egress_ur.status == CPL_UR);

  // Only ingress headers are released to the ingress
  a_free_ingress_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_ingress_free_valid |-> !queue_ingress_free_desc.synthesized
          && int'(queue_ingress_free_desc.hdr_index) < HDR_ENTRIES);

endmodule

bind pza_queue pza_queue_checker #(
    .SLOT       (SLOT),
    .HDR_ENTRIES(HdrEntries),
    .UR_DEPTH   (UrDepth),
    .FREE_DEPTH (FreeDepth)
) u_queue_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .queue_sched_req         (queue_sched_req),
    .sched_queue_accept      (sched_queue_accept),
    .shown_prev_valid        (shown_prev_valid),
    .ingress_queue_xfer_lead (ingress_queue_xfer_lead),
    .booked_q                (booked_q),
    .transfer_push           (transfer_push),
    .transfer_push_ready     (transfer_push_ready),
    .ur_push                 (ur_push),
    .ur_push_ready           (ur_push_ready),
    .ur_reserved_q           (ur_reserved_q),
    .free_push               (free_push),
    .free_push_ready         (free_push_ready),
    .free_reserved_q         (free_reserved_q),
    .queue_ingress_xfer_valid(queue_ingress_xfer_valid),
    .queue_ingress_xfer_desc (queue_ingress_xfer_desc),
    .ingress_queue_xfer_ready(ingress_queue_xfer_ready),
    .queue_egress_ur_valid   (queue_egress_ur_valid),
    .queue_egress_ur         (queue_egress_ur),
    .egress_queue_ur_ready   (egress_queue_ur_ready),
    .ingress_queue_ur_valid  (ingress_queue_ur_valid),
    .ingress_queue_ur_desc   (ingress_queue_ur_desc),
    .queue_ingress_ur_ready  (queue_ingress_ur_ready),
    .released_move           (released_move),
    .queue_ingress_free_valid(queue_ingress_free_valid),
    .queue_ingress_free_desc (queue_ingress_free_desc),
    .ingress_queue_free_ready(ingress_queue_free_ready)
);
