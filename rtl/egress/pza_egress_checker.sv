// Egress transaction layer checker

module pza_egress_checker
  import pza_pkg::*;
  import pza_egress_pkg::*;
#(
    parameter int unsigned DW = 32,
    parameter int unsigned DW_INDEX_W = 5
) (
    input logic clk,
    input logic rst_n,
    input logic link_lost,
    input logic egress_link_valid,
    input logic [DW*DW_BITS-1:0] egress_link_data,
    input logic egress_link_start,
    input logic [DW_INDEX_W-1:0] egress_link_start_dw,
    input logic egress_link_end,
    input logic [DW_INDEX_W-1:0] egress_link_end_dw,
    input logic egress_link_bad_end,
    input logic egress_link_close,
    input logic egress_link_close_bad,
    input logic link_egress_ready,
    input fc_credit_set_t link_egress_fc_limit,
    input logic link_egress_fc_valid,
    input logic [NUM_CLASSES-1:0] egress_sched_class_open,
    input logic local_request,
    input logic sched_egress_local_accept,
    input logic book_valid,
    input tlp_class_e book_class,
    input logic [BOOKED_W-1:0] booked_q,
    input logic [1:0] finish_count,
    input logic xbar_egress_discard_valid,
    input logic egress_xbar_ready,
    input logic xbar_egress_valid,
    input logic xbar_egress_first,
    input logic xbar_egress_last,
    input logic xbar_egress_next_valid,
    input logic egress_xbar_next_ready,
    // Only the INTx operation and payload size of the sideband are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input xbar_side_t xbar_egress_side,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic aggregates,
    input logic egress_tracker_alloc_valid,
    input logic egress_tracker_release_valid,
    input logic egress_hotplug_stopped
);

  logic in_tlp_q;
  logic accepted;
  logic packed_start;
  logic behind_end;
  tlp_hdr_t start_hdr;
  tlp_class_e start_class;
  logic [DATA_CREDIT_W-1:0] start_data;
  logic [HDR_CREDIT_W-1:0] sent_hdr_q[NUM_CLASSES];
  logic [DATA_CREDIT_W-1:0] sent_data_q[NUM_CLASSES];
  tlp_class_e tlp_class_q;
  logic [DATA_CREDIT_W-1:0] tlp_data_q;

  assign accepted = egress_link_valid && link_egress_ready;
  assign packed_start = egress_link_start && egress_link_end &&
      egress_link_start_dw > egress_link_end_dw;
  assign behind_end = packed_start || egress_link_close;
  always_comb begin
    for (int index = 0; index < 4; index++) begin
      start_hdr[index] = '0;
      for (int dw = 0; dw < int'(DW); dw++) begin
        if (dw == int'(egress_link_start_dw) + index)
          start_hdr[index] = egress_link_data[dw*DW_BITS+:DW_BITS];
      end
    end
  end
  assign start_class = header_class(start_hdr);
  assign start_data = hdr_has_data(
      start_hdr
  ) ? (DATA_CREDIT_W'(hdr_length(
      start_hdr
  )) + DATA_CREDIT_W'(3)) >> 2 : '0;

  // Hold an offered beat until taken, unless the link is lost
  a_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_link_valid && !link_egress_ready && !link_lost |=>
      egress_link_valid && $stable(
      egress_link_data
  ) && $stable(
      egress_link_start
  ) && $stable(
      egress_link_end
  ) && $stable(
      egress_link_end_dw
  ) && $stable(
      egress_link_bad_end
  ) && $stable(
      egress_link_close
  ) && $stable(
      egress_link_close_bad
  ));

  // Frame TLPs with no gap between start and end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_tlp_q <= 1'b0;
    end else if (link_lost && !egress_link_valid) begin
      in_tlp_q <= 1'b0;
    end else if (accepted) begin
      in_tlp_q <= egress_link_start ? !(egress_link_end && !packed_start) : !egress_link_end;
    end
  end

  a_start_framed :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_link_valid |-> egress_link_start == (!in_tlp_q || behind_end));

  // Close the open TLP three DWs before a start whose TLP ends in the same beat
  a_close_form :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_link_valid && egress_link_close |->
      in_tlp_q && egress_link_start && egress_link_end &&
      egress_link_end_dw >= egress_link_start_dw && egress_link_start_dw >= DW_INDEX_W'(3));

  a_close_bad_with_close :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_link_valid && egress_link_close_bad |-> egress_link_close);

  c_close :
  cover property (@(posedge clk) disable iff (!rst_n) accepted && egress_link_close);

  c_close_bad :
  cover property (@(posedge clk) disable iff (!rst_n) accepted && egress_link_close_bad);

  c_late_start_ends :
  cover property (@(posedge clk) disable iff (!rst_n)
      accepted && egress_link_start && egress_link_start_dw != '0 &&
      egress_link_start_dw < DW_INDEX_W'(3) && egress_link_end && !egress_link_close);

  c_two_resolved :
  cover property (@(posedge clk) disable iff (!rst_n) finish_count == 2'd2);

  a_packed_after_two :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_link_valid && packed_start |-> egress_link_start_dw == egress_link_end_dw + DW_INDEX_W'(3));

  // Allow a gap inside a TLP only after a cycle with no staged beat. The link layer
  // queues beats ahead of its PHY, so at a narrower trained width it takes a
  // cut-through TLP faster than its source fills the staging, and the wire itself
  // is checked for gaps in the link layer.
  a_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_tlp_q && !link_lost && !egress_link_valid |-> $past(
      !xbar_egress_valid || link_lost
  ));

  c_gap_in_tlp :
  cover property (@(posedge clk) disable iff (!rst_n) in_tlp_q && !link_lost && !egress_link_valid);

  a_bad_with_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_link_valid && egress_link_bad_end |-> egress_link_end);

  // Never send beyond the partner's credits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tlp_class_q <= CLASS_P;
      tlp_data_q  <= '0;
    end else if (accepted && egress_link_start) begin
      tlp_class_q <= start_class;
      tlp_data_q  <= start_data;
    end
  end

  for (genvar index = 0; index < NUM_CLASSES; index++) begin : g_class
    logic start_here;
    logic nullified_here;
    logic closed_bad_here;
    logic [HDR_CREDIT_W-1:0] hdr_left;
    logic [DATA_CREDIT_W-1:0] data_left;

    assign start_here = accepted && egress_link_start && start_class == tlp_class_e'(index);
    assign nullified_here = accepted && egress_link_end && egress_link_bad_end &&
        (egress_link_start && !packed_start ? start_class : tlp_class_q) == tlp_class_e'(index);
    assign closed_bad_here = accepted && egress_link_close && egress_link_close_bad &&
        tlp_class_q == tlp_class_e'(index);
    assign hdr_left = link_egress_fc_limit[index].hdr - sent_hdr_q[index] - 1'b1;
    assign data_left = link_egress_fc_limit[index].data - sent_data_q[index] - start_data;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sent_hdr_q[index]  <= '0;
        sent_data_q[index] <= '0;
      end else if (!link_egress_fc_valid) begin
        sent_hdr_q[index]  <= '0;
        sent_data_q[index] <= '0;
      end else begin
        sent_hdr_q[index] <= sent_hdr_q[index] + HDR_CREDIT_W'(start_here) -
            HDR_CREDIT_W'(nullified_here) - HDR_CREDIT_W'(closed_bad_here);
        sent_data_q[index] <= sent_data_q[index] + (start_here ? start_data : '0) -
            (nullified_here ? (egress_link_start && !packed_start ? start_data : tlp_data_q) : '0) -
            (closed_bad_here ? tlp_data_q : '0);
      end
    end

    a_header_credit :
    assert property (@(posedge clk) disable iff (!rst_n)
        start_here && !link_egress_fc_limit[index].hdr_infinite |->
        link_egress_fc_valid && !hdr_left[HDR_CREDIT_W-1]);

    a_data_credit :
    assert property (@(posedge clk) disable iff (!rst_n)
        start_here && !link_egress_fc_limit[index].data_infinite |->
        link_egress_fc_valid && !data_left[DATA_CREDIT_W-1]);

    // Book only classes that were open
    a_booked_open :
    assert property (@(posedge clk) disable iff (!rst_n)
        book_valid && book_class == tlp_class_e'(index) |->
        egress_sched_class_open[index] || $past(
        egress_sched_class_open[index]
    ));
  end

  // Scheduler and local queue handshakes
  a_accept_requested :
  assert property (@(posedge clk) disable iff (!rst_n) sched_egress_local_accept |-> $past(
      local_request
  ));

  // Every packet taken or discarded was booked, and the count never wraps
  a_booked_room :
  assert property (@(posedge clk) disable iff (!rst_n) book_valid |-> booked_q != '1);

  a_resolved_booked :
  assert property (@(posedge clk) disable iff (!rst_n)
      finish_count != '0 || xbar_egress_discard_valid |->
      BOOKED_W'(finish_count) + BOOKED_W'(xbar_egress_discard_valid) <= booked_q);

  a_xbar_take_booked :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_xbar_ready && xbar_egress_valid && xbar_egress_first |-> booked_q != '0);

  // Join a next packet only with the last beat of the one before, both booked
  a_next_take_booked :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_xbar_next_ready && xbar_egress_next_valid |->
      egress_xbar_ready && xbar_egress_valid && xbar_egress_last && booked_q > BOOKED_W'(1));

  // An INTx message crosses as one header-only beat to the upstream egress
  a_intx_one_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      xbar_egress_valid && xbar_egress_first && xbar_egress_side.intx_op != INTX_NONE |->
      aggregates && xbar_egress_last && xbar_egress_side.payload_dw == '0);

  // Tracker pulses share one ID field
  a_tracker_one_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(egress_tracker_alloc_valid && egress_tracker_release_valid));

  a_stopped_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_hotplug_stopped |-> !egress_link_valid);

endmodule

bind pza_egress pza_egress_checker #(
    .DW        (DW),
    .DW_INDEX_W(DW_INDEX_W)
) u_checker (
    .clk                         (clk),
    .rst_n                       (rst_n),
    .link_lost                   (link_lost),
    .egress_link_valid           (egress_link_valid),
    .egress_link_data            (egress_link_data),
    .egress_link_start           (egress_link_start),
    .egress_link_start_dw        (egress_link_start_dw),
    .egress_link_end             (egress_link_end),
    .egress_link_end_dw          (egress_link_end_dw),
    .egress_link_bad_end         (egress_link_bad_end),
    .egress_link_close           (egress_link_close),
    .egress_link_close_bad       (egress_link_close_bad),
    .link_egress_ready           (link_egress_ready),
    .link_egress_fc_limit        (link_egress_fc_limit),
    .link_egress_fc_valid        (link_egress_fc_valid),
    .egress_sched_class_open     (egress_sched_class_open),
    .local_request               (egress_sched_local_req.valid),
    .sched_egress_local_accept   (sched_egress_local_accept),
    .book_valid                  (sched_book.valid),
    .book_class                  (sched_book.tlp_class),
    .booked_q                    (booked_q),
    .finish_count                (finish_count),
    .xbar_egress_discard_valid   (xbar_egress_discard_valid),
    .egress_xbar_ready           (egress_xbar_ready),
    .xbar_egress_valid           (xbar_egress_valid),
    .xbar_egress_first           (xbar_egress_first),
    .xbar_egress_last            (xbar_egress_last),
    .xbar_egress_next_valid      (xbar_egress_next_valid),
    .egress_xbar_next_ready      (egress_xbar_next_ready),
    .xbar_egress_side            (xbar_egress_side),
    .aggregates                  (AGGREGATES),
    .egress_tracker_alloc_valid  (egress_tracker_alloc_valid),
    .egress_tracker_release_valid(egress_tracker_release_valid),
    .egress_hotplug_stopped      (egress_hotplug_stopped)
);
