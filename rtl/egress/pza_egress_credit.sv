// Partner credit accounting

module pza_egress_credit
  import pza_pkg::*;
  import pza_egress_pkg::*;
#(
    parameter bit TRACKED = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Partner limits
    input fc_credit_set_t fc_limit,
    input logic fc_valid,
    input logic port_down,

    // Debit at booking, return of TLPs not sent and of takes the crossbar discarded
    input logic debit_valid,
    input tlp_class_e debit_class,
    input logic [2:0] debit_hdr,
    input logic [DATA_CREDIT_W-1:0] debit_data,
    input logic return_valid,
    input tlp_class_e return_class,
    input logic [2:0] return_hdr,
    input logic [DATA_CREDIT_W-1:0] return_data,
    input logic discard_valid,
    input tlp_class_e discard_class,
    input logic [DATA_CREDIT_W-1:0] discard_data,
    input logic return_epoch,
    output logic epoch,

    // Posted headers on the link, for switch messages sent without a booking
    input  logic posted_start,
    input  logic posted_nullified,
    output logic posted_room,

    // Non-posted requests waiting for a tracker entry
    input logic np_booked,
    input logic np_arrived,
    input logic np_discarded,
    input logic tracker_alloc,
    input logic [8:0] tracker_free_count,

    // Published to the scheduler
    output fc_credit_set_t credit,
    output logic [NUM_CLASSES-1:0] class_open
);

  // Available count of a modular counter, zero when consumed runs ahead
  function automatic logic [DATA_CREDIT_W-1:0] room_of(logic [DATA_CREDIT_W-1:0] difference,
                                                       int unsigned width);
    logic negative;
    negative = difference[width-1] && (difference & ((1 << (width - 1)) - 1)) != '0;
    return negative ? '0 : difference;
  endfunction

  fc_credit_set_t consumed_q;
  fc_credit_set_t credit_q;
  logic [NUM_CLASSES-1:0] class_open_q;
  logic fc_valid_q;
  logic epoch_q;
  logic [HDR_CREDIT_W-1:0] posted_sent_q;
  logic [HDR_CREDIT_W-1:0] posted_left;
  logic return_valid_q;
  tlp_class_e return_class_q;
  logic [2:0] return_hdr_q;
  logic [DATA_CREDIT_W-1:0] return_data_q;
  logic return_epoch_q;
  logic discard_valid_q;
  tlp_class_e discard_class_q;
  logic [DATA_CREDIT_W-1:0] discard_data_q;
  logic return_current;
  logic discard_current;
  logic [NUM_CLASSES-1:0][HDR_CREDIT_W-1:0] return_hdr_sum_q;
  logic [NUM_CLASSES-1:0][DATA_CREDIT_W-1:0] return_data_sum_q;
  logic np_discarded_q;
  logic posted_start_q;
  logic posted_nullified_q;
  logic np_arrived_q;
  logic [NP_PENDING_W-1:0] np_pending_q;
  logic [NP_PENDING_W-1:0] np_pending_next;
  logic tracker_alloc_q;
  logic [9:0] tracker_room;
  logic [9:0] np_claimed;
  logic np_open;
  logic posted_link_room;
  logic [1:0] intx_owed_q;
  logic intx_held_q;
  logic [1:0] intx_settle_q;
  logic intx_debit_q;
  logic intx_run;
  logic intx_take;
  logic intx_debit;
  logic tx_return_valid;
  logic [2:0] tx_return_hdr;

  // A clear marker that lowers k wires holds only the credit it was booked
  // with, so the transmit path reports 1 - k unused credits, which wraps to 5
  // to 7 for two to four wires. Such a report starts a run that owes k - 1
  // credits. A return during the run is its discard at port-down, and only
  // the credit the run holds goes back.
  assign intx_run = intx_owed_q != '0 || intx_held_q;
  assign intx_take = !intx_run && return_valid && return_class == CLASS_P && return_hdr[2]
      && return_hdr[1:0] != '0;
  assign tx_return_valid = return_valid && !intx_take && (!intx_run || intx_held_q);
  assign tx_return_hdr = intx_run ? 3'(intx_held_q) : return_hdr;

  // Take one owed credit once the scheduler has seen the posted class closed
  // for two cycles, so every booking it made is in the count, and only while
  // no credit is held, so the run never holds more than one
  assign intx_debit = intx_owed_q != '0 && !intx_held_q && intx_settle_q == 2'd2 && fc_valid
      && (credit_q[CLASS_P].hdr_infinite || credit_q[CLASS_P].hdr != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intx_owed_q <= '0;
      intx_held_q <= 1'b0;
    end else if (!fc_valid || (intx_run && return_valid)) begin
      intx_owed_q <= '0;
      intx_held_q <= 1'b0;
    end else if (intx_take) begin
      intx_owed_q <= 2'(3'd0 - return_hdr);
      intx_held_q <= 1'b1;
    end else if (intx_debit) begin
      intx_owed_q <= intx_owed_q - 1'b1;
      intx_held_q <= 1'b1;
    end else if (posted_start) begin
      intx_held_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intx_settle_q <= '0;
      intx_debit_q  <= 1'b0;
    end else begin
      intx_settle_q <= (intx_owed_q == '0) ? 2'd0 :
          ((intx_settle_q == 2'd2) ? 2'd2 : intx_settle_q + 1'b1);
      intx_debit_q <= intx_debit;
    end
  end

  // Apply returns and sent TLPs a cycle late, and returns a second cycle later
  // once the two sources are summed per class. They depend on the crossbar
  // sideband, which arrives too late to pass through the credit sums in the
  // same cycle. A late return only holds credits back.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_valid_q <= 1'b0;
      return_class_q <= CLASS_P;
      return_hdr_q <= '0;
      return_data_q <= '0;
      return_epoch_q <= 1'b0;
      discard_valid_q <= 1'b0;
      discard_class_q <= CLASS_P;
      discard_data_q <= '0;
      posted_start_q <= 1'b0;
      posted_nullified_q <= 1'b0;
      np_arrived_q <= 1'b0;
      np_discarded_q <= 1'b0;
    end else begin
      return_valid_q <= tx_return_valid;
      return_class_q <= return_class;
      return_hdr_q <= tx_return_hdr;
      return_data_q <= return_data;
      return_epoch_q <= return_epoch;
      discard_valid_q <= discard_valid;
      discard_class_q <= discard_class;
      discard_data_q <= discard_data;
      posted_start_q <= fc_valid && posted_start;
      posted_nullified_q <= fc_valid && posted_nullified;
      np_arrived_q <= np_arrived;
      np_discarded_q <= np_discarded;
    end
  end

  // Keep a return only within the session that booked it. The epoch flips a
  // cycle after the limits become valid, so a return seen in that cycle is
  // dropped as well.
  assign return_current  = return_valid_q && return_epoch_q == epoch_q && fc_valid_q;
  assign discard_current = discard_valid_q && return_epoch_q == epoch_q && fc_valid_q;

  // Sum both returns per class, a discarded take counting one header
  for (genvar index = 0; index < NUM_CLASSES; index++) begin : g_return
    logic return_here;
    logic discard_here;

    assign return_here  = return_current && return_class_q == tlp_class_e'(index);
    assign discard_here = discard_current && discard_class_q == tlp_class_e'(index);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        return_hdr_sum_q[index]  <= '0;
        return_data_sum_q[index] <= '0;
      end else begin
        return_hdr_sum_q[index] <= (return_here ? HDR_CREDIT_W'(return_hdr_q) : '0)
            + HDR_CREDIT_W'(discard_here);
        return_data_sum_q[index] <= (return_here ? return_data_q : '0)
            + (discard_here ? discard_data_q : '0);
      end
    end
  end

  // Count consumed credits per class, cleared while the limits are invalid
  for (genvar index = 0; index < NUM_CLASSES; index++) begin : g_class
    logic [ HDR_CREDIT_W-1:0] hdr_debit;
    logic [ HDR_CREDIT_W-1:0] hdr_return;
    logic [DATA_CREDIT_W-1:0] data_debit;
    logic [DATA_CREDIT_W-1:0] data_return;
    logic [ HDR_CREDIT_W-1:0] hdr_next;
    logic [DATA_CREDIT_W-1:0] data_next;
    logic [ HDR_CREDIT_W-1:0] hdr_room;
    logic [DATA_CREDIT_W-1:0] data_room;

    assign hdr_debit = ((debit_valid && debit_class == tlp_class_e'(index)) ?
        HDR_CREDIT_W'(debit_hdr) : '0) + HDR_CREDIT_W'(intx_debit && tlp_class_e'(index) == CLASS_P);
    assign data_debit = (debit_valid && debit_class == tlp_class_e'(index)) ? debit_data : '0;
    assign hdr_return = return_hdr_sum_q[index];
    assign data_return = return_data_sum_q[index];
    assign hdr_next = consumed_q[index].hdr + hdr_debit - hdr_return;
    assign data_next = consumed_q[index].data + data_debit - data_return;

    // One sum of four terms, so a single carry chain
    assign hdr_room = fc_limit[index].hdr - consumed_q[index].hdr - hdr_debit + hdr_return;
    assign data_room = fc_limit[index].data - consumed_q[index].data - data_debit + data_return;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        consumed_q[index] <= '0;
        credit_q[index]   <= '0;
      end else if (!fc_valid) begin
        consumed_q[index] <= '0;
        credit_q[index]   <= '0;
      end else begin
        consumed_q[index] <= '{
            hdr_infinite: 1'b0,
            data_infinite: 1'b0,
            hdr: hdr_next,
            data: data_next
        };
        credit_q[index] <= '{
            hdr_infinite: fc_limit[index].hdr_infinite,
            data_infinite: fc_limit[index].data_infinite,
            hdr: HDR_CREDIT_W'(room_of(DATA_CREDIT_W'(hdr_room), HDR_CREDIT_W)),
            data: room_of(data_room, DATA_CREDIT_W)
        };
      end
    end
  end

  // Start a new epoch each time the limits become valid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fc_valid_q <= 1'b0;
      epoch_q <= 1'b0;
    end else begin
      fc_valid_q <= fc_valid;
      epoch_q <= epoch_q ^ (fc_valid && !fc_valid_q);
    end
  end

  assign epoch = epoch_q;

  // Count posted headers actually sent, the last cycle's still held apart
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      posted_sent_q <= '0;
    end else if (!fc_valid || posted_start_q != posted_nullified_q) begin
      posted_sent_q <= !fc_valid ? '0 :
          (posted_start_q ? posted_sent_q + 1'b1 : posted_sent_q - 1'b1);
    end
  end

  assign posted_left = fc_limit[CLASS_P].hdr - posted_sent_q - HDR_CREDIT_W'(posted_start_q)
      + HDR_CREDIT_W'(posted_nullified_q);
  assign posted_link_room = fc_limit[CLASS_P].hdr_infinite || (posted_left != '0 && room_of(
      DATA_CREDIT_W'(posted_left), HDR_CREDIT_W
  ) != '0);

  // Send a message of a run only with the credit it holds
  assign posted_room = posted_link_room && (!intx_run || intx_held_q);

  // Count a request as pending until the cycle after it arrives, then as an
  // allocation in flight for the two cycles before the free count shows it.
  // The scheduler may book one more request whenever it saw the class open,
  // so an entry is kept for it only then, which leaves the last entry usable.
  assign np_pending_next = np_pending_q + NP_PENDING_W'(np_booked) - NP_PENDING_W'(np_arrived_q)
      - NP_PENDING_W'(np_discarded_q);
  assign tracker_room = {1'b0, tracker_free_count} - 10'(tracker_alloc) - 10'(tracker_alloc_q);
  assign np_claimed = 10'(np_pending_next) + 10'(class_open_q[CLASS_NP]);
  assign np_open = !TRACKED || (!tracker_room[9] && tracker_room > np_claimed);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      np_pending_q <= '0;
      tracker_alloc_q <= 1'b0;
    end else begin
      np_pending_q <= np_pending_next;
      tracker_alloc_q <= tracker_alloc;
    end
  end

  // Open classes only on a live link. The posted class stays closed while a
  // run owes credits and for one cycle after each is taken, until the
  // scheduler's estimate shows it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_open_q <= '0;
    end else begin
      class_open_q[CLASS_P]   <= fc_valid && !port_down && intx_owed_q == '0 && !intx_debit_q;
      class_open_q[CLASS_NP]  <= fc_valid && !port_down && np_open;
      class_open_q[CLASS_CPL] <= fc_valid && !port_down;
    end
  end

  assign credit = credit_q;
  assign class_open = class_open_q;

endmodule
