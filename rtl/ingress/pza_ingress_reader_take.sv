// Receive buffer reader bookings and takes

module pza_ingress_reader_take
  import pza_pkg::*;
  import pza_ingress_pkg::*;
#(
    parameter int unsigned SLOT = 0,
    parameter int unsigned HEADER_INDEX_W = 10,
    localparam int unsigned READER_BOOKINGS = slot_bookings(SLOT) - handover_bookings(SLOT),
    localparam int unsigned CANDIDATES = READER_BOOKINGS + 1,
    localparam int unsigned CANDIDATE_W = $clog2(CANDIDATES),
    localparam int unsigned COUNT_W = $clog2(READER_BOOKINGS + 1)
) (
    input logic clk,
    input logic rst_n,

    // Bookings handed over by the ordering queue, in accept order
    input  logic  queue_ingress_xfer_valid,
    input  desc_t queue_ingress_xfer_desc,
    output logic  ingress_queue_xfer_ready,
    output logic  ingress_queue_xfer_lead,

    // End status, for the hold of a cut-through packet
    input end_status_t [2**HEADER_INDEX_W-1:0] end_status,
    input bandwidth_t source_bandwidth,

    // Takes toward the crossbar outputs
    output xbar_take_t ingress_xbar_take,
    input logic xbar_ingress_take_accept,
    input xbar_pending_t [NUM_PORTS-1:0] xbar_ingress_pending,

    // Rows of accepted takes still ahead of the crossbar
    input logic row_move,
    input logic output_moved_last,

    // Job intake: a take enters the reader as a job, which is dropped in the
    // next cycle unless the take was accepted
    output logic  take_candidate,
    output desc_t take_desc,
    input  logic  take_allowed,
    output logic  take_accepted,
    output logic  bookings_waiting,
    output logic  takes_ahead
);

  // Cycles from a take to its first row at the crossbar input while the reader
  // is idle: the header read, which overlaps the accept, the group row fetch and
  // the payload read.
  localparam int unsigned READER_LEAD = 7;
  localparam int unsigned WAIT_LIMIT = 16;
  localparam int unsigned WAIT_W = $clog2(WAIT_LIMIT + 1);
  localparam int unsigned AHEAD_W = 10;

  typedef struct packed {
    desc_t desc;
    logic  stored;
  } booking_t;

  booking_t [READER_BOOKINGS-1:0] booking_q;
  logic [READER_BOOKINGS-1:0] booking_valid_q;
  port_t [READER_BOOKINGS-1:0] booking_egress;
  logic [COUNT_W-1:0] booking_count_q;

  // Take in flight, resolved by the accept in the next cycle
  logic take_valid_q;
  logic [CANDIDATE_W-1:0] take_index_q;

  assign take_accepted = take_valid_q && xbar_ingress_take_accept;

  // Hand-over
  logic transfer_room;
  logic handover_take;

  assign ingress_queue_xfer_ready = transfer_room;
  assign handover_take = queue_ingress_xfer_valid && transfer_room;
  assign bookings_waiting = (booking_count_q != '0);

  // Row period of this port against the crossbar row rate, as a shift. A rate
  // between two powers of two rounds the period up, so the hold never runs short.
  localparam bandwidth_t ROW_BANDWIDTH = bandwidth_t'(1024);
  logic [3:0] row_shift_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_shift_q <= '0;
    end else begin
      row_shift_q <= 4'd10;
      for (int shift = 10; shift >= 0; shift--) begin
        if ((21'(source_bandwidth) << shift) >= 21'(ROW_BANDWIDTH)) row_shift_q <= 4'(shift);
      end
    end
  end

  // Rows accepted and not yet crossed. A packet that ends bad crosses fewer
  // rows than booked, so the count restarts whenever no accepted packet is left.
  logic [AHEAD_W-1:0] rows_ahead_q;
  logic [COUNT_W-1:0] packets_ahead_q;
  logic [COUNT_W-1:0] packets_ahead_next;
  logic [5:0] accepted_rows;

  assign takes_ahead = (packets_ahead_q != '0);
  assign packets_ahead_next = packets_ahead_q + COUNT_W'(take_accepted) -
      COUNT_W'(output_moved_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_ahead_q <= '0;
      packets_ahead_q <= '0;
    end else begin
      packets_ahead_q <= packets_ahead_next;
      if (packets_ahead_next == '0) begin
        rows_ahead_q <= '0;
      end else if (take_accepted || row_move) begin
        rows_ahead_q <= rows_ahead_q + AHEAD_W'(take_accepted ? accepted_rows : 6'd0) -
            AHEAD_W'(row_move && rows_ahead_q != '0);
      end
    end
  end

  // Outputs that free within the lead, or any output once bookings have
  // waited too long. The override keeps a reader with a short lead from
  // starving behind readers that keep an output full.
  logic [WAIT_W-1:0] wait_q;
  logic [NUM_PORTS-1:0] output_near;

  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      output_near[port] = (AHEAD_W + 1)'(xbar_ingress_pending[port]) <=
          (AHEAD_W + 1)'(rows_ahead_q) + (AHEAD_W + 1)'(READER_LEAD) ||
          wait_q == WAIT_W'(WAIT_LIMIT);
    end
  end

  // Offer the booking handed over in this cycle beside the stored ones, as the
  // newest, so that an idle reader takes it without a cycle in the store
  booking_t handed;
  booking_t [CANDIDATES-1:0] candidate;
  logic [CANDIDATES-1:0] candidate_valid;

  always_comb begin
    handed.desc   = queue_ingress_xfer_desc;
    handed.stored = !queue_ingress_xfer_desc.cut_through || queue_ingress_xfer_desc.synthesized;
  end

  assign candidate = {handed, booking_q};
  assign candidate_valid = {handover_take, booking_valid_q};

  // Oldest booking of each egress, both as if the take in flight was accepted
  // and as if it was refused. The accept then only selects between the two.
  logic [CANDIDATES-1:0] eligible_accepted;
  logic [CANDIDATES-1:0] eligible_refused;

  always_comb begin
    for (int unsigned entry = 0; entry < CANDIDATES; entry++) begin
      logic older_accepted;
      logic older_refused;
      logic in_flight;
      logic near;
      older_accepted = 1'b0;
      older_refused = 1'b0;
      near = 1'b0;
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (candidate[entry].desc.egress == port_t'(port)) near = output_near[port];
      end
      for (int unsigned older = 0; older < entry; older++) begin
        if (booking_valid_q[older] && booking_egress[older] == candidate[entry].desc.egress) begin
          older_refused = 1'b1;
          if (!(take_valid_q && take_index_q == CANDIDATE_W'(older))) older_accepted = 1'b1;
        end
      end
      in_flight = take_valid_q && take_index_q == CANDIDATE_W'(entry);
      eligible_accepted[entry] = candidate_valid[entry] && !in_flight && !older_accepted && near;
      eligible_refused[entry] = candidate_valid[entry] && !in_flight && !older_refused && near;
    end
  end

  // Select with a mux over the entries that exist, because the index range is
  // wider than the candidates
  function automatic booking_t candidate_at(booking_t [CANDIDATES-1:0] entries,
                                            logic [CANDIDATE_W-1:0] index);
    booking_t selected;
    selected = '0;
    for (int unsigned entry = 0; entry < CANDIDATES; entry++) begin
      if (index == CANDIDATE_W'(entry)) selected = entries[entry];
    end
    return selected;
  endfunction

  // Pick the oldest of each set
  function automatic logic [CANDIDATE_W-1:0] oldest(logic [CANDIDATES-1:0] eligible);
    logic [CANDIDATE_W-1:0] index;
    index = '0;
    for (int entry = int'(CANDIDATES) - 1; entry >= 0; entry--) begin
      if (eligible[entry]) index = CANDIDATE_W'(entry);
    end
    return index;
  endfunction

  function automatic xbar_take_t take_of(booking_t booking, logic [3:0] shift);
    xbar_take_t take;
    logic [TAKE_HOLD_W+9:0] hold;
    logic [11:0] credits;
    take = '0;
    take.egress = booking.desc.egress;
    take.rows = booking.desc.rows;
    hold = (TAKE_HOLD_W + 10)'(booking.desc.rows);
    if (!booking.stored) hold = hold << shift;
    take.hold = (hold > (TAKE_HOLD_W + 10)'(2 ** TAKE_HOLD_W - 1)) ? '1 : TAKE_HOLD_W'(hold);
    take.tlp_class = booking.desc.tlp_class;
    credits = (12'(booking.desc.payload_dw) - 12'(booking.desc.digest) + 12'd3) >> 2;
    take.data_credits = DATA_CREDIT_W'(credits);
    return take;
  endfunction

  logic [CANDIDATE_W-1:0] index_accepted;
  logic [CANDIDATE_W-1:0] index_refused;
  xbar_take_t take_if_accepted;
  xbar_take_t take_if_refused;
  logic [CANDIDATE_W-1:0] take_index;

  assign index_accepted = oldest(eligible_accepted);
  assign index_refused  = oldest(eligible_refused);

  always_comb begin
    take_if_accepted = take_of(candidate_at(candidate, index_accepted), row_shift_q);
    take_if_accepted.valid = (eligible_accepted != '0);
    take_if_refused = take_of(candidate_at(candidate, index_refused), row_shift_q);
    take_if_refused.valid = (eligible_refused != '0);
  end

  // Select by the registered accept, the only late input of the take. The
  // reader decides to take a job without it, from either set.
  assign take_candidate = take_if_accepted.valid || take_if_refused.valid;

  always_comb begin
    if (take_accepted) begin
      ingress_xbar_take = take_if_accepted;
      take_index = index_accepted;
    end else begin
      ingress_xbar_take = take_if_refused;
      take_index = index_refused;
    end
    ingress_xbar_take.valid = ingress_xbar_take.valid && take_allowed;
    take_desc = candidate_at(candidate, take_index).desc;
  end

  // Count cycles in which bookings wait and none is taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (ingress_xbar_take.valid || !bookings_waiting) begin
      wait_q <= '0;
    end else if (wait_q != WAIT_W'(WAIT_LIMIT)) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  // Remove the accepted booking and close the gap, then append the hand-over
  logic [CANDIDATE_W-1:0] removed_index;
  logic [COUNT_W-1:0] kept_count;
  booking_t [READER_BOOKINGS-1:0] booking_next;
  logic [READER_BOOKINGS-1:0] booking_valid_next;

  assign removed_index = take_index_q;
  assign kept_count = booking_count_q - COUNT_W'(take_accepted);
  assign accepted_rows = candidate_at(candidate, removed_index).desc.rows;

  always_comb begin
    for (int unsigned entry = 0; entry < READER_BOOKINGS; entry++) begin
      if (take_accepted && CANDIDATE_W'(entry) >= removed_index && entry + 1 < READER_BOOKINGS) begin
        booking_next[entry] = booking_q[entry+1];
        booking_valid_next[entry] = booking_valid_q[entry+1];
      end else if (take_accepted && CANDIDATE_W'(entry) >= removed_index) begin
        booking_next[entry] = booking_q[entry];
        booking_valid_next[entry] = 1'b0;
      end else begin
        booking_next[entry] = booking_q[entry];
        booking_valid_next[entry] = booking_valid_q[entry];
      end
      if (handover_take && COUNT_W'(entry) == kept_count) begin
        booking_next[entry] = handed;
        booking_valid_next[entry] = 1'b1;
      end
      if (!booking_next[entry].stored &&
          end_status[HEADER_INDEX_W'(booking_next[entry].desc.hdr_index)].done) begin
        booking_next[entry].stored = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      booking_valid_q <= '0;
      booking_count_q <= '0;
    end else begin
      booking_valid_q <= booking_valid_next;
      booking_count_q <= kept_count + COUNT_W'(handover_take);
    end
  end

  always_ff @(posedge clk) begin
    booking_q <= booking_next;
  end

  for (genvar entry = 0; entry < READER_BOOKINGS; entry++) begin : g_egress
    assign booking_egress[entry] = booking_q[entry].desc.egress;
  end

  // Keep the take in flight, at its place after the gap closes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_valid_q <= 1'b0;
      take_index_q <= '0;
    end else begin
      take_valid_q <= ingress_xbar_take.valid;
      if (take_index == CANDIDATE_W'(READER_BOOKINGS)) begin
        take_index_q <= kept_count;
      end else begin
        take_index_q <= take_index - CANDIDATE_W'(take_accepted && take_index > removed_index);
      end
    end
  end

  // Count transfers taken and not yet crossed, and remember the last one
  logic [COUNT_W-1:0] crossing_q;
  logic [COUNT_W-1:0] crossing_next;
  logic [HEADER_INDEX_W-1:0] tail_index_q;
  logic handover_done;
  logic tail_synthesized_q;
  logic tail_stored;
  logic tail_stored_next;

  assign crossing_next = crossing_q + COUNT_W'(handover_take) - COUNT_W'(output_moved_last);
  assign transfer_room = crossing_q < COUNT_W'(READER_BOOKINGS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crossing_q <= '0;
    end else if (handover_take != output_moved_last) begin
      crossing_q <= crossing_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_index_q <= '0;
      tail_synthesized_q <= 1'b1;
    end else if (handover_take) begin
      tail_index_q <= HEADER_INDEX_W'(queue_ingress_xfer_desc.hdr_index);
      tail_synthesized_q <= queue_ingress_xfer_desc.synthesized;
    end
  end

  assign tail_stored   = tail_synthesized_q || end_status[tail_index_q].done;
  assign handover_done = end_status[HEADER_INDEX_W'(queue_ingress_xfer_desc.hdr_index)].done;

  // Look at the transfer being taken, so the lead does not wait a cycle for it
  always_comb begin
    tail_stored_next = tail_stored;
    if (handover_take) begin
      tail_stored_next = queue_ingress_xfer_desc.synthesized || handover_done;
    end
  end

  // Raise the lead while the newest transfer is stored and none waits untaken.
  // The queue and the reader each bound their own share of the bookings, so
  // the lead carries no count. A transfer left waiting may be cut-through.
  logic lead_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_q <= 1'b1;
    end else begin
      lead_q <= (crossing_next == '0 || tail_stored_next) &&
          (!queue_ingress_xfer_valid || handover_take);
    end
  end

  // Drop the lead for a transfer taken in this cycle that is not yet stored
  assign ingress_queue_xfer_lead = lead_q && !(handover_take && !tail_stored_next);

endmodule
