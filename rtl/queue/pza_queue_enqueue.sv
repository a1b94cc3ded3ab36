// Ordering queue enqueue

module pza_queue_enqueue
  import pza_pkg::*;
  import pza_queue_pkg::*;
#(
    parameter int unsigned SLOT = 0,
    parameter int unsigned HDR_ENTRIES = 512,
    localparam int unsigned PortIndexW = $clog2(NUM_PORTS)
) (
    input logic clk,
    input logic rst_n,

    // Descriptors from the ingress
    input  logic  ingress_queue_valid,
    input  desc_t ingress_queue_desc,
    output logic  queue_ingress_ready,

    // Completer aborts and the INTx clear event
    input  logic     tracker_queue_valid,
    input  cpl_gen_t tracker_queue_cpl,
    output logic     queue_tracker_ready,
    input  logic     hotplug_queue_intx_clear,

    // Switch-built indices back from the lists
    input logic [SYNTH_ENTRIES-1:0] synth_release,

    // Posted counts for the stamps, and room for unsupported requests
    input stamp_t [NUM_PORTS-1:0] posted_enqueue_count,
    input logic local_push_ready,
    input logic broadcast_room,

    // Entry for the lists, a cycle after it was taken, with a copy for the
    // lists of each egress and one for the broadcast ring
    output logic enqueue_valid,
    output logic [NUM_LISTS-1:0] enqueue_append,
    output hdr_index_t enqueue_index,
    output entry_info_t enqueue_info,
    output link_t [NUM_PORTS:0] enqueue_group_link,
    output desc_t enqueue_desc,
    output port_mask_t posted_enqueue,
    output logic broadcast_enqueue,
    output logic enqueue_synthesized,
    output logic local_push
);

  localparam bit BroadcastSlot = (SLOT == UPSTREAM_PORT);
  localparam int unsigned Groups = NUM_PORTS + 1;

  // Fields each group copy keeps
  typedef struct packed {
    hdr_index_t index;
    logic [5:0] rows;
    logic [10:0] payload_dw;
    logic digest;
    intx_op_e intx_op;
    logic [1:0] intx_pin;
    logic relaxed_order;
    logic id_based_order;
    logic pass_posted;
    logic [15:0] requester_id;
  } group_entry_t;

  logic ingress_take;
  logic synth_enqueue;
  logic tracker_hold_valid_q;
  cpl_gen_t tracker_hold_q;
  logic intx_clear_q;
  logic intx_pending_q;
  logic synth_turn_q;
  logic synth_pending;
  logic synth_is_intx;
  logic [SYNTH_ENTRIES-1:0] synth_free_q;
  logic synth_available;
  logic [SYNTH_W-1:0] synth_alloc;
  logic synth_select;
  logic entry_to_port;
  logic [PortIndexW-1:0] entry_egress;
  logic entry_valid;
  logic [LIST_W-1:0] entry_list;
  logic [PortIndexW-1:0] entry_group;
  group_entry_t entry_copy;
  group_entry_t [Groups-1:0] group_entry_q;
  desc_t entry_desc;
  logic entry_broadcast;
  logic [15:0] entry_requester;
  desc_t synth_desc;
  logic enqueue_to_port_q;
  logic [PortIndexW-1:0] enqueue_egress_q;
  logic [15:0] enqueue_requester_q;

  // Hold one tracker answer and the INTx clear event
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracker_hold_valid_q <= 1'b0;
      tracker_hold_q <= '0;
    end else if (tracker_queue_valid && queue_tracker_ready) begin
      tracker_hold_valid_q <= 1'b1;
      tracker_hold_q <= tracker_queue_cpl;
    end else if (synth_select && !synth_is_intx) begin
      tracker_hold_valid_q <= 1'b0;
    end
  end

  assign queue_tracker_ready = !tracker_hold_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intx_clear_q   <= 1'b0;
      intx_pending_q <= 1'b0;
    end else begin
      intx_clear_q <= hotplug_queue_intx_clear;
      if (hotplug_queue_intx_clear && !intx_clear_q) begin
        intx_pending_q <= 1'b1;
      end else if (synth_select && synth_is_intx) begin
        intx_pending_q <= 1'b0;
      end
    end
  end

  // Allocate indices for switch-built entries
  always_comb begin
    synth_alloc = '0;
    for (int entry = SYNTH_ENTRIES - 1; entry >= 0; entry--) begin
      if (synth_free_q[entry]) synth_alloc = SYNTH_W'(entry);
    end
  end

  assign synth_available = |synth_free_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      synth_free_q <= '1;
    end else if (synth_enqueue || synth_release != '0) begin
      for (int entry = 0; entry < SYNTH_ENTRIES; entry++) begin
        if (synth_release[entry]) begin
          synth_free_q[entry] <= 1'b1;
        end else if (synth_enqueue && synth_alloc == SYNTH_W'(entry)) begin
          synth_free_q[entry] <= 1'b0;
        end
      end
    end
  end

  // Alternate between switch-built entries and the ingress
  assign synth_pending = (tracker_hold_valid_q || intx_pending_q) && synth_available;
  assign queue_ingress_ready = !(synth_pending && synth_turn_q) && local_push_ready
      && !(BroadcastSlot && ingress_queue_valid && ingress_queue_desc.route == ROUTE_BROADCAST
           && !broadcast_room);
  assign ingress_take = ingress_queue_valid && queue_ingress_ready;
  assign synth_select = synth_pending && !ingress_take;
  assign synth_is_intx = intx_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      synth_turn_q <= 1'b0;
    end else if (ingress_take || synth_select) begin
      synth_turn_q <= ingress_take && synth_pending;
    end
  end

  // Build the switch-built descriptor
  always_comb begin
    synth_desc = '0;
    synth_desc.hdr_index = hdr_index_t'(HDR_ENTRIES) + hdr_index_t'(synth_alloc);
    synth_desc.route = ROUTE_PORT;
    synth_desc.rows = 6'd1;
    synth_desc.synthesized = 1'b1;
    if (synth_is_intx) begin
      synth_desc.egress = port_t'(UPSTREAM_PORT);
      synth_desc.tlp_class = CLASS_P;
      synth_desc.synth_status = CPL_SC;
      synth_desc.intx_op = INTX_CLEAR;
    end else begin
      synth_desc.egress = tracker_hold_q.egress;
      synth_desc.tlp_class = CLASS_CPL;
      synth_desc.synth_status = tracker_hold_q.status;
      synth_desc.cpl_info = tracker_hold_q.info;
    end
  end

  // Pick the list of the entry. Unsupported requests hold no storage here and
  // only leave their completion fields for the UR answer.
  always_comb begin
    entry_desc = ingress_take ? ingress_queue_desc : synth_desc;
    entry_to_port = entry_desc.route == ROUTE_PORT && entry_desc.egress < port_t'(NUM_PORTS)
        && entry_desc.egress != port_t'(SLOT) && entry_desc.tlp_class != tlp_class_e'(2'd3);
    entry_egress = entry_to_port ? PortIndexW'(entry_desc.egress) : '0;
    entry_broadcast = ingress_take && BroadcastSlot && ingress_queue_desc.route == ROUTE_BROADCAST;
    // An answer toward no other port cannot be sent and is dropped
    synth_enqueue = synth_select && entry_to_port;
    entry_valid = synth_enqueue || (ingress_take && (entry_to_port || entry_broadcast));
    local_push = ingress_take && ingress_queue_desc.route == ROUTE_UNSUPPORTED
        && ingress_queue_desc.tlp_class == CLASS_NP;
    entry_list = class_list(int'(entry_egress), entry_desc.tlp_class);
    entry_group = entry_to_port ? entry_egress : PortIndexW'(NUM_PORTS);
    entry_requester = synth_select ? tracker_hold_q.completer_id : entry_desc.cpl_info.requester_id;
  end

  // Register the entry before the lists. The posted stamp is picked after the
  // register, so that it counts a posted entry still in the register.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enqueue_valid <= 1'b0;
      broadcast_enqueue <= 1'b0;
      enqueue_synthesized <= 1'b0;
    end else begin
      enqueue_valid <= entry_valid;
      broadcast_enqueue <= entry_valid && entry_broadcast;
      enqueue_synthesized <= entry_valid && synth_select;
    end
  end

  for (genvar list = 0; list < NUM_LISTS; list++) begin : g_append
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        enqueue_append[list] <= 1'b0;
      end else begin
        enqueue_append[list] <= entry_valid && entry_to_port && entry_list == LIST_W'(list);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enqueue_desc <= '0;
      enqueue_to_port_q <= 1'b0;
      enqueue_egress_q <= '0;
      enqueue_requester_q <= '0;
    end else if (entry_valid) begin
      enqueue_desc <= entry_desc;
      enqueue_to_port_q <= entry_to_port;
      enqueue_egress_q <= entry_egress;
      enqueue_requester_q <= entry_requester;
    end
  end

  // Keep a copy of the entry for the lists of each egress, because one
  // register cannot drive the head registers of every list and both RAMs
  // within a cycle
  assign entry_copy = '{
          index: entry_desc.hdr_index,
          rows: entry_desc.rows,
          payload_dw: entry_desc.payload_dw,
          digest: entry_desc.digest,
          intx_op: entry_desc.intx_op,
          intx_pin: entry_desc.intx_pin,
          relaxed_order: entry_desc.relaxed_order,
          id_based_order: entry_desc.id_based_order,
          pass_posted: entry_desc.pass_posted,
          requester_id: entry_requester
      };

  for (genvar group = 0; group < Groups; group++) begin : g_group
    localparam int unsigned StampEgress = (group < NUM_PORTS) ? group : 0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        group_entry_q[group] <= '0;
      end else if (entry_valid && entry_group == PortIndexW'(group)) begin
        group_entry_q[group] <= entry_copy;
      end
    end

    // The stamp of a list entry is the posted count of its own egress
    always_comb begin
      enqueue_group_link[group].index = group_entry_q[group].index;
      enqueue_group_link[group].info.request.rows = group_entry_q[group].rows;
      enqueue_group_link[group].info.request.data_credits =
          payload_credits(group_entry_q[group].payload_dw, group_entry_q[group].digest);
      enqueue_group_link[group].info.request.intx_op = group_entry_q[group].intx_op;
      enqueue_group_link[group].info.request.intx_pin = group_entry_q[group].intx_pin;
      enqueue_group_link[group].info.order.stamp = posted_enqueue_count[StampEgress];
      enqueue_group_link[group].info.order.relaxed_order = group_entry_q[group].relaxed_order;
      enqueue_group_link[group].info.order.id_based_order = group_entry_q[group].id_based_order;
      enqueue_group_link[group].info.order.pass_posted = group_entry_q[group].pass_posted;
      enqueue_group_link[group].info.order.requester_id = group_entry_q[group].requester_id;
    end
  end

  // Build the list entry
  always_comb begin
    enqueue_index = enqueue_desc.hdr_index;
    enqueue_info.request.rows = enqueue_desc.rows;
    enqueue_info.request.data_credits =
        payload_credits(enqueue_desc.payload_dw, enqueue_desc.digest);
    enqueue_info.request.intx_op = enqueue_desc.intx_op;
    enqueue_info.request.intx_pin = enqueue_desc.intx_pin;
    enqueue_info.order.stamp = '0;
    for (int egress = 0; egress < NUM_PORTS; egress++) begin
      if (enqueue_egress_q == PortIndexW'(egress))
        enqueue_info.order.stamp = posted_enqueue_count[egress];
    end
    enqueue_info.order.relaxed_order = enqueue_desc.relaxed_order;
    enqueue_info.order.id_based_order = enqueue_desc.id_based_order;
    enqueue_info.order.pass_posted = enqueue_desc.pass_posted;
    enqueue_info.order.requester_id = enqueue_requester_q;

    posted_enqueue = '0;
    if (enqueue_valid && enqueue_to_port_q && enqueue_desc.tlp_class == CLASS_P) begin
      posted_enqueue[enqueue_egress_q] = 1'b1;
    end
  end

endmodule
