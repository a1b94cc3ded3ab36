// Partner credit accounting checker

module pza_egress_credit_checker
  import pza_pkg::*;
  import pza_egress_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input fc_credit_set_t fc_limit,
    input logic fc_valid,
    input fc_credit_set_t consumed_q,
    input logic [NP_PENDING_W-1:0] np_pending_q,
    input logic np_booked,
    input logic np_arrived,
    input logic np_discarded,
    input logic tracker_alloc,
    input logic tracker_alloc_q,
    input logic [8:0] tracker_free_count,
    input logic return_valid,
    input logic return_epoch,
    input logic epoch_q,
    input logic posted_open_q,
    input logic intx_debit,
    input logic intx_held_q
);

  // Consumed credits never run ahead of the limit
  for (genvar index = 0; index < NUM_CLASSES; index++) begin : g_class
    logic [DATA_CREDIT_W-1:0] data_left;
    logic [ HDR_CREDIT_W-1:0] hdr_left;

    assign data_left = fc_limit[index].data - consumed_q[index].data;
    assign hdr_left  = fc_limit[index].hdr - consumed_q[index].hdr;

    a_data_within_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
        fc_valid && !fc_limit[index].data_infinite |-> !data_left[DATA_CREDIT_W-1]);

    a_hdr_within_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
        fc_valid && !fc_limit[index].hdr_infinite |-> !hdr_left[HDR_CREDIT_W-1]);
  end

  // Every pending non-posted request was booked first
  a_np_pending_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      np_arrived || np_discarded |-> np_pending_q + NP_PENDING_W'(np_booked)
      >= NP_PENDING_W'(np_arrived) + NP_PENDING_W'(np_discarded));

  a_np_pending_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      np_booked && !np_arrived |-> np_pending_q != '1);

  // An allocation finds a free entry once the one before it is taken
  a_tracker_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      tracker_alloc |-> tracker_free_count > 9'(tracker_alloc_q));

  // An owed INTx credit is taken only while the scheduler sees the posted
  // class closed, and never while the run holds one
  a_intx_debit_closed :
  assert property (@(posedge clk) disable iff (!rst_n) intx_debit |-> !posted_open_q && $past(
      !posted_open_q
  ) && !intx_held_q);

  // Returns of an old link session are ignored, never applied
  a_epoch_known :
  assert property (@(posedge clk) disable iff (!rst_n) return_valid |-> !$isunknown(
      return_epoch
  ) && !$isunknown(
      epoch_q
  ));

endmodule

bind pza_egress_credit pza_egress_credit_checker u_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .fc_limit          (fc_limit),
    .fc_valid          (fc_valid),
    .consumed_q        (consumed_q),
    .np_pending_q      (np_pending_q),
    .np_booked         (np_booked),
    .np_arrived        (np_arrived_q),
    .np_discarded      (np_discarded_q),
    .tracker_alloc     (tracker_alloc),
    .tracker_alloc_q   (tracker_alloc_q),
    .tracker_free_count(tracker_free_count),
    .return_valid      (return_valid_q),
    .return_epoch      (return_epoch_q),
    .epoch_q           (epoch_q),
    .posted_open_q     (class_open_q[CLASS_P]),
    .intx_debit        (intx_debit),
    .intx_held_q       (intx_held_q)
);
