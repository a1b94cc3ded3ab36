// Egress TLP merge and transmit

module pza_egress_tx
  import pza_pkg::*;
  import pza_egress_pkg::*;
#(
    parameter int unsigned SLOT = 0,
    parameter int unsigned DW = slot_dw(SLOT),
    localparam int unsigned BITS = DW * DW_BITS,
    localparam int unsigned DW_INDEX_W = $clog2(DW),
    localparam int unsigned JOIN_DW = next_beat_dw(DW),
    localparam bit TRACKED = (SLOT != 0),
    localparam bit AGGREGATES = (SLOT == 0),
    localparam int unsigned COUNT_OPEN_W = 11,
    localparam int unsigned COUNT_BACKLOG_W = 12
) (
    input logic clk,
    input logic rst_n,
    input logic [5:0] beat_dw,

    // Port-down handling
    input  logic discard,
    input  logic link_lost,
    output logic idle,

    // Booked TLPs resolved, sent or not
    output logic [1:0] finish_count,

    // Staged packets from the crossbar
    input logic xbar_valid,
    input logic [BITS-1:0] xbar_data,
    input logic xbar_first,
    input logic xbar_last,
    input logic xbar_bad_end,
    input xbar_side_t xbar_side,
    output logic xbar_ready,
    input logic xbar_next_valid,
    input logic [JOIN_DW*DW_BITS-1:0] xbar_next_data,
    // The next packet's sideband is not read, because a packet of one beat is not
    // joined behind another and xbar_side gives the next packet in every other join.
    /* verilator lint_off UNUSEDSIGNAL */
    input xbar_side_t xbar_next_side,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic xbar_next_ready,

    // Booked local TLP
    input logic local_valid,
    input local_tlp_t local_tlp,
    output logic local_pop,

    // INTx decision of the upstream port, in transmit order
    output logic intx_decide_valid,
    output port_t intx_decide_source,
    output intx_op_e intx_decide_op,
    output logic [1:0] intx_decide_pin,
    input logic [INTX_WIRES-1:0] intx_send_wires,
    input logic intx_send_assert,
    input logic [15:0] intx_requester_id,
    input logic posted_room,

    // TLPs to the link layer
    output logic link_valid,
    output logic [BITS-1:0] link_data,
    output logic link_start,
    output logic [DW_INDEX_W-1:0] link_start_dw,
    output logic link_end,
    output logic [DW_INDEX_W-1:0] link_end_dw,
    output logic link_bad_end,
    output logic link_close,
    output logic link_close_bad,
    input logic link_ready,
    input logic link_pack,

    // Credit events
    output logic return_valid,
    output tlp_class_e return_class,
    output logic [2:0] return_hdr,
    output logic [DATA_CREDIT_W-1:0] return_data,
    output logic posted_start,
    output logic posted_nullified,

    // Tracker events
    output logic np_arrived,
    output logic tracker_alloc_valid,
    output logic tracker_release_valid,
    output cpl_info_t tracker_info,
    output port_t tracker_source,

    // Status
    output logic pme_turn_off_sent,
    output count_event_t count
);

  typedef enum logic [2:0] {
    TX_IDLE,
    TX_BODY,
    TX_TAIL,
    TX_DROP,
    TX_INTX,
    TX_HEAD
  } tx_state_e;

  typedef logic [DW-1:0][DW_BITS-1:0] beat_t;
  typedef logic [DW_INDEX_W:0] shift_t;

  tx_state_e state_q;
  tx_state_e state_next;

  // Output register
  logic out_valid_q;
  beat_t out_data_q;
  logic out_start_q;
  logic [DW_INDEX_W-1:0] out_start_dw_q;
  logic out_end_q;
  logic [DW_INDEX_W-1:0] out_end_dw_q;
  logic out_bad_q;
  logic out_close_q;
  logic out_close_bad_q;
  logic out_pme_q;
  logic out_free;
  logic load;
  beat_t load_data;
  logic load_start;
  logic [DW_INDEX_W-1:0] load_start_dw;
  logic load_end;
  logic [DW_INDEX_W-1:0] load_end_dw;
  logic load_bad;
  logic load_close;
  logic load_close_bad;
  logic load_pme;

  // Merge state
  beat_t carry_q;
  shift_t shift_q;
  logic hdr4_q;
  logic [10:0] payload_q;
  logic [DW_INDEX_W-1:0] tail_end_dw_q;
  logic tail_bad_q;
  logic [DW_INDEX_W-1:0] head_offset_q;
  logic alloc_q;
  cpl_info_t tracked_info_q;
  port_t tracked_source_q;
  logic [INTX_WIRES-1:0] intx_left_q;
  logic [INTX_WIRES-1:0] intx_left_next;
  logic intx_assert_q;
  logic take;
  tlp_class_e tlp_class_q;
  logic [DATA_CREDIT_W-1:0] data_credits_q;
  logic last_local_q;
  logic local_start;
  logic xbar_start;

  beat_t in_dw;
  tlp_hdr_t xbar_hdr;
  logic starting;
  logic hdr4;
  logic [10:0] payload;
  shift_t offset;
  shift_t shift;
  beat_t rotated;
  beat_t merged;
  beat_t tail_beat;
  logic [5:0] last_dw;
  logic [6:0] tlp_end;
  logic spill;
  logic [5:0] body_last_dw;
  logic [6:0] body_end;
  logic body_spill;
  logic [DW_INDEX_W-1:0] body_end_dw;
  logic tail_straddle;
  logic pack_next;
  shift_t header_dws;
  logic after_end_window;
  shift_t after_end_offset;
  logic [DW_INDEX_W-1:0] end_dw_here;
  logic [DW_INDEX_W-1:0] end_dw_tail;
  logic [JOIN_DW-1:0][DW_BITS-1:0] next_dw;
  logic next_hdr4;
  shift_t join_offset;
  shift_t join_shift;
  logic join_straddle;
  logic [6:0] join_room;
  logic join_next;
  logic join_take;
  logic next_one_beat;
  logic [6:0] next_end;
  logic next_close;
  beat_t join_rotated;
  beat_t join_merged;
  logic tracked_np;
  logic alloc;
  logic release_entry;
  logic xbar_posted;
  logic tlp_posted_q;
  logic xbar_pme;
  cpl_info_t xbar_info;
  tlp_class_e xbar_class;
  logic [DATA_CREDIT_W-1:0] xbar_data_credits;
  logic xbar_intx;
  logic [2:0] xbar_hdr_credits;

  beat_t local_beat;
  logic local_hdr4;
  logic local_data;
  logic [DW_INDEX_W-1:0] local_end_dw;
  tlp_class_e local_class;
  logic [DATA_CREDIT_W-1:0] local_data_credits;
  intx_op_e local_intx_op;
  logic local_intx;
  logic local_turn;
  shift_t local_offset;
  logic [6:0] local_end;
  logic local_close;
  logic local_pack;
  beat_t local_placed;
  beat_t local_carry;
  beat_t local_merged;
  logic local_spill;
  logic ending;
  logic [DW_INDEX_W-1:0] ending_dw;
  logic [1:0] intx_wire;
  beat_t intx_beat;
  logic [2:0] intx_count;
  logic [2:0] intx_booked;
  logic [2:0] intx_unused;
  logic intx_taken;

  // Message code check for the PME_Turn_Off report
  function automatic logic is_pme_turn_off(tlp_hdr_t hdr);
    return hdr_type(hdr) == {TYPE_MSG_BASE[4:3], MSG_ROUTE_BROADCAST} &&
        hdr_message_code(hdr) == MSG_PME_TURN_OFF;
  endfunction

  assign out_free = !out_valid_q || link_ready;
  assign xbar_pme = is_pme_turn_off(xbar_hdr);
  assign xbar_info = request_cpl_info(xbar_hdr);
  assign in_dw = xbar_data;
  assign starting = state_q == TX_IDLE || state_q == TX_TAIL || state_q == TX_HEAD;

  // Convert Type 1 configuration requests to Type 0
  always_comb begin
    xbar_hdr = xbar_side.hdr;
    if (xbar_side.convert_type0) begin
      xbar_hdr[0][24] = 1'b0;
    end
  end

  // Take what the booking debited from the crossing packet itself, because
  // packets of different sources cross in another order than they were booked
  assign xbar_start = xbar_valid && xbar_first;
  assign xbar_class = header_class(xbar_side.hdr);
  assign xbar_posted = xbar_class == CLASS_P;
  assign xbar_data_credits = payload_data_credits(xbar_side.payload_dw, hdr_td(xbar_side.hdr));
  assign xbar_intx = AGGREGATES && xbar_side.intx_op != INTX_NONE;
  assign xbar_hdr_credits = booked_hdr_credits(xbar_side.intx_op);
  assign tracked_np = TRACKED && xbar_class == CLASS_NP;

  assign hdr4 = starting ? hdr_is_4dw(xbar_hdr) : hdr4_q;
  assign payload = starting ? xbar_side.payload_dw : payload_q;

  // Open a start at DW 1 or 2 behind an end in the last two DWs of the beat being taken, for a
  // TLP that ends in that beat as well as one that runs on. The window comes from registers
  // only, because the offset steers the payload rotation.
  assign header_dws = hdr4 ? shift_t'(4) : shift_t'(3);
  assign after_end_window = state_q == TX_IDLE && link_pack && out_valid_q && out_end_q &&
      7'(out_end_dw_q) + 7'd2 >= 7'(beat_dw);
  assign after_end_offset = shift_t'(out_end_dw_q) + shift_t'(3) - shift_t'(beat_dw);

  // Place the header. In TX_HEAD the offset is still that of header DW 0 in the beat before.
  always_comb begin
    case (state_q)
      TX_TAIL: offset = shift_t'(tail_end_dw_q) + shift_t'(3);
      TX_HEAD: offset = shift_t'(head_offset_q);
      default: offset = after_end_window ? after_end_offset : '0;
    endcase
  end

  always_comb begin
    if (!starting) begin
      shift = shift_q;
    end else if (state_q == TX_HEAD) begin
      shift = offset + header_dws - shift_t'(beat_dw);
    end else begin
      shift = offset + header_dws;
    end
  end

  // Compare a tail start for both header sizes, so that the header size picks the result
  assign tail_straddle = hdr4 ? 7'(tail_end_dw_q) + 7'd7 > 7'(beat_dw) :
      7'(tail_end_dw_q) + 7'd6 > 7'(beat_dw);

  // Rotate the payload behind the header, the DWs past the beat carried to the next one
  always_comb begin
    for (int index = 0; index < DW; index++) begin
      logic [DW_INDEX_W-1:0] source;
      source = DW_INDEX_W'((index - int'(shift)) & (int'(beat_dw) - 1));
      rotated[index] = in_dw[source];
    end
  end

  always_comb begin
    for (int index = 0; index < DW; index++) begin
      logic [1:0] header_dw;
      header_dw = 2'(index - int'(offset));
      if (index >= int'(shift)) begin
        merged[index] = rotated[index];
      end else if (!starting) begin
        merged[index] = carry_q[index];
      end else if (state_q == TX_HEAD || index >= int'(offset)) begin
        merged[index] = xbar_hdr[header_dw];
      end else if (state_q == TX_TAIL && index <= int'(tail_end_dw_q)) begin
        merged[index] = carry_q[index];
      end else begin
        merged[index] = '0;
      end
      tail_beat[index] = (index <= int'(tail_end_dw_q)) ? carry_q[index] : '0;
    end
  end

  // Find where the TLP ends in the last beat
  function automatic logic [5:0] end_in_beat(logic [10:0] length, logic [5:0] width);
    logic [5:0] part;
    part = {1'b0, length[4:0]} & (width - 1'b1);
    return (part != '0) ? part : ((length == '0) ? 6'd0 : width);
  endfunction

  assign last_dw = end_in_beat(payload, beat_dw);
  assign tlp_end = 7'(last_dw) + 7'(shift);
  assign spill = tlp_end > 7'(beat_dw);
  assign end_dw_here = DW_INDEX_W'(tlp_end - 1'b1);
  assign end_dw_tail = DW_INDEX_W'(tlp_end - 7'(beat_dw) - 1'b1);

  // Find the same end for a body beat from registers alone. The body decisions then wait on
  // no sideband bit, because the sideband of a last beat already belongs to the next packet.
  assign body_last_dw = end_in_beat(payload_q, beat_dw);
  assign body_end = 7'(body_last_dw) + 7'(shift_q);
  assign body_spill = body_end > 7'(beat_dw);
  assign body_end_dw = DW_INDEX_W'(body_end - 1'b1);

  // Join the next packet's first beat, offered beside the last beat of this one, when this
  // packet ends in the beat. A next packet that ends in that first beat is closed there or in
  // the tail beat, so two TLPs resolve in the cycle. A tracked request is not joined behind a
  // bad end that frees a tracker entry, because both would report in the same cycle.
  assign next_dw = xbar_next_data;
  assign next_hdr4 = hdr_is_4dw(xbar_hdr);
  assign join_offset = shift_t'(body_end_dw) + shift_t'(3);
  assign join_shift = join_offset + (next_hdr4 ? shift_t'(4) : shift_t'(3));
  assign join_room = 7'(beat_dw) - 7'(join_offset);
  assign join_straddle = join_room < (next_hdr4 ? 7'd4 : 7'd3);
  assign join_next = beat_dw <= 6'(JOIN_DW) && state_q == TX_BODY && !link_lost && out_free &&
      xbar_valid && xbar_last && !body_spill && !(xbar_bad_end && alloc_q && tracked_np) &&
      xbar_next_valid && link_pack && !(local_valid && !last_local_q) && !discard && !xbar_intx &&
      join_offset < shift_t'(beat_dw);
  assign join_take = join_next && !join_straddle;
  assign next_one_beat = xbar_side.payload_dw <= 11'(beat_dw);
  assign next_end = 7'(join_shift) + 7'(xbar_side.payload_dw);
  assign next_close = next_end <= 7'(beat_dw);

  always_comb begin
    for (int index = 0; index < DW; index++) begin
      logic [DW_INDEX_W-1:0] source;
      logic [1:0] header_dw;
      source = DW_INDEX_W'((index - int'(join_shift)) & (int'(beat_dw) - 1));
      header_dw = 2'(index - int'(join_offset));
      join_rotated[index] = (int'(source) < JOIN_DW) ? next_dw[source] : '0;
      if (index <= int'(body_end_dw)) begin
        join_merged[index] = merged[index];
      end else if (index < int'(join_offset)) begin
        join_merged[index] = '0;
      end else if (index < int'(join_shift)) begin
        join_merged[index] = xbar_hdr[header_dw];
      end else begin
        join_merged[index] = join_rotated[index];
      end
    end
  end

  // Build a local TLP of one beat
  assign local_class = header_class(local_tlp.hdr);
  assign local_data_credits = DATA_CREDIT_W'(hdr_has_data(local_tlp.hdr));
  assign local_intx_op = AGGREGATES ? header_intx_op(local_tlp.hdr) : INTX_NONE;
  assign local_intx = local_intx_op != INTX_NONE;
  assign local_hdr4 = hdr_is_4dw(local_tlp.hdr);
  assign local_data = hdr_has_data(local_tlp.hdr);
  assign local_end_dw = DW_INDEX_W'((local_hdr4 ? 3 : 2) + int'(local_data));

  always_comb begin
    local_beat = '0;
    local_beat[3:0] = local_tlp.hdr;
    if (local_hdr4) begin
      local_beat[4] = local_tlp.data;
    end else begin
      local_beat[3] = local_tlp.data;
    end
  end

  // Place a local TLP at DW 0, behind a late end, or three DWs behind an end in this beat
  assign ending = state_q == TX_TAIL || state_q == TX_BODY && xbar_valid && xbar_last && !body_spill;
  assign ending_dw = (state_q == TX_TAIL) ? tail_end_dw_q : body_end_dw;

  always_comb begin
    if (state_q == TX_IDLE) begin
      local_offset = after_end_window ? after_end_offset : '0;
    end else begin
      local_offset = shift_t'(ending_dw) + shift_t'(3);
    end
  end
  assign local_end   = 7'(local_offset) + 7'(local_end_dw);
  assign local_close = local_end < 7'(beat_dw);

  always_comb begin
    for (int index = 0; index < DW; index++) begin
      logic [DW_INDEX_W-1:0] source;
      source = DW_INDEX_W'((index - int'(local_offset)) & (int'(beat_dw) - 1));
      local_placed[index] = (int'(source) < 5) ? local_beat[source] : '0;
      local_carry[index] = (index < int'(local_offset)) ? local_placed[index] : '0;
      if (index >= int'(local_offset)) begin
        local_merged[index] = local_placed[index];
      end else if (state_q != TX_IDLE && index <= int'(ending_dw)) begin
        local_merged[index] = (state_q == TX_TAIL) ? carry_q[index] : merged[index];
      end else begin
        local_merged[index] = '0;
      end
    end
  end

  // Pack a waiting local TLP behind the end, unless a crossed TLP has its turn
  assign local_pack = ending && link_pack && !link_lost && out_free && !discard &&
      local_valid && !local_intx && (state_q == TX_BODY || !xbar_start || !last_local_q) &&
      local_offset < shift_t'(beat_dw);
  assign local_spill = local_pack && !local_close;

  // Build the next INTx message
  always_comb begin
    intx_wire = 2'd0;
    for (int pin = INTX_WIRES - 1; pin >= 0; pin--) begin
      if (intx_left_q[pin]) begin
        intx_wire = 2'(pin);
      end
    end
    intx_beat = '0;
    intx_beat[3:0] = intx_header(intx_assert_q, intx_wire, intx_requester_id);
    intx_count = 3'(intx_left_q[0]) + 3'(intx_left_q[1]) + 3'(intx_left_q[2]) + 3'(intx_left_q[3]);
  end

  // Alternate local and crossed TLPs when both wait
  assign local_turn = local_valid && (!xbar_start || !last_local_q);

  // Decide an INTx message as it is taken, local or crossed, in transmit order
  assign intx_taken = state_q == TX_IDLE && !discard &&
      (local_turn ? local_intx : (xbar_start && xbar_intx));
  assign intx_decide_valid = AGGREGATES && intx_taken;
  assign intx_decide_source = local_turn ? port_t'(UPSTREAM_PORT) : xbar_side.source;
  assign intx_decide_op = local_turn ? local_intx_op : xbar_side.intx_op;
  assign intx_decide_pin = local_turn ? hdr_message_code(local_tlp.hdr) [1:0] : xbar_side.intx_pin;
  assign intx_booked = local_turn ? 3'd1 : xbar_hdr_credits;
  assign intx_unused = intx_booked - (3'(intx_send_wires[0]) + 3'(intx_send_wires[1])
      + 3'(intx_send_wires[2]) + 3'(intx_send_wires[3]));

  // Pack the next TLP into a tail, unless a local TLP has its turn
  assign pack_next = link_pack && xbar_start && !(local_valid && !last_local_q) && !discard
                   && !xbar_intx && offset < shift_t'(beat_dw);

  // Step through each booked TLP
  always_comb begin
    state_next = state_q;
    xbar_ready = 1'b0;
    xbar_next_ready = 1'b0;
    finish_count = 2'd0;
    local_pop = 1'b0;
    take = 1'b0;
    load = 1'b0;
    load_data = merged;
    load_start = 1'b0;
    load_start_dw = '0;
    load_end = 1'b0;
    load_end_dw = end_dw_here;
    load_bad = 1'b0;
    load_close = 1'b0;
    load_close_bad = 1'b0;
    load_pme = 1'b0;
    return_valid = 1'b0;
    return_class = tlp_class_q;
    return_hdr = 3'd1;
    return_data = data_credits_q;
    posted_start = 1'b0;
    posted_nullified = 1'b0;
    np_arrived = 1'b0;
    alloc = 1'b0;
    release_entry = 1'b0;
    intx_left_next = intx_left_q;

    case (state_q)
      TX_IDLE: begin
        if (local_turn) begin
          return_class = local_class;
          return_data  = local_data_credits;
          if (discard) begin
            local_pop = 1'b1;
            finish_count = 2'd1;
            return_valid = 1'b1;
          end else if (local_intx) begin
            local_pop = 1'b1;
            if (intx_send_wires == '0) begin
              finish_count = 2'd1;
              return_valid = 1'b1;
            end else begin
              intx_left_next = intx_send_wires;
              state_next = TX_INTX;
            end
          end else if (out_free) begin
            local_pop = 1'b1;
            finish_count = 2'd1;
            load = 1'b1;
            load_data = local_merged;
            load_start = 1'b1;
            load_start_dw = DW_INDEX_W'(local_offset);
            load_end = 1'b1;
            load_end_dw = DW_INDEX_W'(local_end);
            posted_start = local_class == CLASS_P;
          end
        end else if (xbar_start) begin
          return_class = xbar_class;
          return_data  = xbar_data_credits;
          if (discard) begin
            xbar_ready = 1'b1;
            np_arrived = tracked_np;
            alloc = tracked_np && !(xbar_last && xbar_bad_end);
            return_hdr = xbar_hdr_credits;
            if (xbar_last) begin
              finish_count = 2'd1;
              return_valid = 1'b1;
            end else begin
              state_next = TX_DROP;
            end
          end else if (xbar_intx) begin
            // Return at once the header credits the messages do not use
            xbar_ready   = 1'b1;
            return_hdr   = intx_unused;
            return_valid = intx_unused != '0;
            if (intx_send_wires == '0) begin
              finish_count = 2'd1;
            end else begin
              intx_left_next = intx_send_wires;
              state_next = TX_INTX;
            end
          end else if (out_free) begin
            xbar_ready = 1'b1;
            take = 1'b1;
            np_arrived = tracked_np;
            alloc = tracked_np && !(xbar_last && xbar_bad_end);
            load = 1'b1;
            load_start = 1'b1;
            load_start_dw = DW_INDEX_W'(offset);
            load_pme = xbar_pme;
            posted_start = xbar_posted;
            if (!xbar_last) begin
              state_next = TX_BODY;
            end else if (spill) begin
              finish_count = 2'd1;
              return_valid = xbar_bad_end;
              posted_nullified = xbar_bad_end && xbar_posted;
              state_next = TX_TAIL;
            end else begin
              load_end = 1'b1;
              load_bad = xbar_bad_end;
              finish_count = 2'd1;
              return_valid = xbar_bad_end;
              posted_nullified = xbar_bad_end && xbar_posted;
            end
          end
        end
      end

      TX_BODY: begin
        if (link_lost) begin
          state_next = TX_DROP;
        end else if (out_free && xbar_valid) begin
          xbar_ready = 1'b1;
          take = 1'b1;
          load = 1'b1;

          // Finish the TLP on its last beat
          if (xbar_last) begin
            finish_count = 2'd1;
            return_valid = xbar_bad_end;
            release_entry = xbar_bad_end && alloc_q;
            posted_nullified = xbar_bad_end && tlp_posted_q;
          end

          if (join_next) begin
            // End here and start the next packet behind the end
            load_data = join_merged;
            load_start = 1'b1;
            load_start_dw = DW_INDEX_W'(join_offset);
            load_end = 1'b1;
            load_bad = xbar_bad_end;
            state_next = TX_HEAD;
            if (join_take) begin
              xbar_next_ready = 1'b1;
              np_arrived = tracked_np;
              alloc = tracked_np;
              posted_start = xbar_posted;
              state_next = TX_BODY;
            end
            if (join_take && next_one_beat) begin
              // Resolve the next packet too, closing this one where the next one ends here
              finish_count = 2'd2;
              state_next   = TX_TAIL;
              if (next_close) begin
                load_close = 1'b1;
                load_close_bad = xbar_bad_end;
                load_end_dw = DW_INDEX_W'(next_end - 1'b1);
                load_bad = 1'b0;
                load_pme = xbar_pme;
                state_next = TX_IDLE;
              end
            end
          end else if (local_pack) begin
            // Start the local TLP behind the end, closing this one where the local one ends here
            local_pop = 1'b1;
            finish_count = 2'd2;
            load_data = local_merged;
            load_start = 1'b1;
            load_start_dw = DW_INDEX_W'(local_offset);
            load_end = 1'b1;
            load_bad = xbar_bad_end;
            posted_start = local_class == CLASS_P;
            state_next = TX_TAIL;
            if (local_close) begin
              load_close = 1'b1;
              load_close_bad = xbar_bad_end;
              load_end_dw = DW_INDEX_W'(local_end);
              load_bad = 1'b0;
              state_next = TX_IDLE;
            end
          end else if (xbar_last && body_spill) begin
            state_next = TX_TAIL;
          end else if (xbar_last) begin
            load_end   = 1'b1;
            load_bad   = xbar_bad_end;
            state_next = TX_IDLE;
          end
        end
      end

      // The TLP was resolved with its last row. The next crossed TLP joins its tail when it
      // starts within this beat, whether it ends there or runs on.
      TX_TAIL: begin
        if (link_lost) begin
          state_next = TX_IDLE;
        end else if (out_free) begin
          load = 1'b1;
          load_data = tail_beat;
          load_end = 1'b1;
          load_end_dw = tail_end_dw_q;
          load_bad = tail_bad_q;
          state_next = TX_IDLE;
          if (local_pack) begin
            // Start the local TLP behind the tail, closing the tail where the local one ends here
            local_pop = 1'b1;
            finish_count = 2'd1;
            load_data = local_merged;
            load_start = 1'b1;
            load_start_dw = DW_INDEX_W'(local_offset);
            posted_start = local_class == CLASS_P;
            state_next = TX_TAIL;
            if (local_close) begin
              load_close = 1'b1;
              load_close_bad = tail_bad_q;
              load_end_dw = DW_INDEX_W'(local_end);
              load_bad = 1'b0;
              state_next = TX_IDLE;
            end
          end else if (pack_next && tail_straddle) begin
            // Send the first header DWs with the tail and take the packet with the rest
            load_data = merged;
            load_start = 1'b1;
            load_start_dw = DW_INDEX_W'(offset);
            state_next = TX_HEAD;
          end else if (pack_next) begin
            xbar_ready = 1'b1;
            take = 1'b1;
            np_arrived = tracked_np;
            alloc = tracked_np && !(xbar_last && xbar_bad_end);
            load_data = merged;
            load_start = 1'b1;
            load_start_dw = DW_INDEX_W'(offset);
            posted_start = xbar_posted;
            return_class = xbar_class;
            return_data = xbar_data_credits;
            state_next = TX_BODY;
            if (xbar_last && spill) begin
              finish_count = 2'd1;
              return_valid = xbar_bad_end;
              posted_nullified = xbar_bad_end && xbar_posted;
              state_next = TX_TAIL;
            end else if (xbar_last) begin
              // Close the tail, the packed TLP ends in the same beat
              finish_count = 2'd1;
              return_valid = xbar_bad_end;
              posted_nullified = xbar_bad_end && xbar_posted;
              load_close = 1'b1;
              load_close_bad = tail_bad_q;
              load_end_dw = end_dw_here;
              load_bad = xbar_bad_end;
              load_pme = xbar_pme;
              state_next = TX_IDLE;
            end
          end
        end
      end

      TX_HEAD: begin
        return_class = xbar_class;
        return_data  = xbar_data_credits;
        if (link_lost) begin
          state_next = TX_IDLE;
        end else if (out_free && xbar_valid) begin
          xbar_ready = 1'b1;
          take = 1'b1;
          np_arrived = tracked_np;
          alloc = tracked_np && !(xbar_last && xbar_bad_end);
          load = 1'b1;
          load_pme = xbar_pme;
          posted_start = xbar_posted;
          if (!xbar_last) begin
            state_next = TX_BODY;
          end else if (spill) begin
            finish_count = 2'd1;
            return_valid = xbar_bad_end;
            posted_nullified = xbar_bad_end && xbar_posted;
            state_next = TX_TAIL;
          end else begin
            load_end = 1'b1;
            load_bad = xbar_bad_end;
            finish_count = 2'd1;
            return_valid = xbar_bad_end;
            posted_nullified = xbar_bad_end && xbar_posted;
            state_next = TX_IDLE;
          end
        end
      end

      TX_DROP: begin
        xbar_ready = 1'b1;
        if (xbar_valid && xbar_last) begin
          finish_count = 2'd1;
          return_valid = 1'b1;
          release_entry = xbar_bad_end && alloc_q;
          state_next = TX_IDLE;
        end
      end

      TX_INTX: begin
        return_class = CLASS_P;
        return_data  = '0;
        if (discard) begin
          finish_count = 2'd1;
          return_valid = 1'b1;
          return_hdr   = intx_count;
          state_next   = TX_IDLE;
        end else if (out_free && posted_room) begin
          load = 1'b1;
          load_data = intx_beat;
          load_start = 1'b1;
          load_end = 1'b1;
          load_end_dw = DW_INDEX_W'(3);
          posted_start = 1'b1;
          intx_left_next[intx_wire] = 1'b0;
          if (intx_count == 3'd1) begin
            finish_count = 2'd1;
            state_next   = TX_IDLE;
          end
        end
      end

      default: state_next = TX_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= TX_IDLE;
      intx_left_q <= '0;
    end else begin
      state_q <= state_next;
      intx_left_q <= intx_left_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intx_assert_q <= 1'b0;
    end else if (intx_taken) begin
      intx_assert_q <= intx_send_assert;
    end
  end

  // Note which source started the last TLP
  assign local_start = local_valid && local_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_local_q <= 1'b0;
    end else if (local_start || (starting && xbar_ready) || join_take) begin
      last_local_q <= local_start;
    end
  end

  // Keep what later beats of the TLP need
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_offset_q <= '0;
    end else if (state_q == TX_TAIL && state_next == TX_HEAD) begin
      head_offset_q <= DW_INDEX_W'(offset);
    end else if (join_next && !join_take) begin
      head_offset_q <= DW_INDEX_W'(join_offset);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_q <= '0;
      shift_q <= '0;
      hdr4_q <= 1'b0;
      payload_q <= '0;
      tail_end_dw_q <= '0;
      tail_bad_q <= 1'b0;
    end else if (join_take) begin
      carry_q <= join_rotated;
      shift_q <= join_shift;
      hdr4_q <= next_hdr4;
      payload_q <= xbar_side.payload_dw;
      tail_end_dw_q <= DW_INDEX_W'(next_end - 7'(beat_dw) - 1'b1);
      tail_bad_q <= 1'b0;
    end else if (local_spill) begin
      carry_q <= local_carry;
      tail_end_dw_q <= DW_INDEX_W'(local_end - 7'(beat_dw));
      tail_bad_q <= 1'b0;
    end else if (take) begin
      carry_q <= rotated;
      shift_q <= shift;
      hdr4_q <= hdr4;
      payload_q <= payload;
      tail_end_dw_q <= end_dw_tail;
      tail_bad_q <= xbar_bad_end;
    end
  end

  // Register the beat toward the link layer. The staged beat is withdrawn in
  // every state once the link is lost, because the link layer takes nothing
  // outside DL_Active and the beat would otherwise go out in the next session.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (link_lost) begin
      out_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= load;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_start_q <= 1'b0;
      out_start_dw_q <= '0;
      out_end_q <= 1'b0;
      out_end_dw_q <= '0;
      out_bad_q <= 1'b0;
      out_close_q <= 1'b0;
      out_close_bad_q <= 1'b0;
      out_pme_q <= 1'b0;
    end else if (out_free && load) begin
      out_start_q <= load_start;
      out_start_dw_q <= load_start_dw;
      out_end_q <= load_end;
      out_end_dw_q <= load_end_dw;
      out_bad_q <= load_bad;
      out_close_q <= load_close;
      out_close_bad_q <= load_close_bad;
      out_pme_q <= load_pme;
    end
  end

  always_ff @(posedge clk) begin
    if (out_free && load) begin
      out_data_q <= load_data;
    end
  end

  assign link_valid = out_valid_q;
  assign link_data = out_data_q;
  assign link_start = out_start_q;
  assign link_start_dw = out_start_dw_q;
  assign link_end = out_end_q;
  assign link_end_dw = out_end_dw_q;
  assign link_bad_end = out_bad_q;
  assign link_close = out_close_q;
  assign link_close_bad = out_close_bad_q;
  assign idle = state_q == TX_IDLE && !out_valid_q;

  // Report tracker allocation at the header and release at a bad end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_q <= 1'b0;
      tracked_info_q <= '0;
      tracked_source_q <= '0;
      tlp_class_q <= CLASS_P;
      tlp_posted_q <= 1'b0;
      data_credits_q <= '0;
    end else if ((starting && xbar_ready) || join_take) begin
      alloc_q <= alloc;
      tracked_info_q <= xbar_info;
      tracked_source_q <= xbar_side.source;
      tlp_class_q <= xbar_class;
      tlp_posted_q <= xbar_posted;
      data_credits_q <= xbar_data_credits;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracker_alloc_valid <= 1'b0;
      tracker_release_valid <= 1'b0;
      tracker_info <= '0;
      tracker_source <= '0;
    end else begin
      tracker_alloc_valid   <= alloc;
      tracker_release_valid <= release_entry;
      if (alloc) begin
        tracker_info   <= xbar_info;
        tracker_source <= xbar_side.source;
      end else if (release_entry) begin
        tracker_info   <= tracked_info_q;
        tracker_source <= tracked_source_q;
      end
    end
  end

  // Count TLPs and DWs handed to the link layer. The DWs of a TLP are held until its end
  // and dropped at a bad one, then paid out at most 63 a cycle.
  logic out_take;
  logic [5:0] start_dws;
  logic [5:0] end_dws;
  logic [COUNT_OPEN_W-1:0] open_dws_q;
  logic [COUNT_OPEN_W-1:0] ending_dws;
  logic [COUNT_BACKLOG_W-1:0] count_backlog_q;
  logic [COUNT_BACKLOG_W-1:0] backlog;
  logic start_after_end;
  logic [COUNT_OPEN_W-1:0] closing_dws;
  logic close_good;
  logic end_good;

  assign out_take = out_valid_q && link_ready;
  assign start_after_end = out_end_q && out_start_q && out_start_dw_q > out_end_dw_q;
  assign start_dws = beat_dw - 6'(out_start_dw_q);
  assign end_dws = 6'(out_end_dw_q) + 1'b1 - ((out_start_q && !start_after_end) ?
      6'(out_start_dw_q) : '0);
  assign ending_dws = ((out_start_q && !start_after_end) ? '0 : open_dws_q) + COUNT_OPEN_W'(end_dws);

  // Add the TLP closed three DWs before the start
  assign closing_dws = open_dws_q + COUNT_OPEN_W'(out_start_dw_q) - COUNT_OPEN_W'(2);
  assign close_good = out_take && out_close_q && !out_close_bad_q;
  assign end_good = out_take && out_end_q && !out_bad_q;
  assign backlog = count_backlog_q + (end_good ? COUNT_BACKLOG_W'(ending_dws) : '0) +
      (close_good ? COUNT_BACKLOG_W'(closing_dws) : '0);

  // Track the DWs of the open TLP
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_dws_q <= '0;
    end else if (out_take) begin
      if (out_start_q && (start_after_end || !out_end_q)) begin
        open_dws_q <= COUNT_OPEN_W'(start_dws);
      end else if (out_end_q) begin
        open_dws_q <= '0;
      end else begin
        open_dws_q <= open_dws_q + COUNT_OPEN_W'(beat_dw);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
      count_backlog_q <= '0;
      pme_turn_off_sent <= 1'b0;
    end else begin
      count.tlps <= 4'(end_good) + 4'(close_good);
      count.dws <= (backlog > COUNT_BACKLOG_W'(63)) ? 6'd63 : backlog[5:0];
      count_backlog_q <= (backlog > COUNT_BACKLOG_W'(63)) ? backlog - COUNT_BACKLOG_W'(63) : '0;
      pme_turn_off_sent <= end_good && out_pme_q;
    end
  end

endmodule
