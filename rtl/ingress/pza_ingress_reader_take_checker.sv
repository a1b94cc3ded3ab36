// Receive buffer reader take checker

module pza_ingress_reader_take_checker
  import pza_pkg::*;
  import pza_ingress_pkg::*;
#(
    parameter int unsigned READER_BOOKINGS = 2,
    localparam int unsigned CANDIDATE_W = $clog2(READER_BOOKINGS + 1),
    localparam int unsigned COUNT_W = $clog2(READER_BOOKINGS + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic handover_take,
    input logic [COUNT_W-1:0] crossing,
    input logic output_moved_last,
    input logic [READER_BOOKINGS-1:0] booking_valid,
    input port_t [READER_BOOKINGS-1:0] booking_egress,
    input logic [COUNT_W-1:0] booking_count,
    input logic take_valid_q,
    input logic [CANDIDATE_W-1:0] take_index_q,
    input logic take_accepted,
    input logic [CANDIDATE_W-1:0] take_index,
    input port_t handover_egress,
    input logic take_offered,
    input port_t take_egress,
    input logic xbar_ingress_take_accept
);

  // Find the taken booking, and older bookings of its egress that stay behind
  logic  older_kept;
  logic  taken_valid;
  port_t taken_egress;

  always_comb begin
    older_kept   = 1'b0;
    taken_valid  = 1'b0;
    taken_egress = '0;
    for (int unsigned entry = 0; entry < READER_BOOKINGS; entry++) begin
      if (CANDIDATE_W'(entry) == take_index) begin
        taken_valid  = booking_valid[entry];
        taken_egress = booking_egress[entry];
      end
      if (CANDIDATE_W'(entry) < take_index && booking_valid[entry] &&
          booking_egress[entry] == take_egress &&
          !(take_accepted && take_index_q == CANDIDATE_W'(entry))) begin
        older_kept = 1'b1;
      end
    end
  end

  // Remember the egress of the take in flight
  port_t flight_egress_q;

  always_ff @(posedge clk) begin
    flight_egress_q <= take_egress;
  end

  // Take handshake
  a_accept_follows_take :
  assert property (@(posedge clk) disable iff (!rst_n) xbar_ingress_take_accept |-> take_valid_q);

  a_take_of_booking :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_offered && take_index < CANDIDATE_W'(READER_BOOKINGS) |->
      taken_valid && taken_egress == take_egress);

  a_take_of_handover :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_offered && take_index >= CANDIDATE_W'(READER_BOOKINGS) |->
      handover_take && take_index == CANDIDATE_W'(READER_BOOKINGS) &&
      handover_egress == take_egress);

  a_refused_other_egress :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_valid_q && !xbar_ingress_take_accept && take_offered |->
      take_egress != flight_egress_q);

  a_take_not_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_offered && take_valid_q && !xbar_ingress_take_accept |->
      take_index != take_index_q);

  // Each egress is taken in accept order
  a_oldest_of_egress :
  assert property (@(posedge clk) disable iff (!rst_n) take_offered |-> !older_kept);

  // Bookings stay within the reader's share
  if (READER_BOOKINGS < 2 ** COUNT_W - 1) begin : g_bookings_bound
    a_bookings_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        booking_count <= COUNT_W'(READER_BOOKINGS));
  end

  a_bookings_counted :
  assert property (@(posedge clk) disable iff (!rst_n) COUNT_W'($countones(
      booking_valid
  )) == booking_count);

  a_bookings_packed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (booking_valid & (booking_valid + 1'b1)) == '0);

  // The reader holds its own share of the bookings
  if (READER_BOOKINGS < 2 ** COUNT_W - 1) begin : g_reader_bookings
    a_reader_bookings :
    assert property (@(posedge clk) disable iff (!rst_n) crossing <= COUNT_W'(READER_BOOKINGS));
  end

  a_take_with_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      handover_take |-> crossing < COUNT_W'(READER_BOOKINGS));

  // Every crossed packet was taken as a transfer
  a_crossed_was_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      output_moved_last |-> crossing != '0 || handover_take);

  a_handover_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      handover_take |-> booking_count - COUNT_W'(take_accepted) < COUNT_W'(READER_BOOKINGS));

endmodule

bind pza_ingress_reader_take pza_ingress_reader_take_checker #(
    .READER_BOOKINGS(READER_BOOKINGS)
) u_take_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .handover_take           (handover_take),
    .crossing                (crossing_q),
    .output_moved_last       (output_moved_last),
    .booking_valid           (booking_valid_q),
    .booking_egress          (booking_egress),
    .booking_count           (booking_count_q),
    .take_valid_q            (take_valid_q),
    .take_index_q            (take_index_q),
    .take_accepted           (take_accepted),
    .take_index              (take_index),
    .handover_egress         (queue_ingress_xfer_desc.egress),
    .take_offered            (ingress_xbar_take.valid),
    .take_egress             (ingress_xbar_take.egress),
    .xbar_ingress_take_accept(xbar_ingress_take_accept)
);
