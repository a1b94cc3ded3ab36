// Latency split monitor

// Stamps every booking with the cycle its request first became eligible and the cycle its first
// beat leaves the egress, and hands the record to the environment. Bookings of one egress are
// transmitted in booking order, so each TLP start on the transmit stream closes the oldest booking.
module pza_dv_latency_monitor
  import pza_pkg::*;
  import pza_dv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input longint cycle,
    input sched_req_t [NUM_PORTS-1:0][NUM_PORTS-1:0] queue_sched_req,
    input sched_req_t [NUM_PORTS-1:0] egress_sched_local_req,
    input sched_book_t [NUM_PORTS-1:0] sched_book,
    input port_mask_t slot_tx_valid,
    input port_mask_t slot_tx_ready,
    input logic [NUM_PORTS-1:0][MAX_DW-1:0] slot_tx_tlp_start
);
  localparam int unsigned REQUESTERS = NUM_PORTS + 1;

  longint eligible_since[REQUESTERS][NUM_PORTS][NUM_CLASSES];
  latency_record_t booked[NUM_PORTS][$];
  longint offered_since[NUM_PORTS];

  initial begin
    foreach (eligible_since[i, e, c]) eligible_since[i][e][c] = -1;
    foreach (offered_since[e]) offered_since[e] = -1;
  end

  // Read the request of one requester to one egress
  function automatic sched_req_t request_of(int requester, int egress);
    return requester == NUM_PORTS ? egress_sched_local_req[egress] :
        queue_sched_req[requester][egress];
  endfunction

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      foreach (eligible_since[i, e, c]) eligible_since[i][e][c] = -1;
      foreach (booked[e]) booked[e].delete();
      foreach (offered_since[e]) offered_since[e] = -1;
      foreach (latency_requested[e]) latency_requested[e] = '0;
      foreach (latency_open_bookings[e]) latency_open_bookings[e] = 0;
      foreach (latency_oldest_requester[e]) latency_oldest_requester[e] = -1;
    end else begin
      for (int egress = 0; egress < NUM_PORTS; egress++) begin
        int open_bookings;

        // Take each booking with the eligibility of its requester's head
        if (sched_book[egress].valid === 1'b1 && int'(sched_book[egress].requester) < REQUESTERS &&
            int'(sched_book[egress].tlp_class) < NUM_CLASSES) begin
          latency_record_t record;
          int requester;
          int tlp_class;
          requester = int'(sched_book[egress].requester);
          tlp_class = int'(sched_book[egress].tlp_class);
          record.requester = requester;
          record.egress = egress;
          record.tlp_class = tlp_class;
          record.eligible = eligible_since[requester][egress][tlp_class] < 0 ? cycle :
              eligible_since[requester][egress][tlp_class];
          record.booked = cycle;
          record.egress_first = -1;
          record.consumed = sched_book[egress].intx_op != INTX_NONE;
          booked[egress].push_back(record);
          eligible_since[requester][egress][tlp_class] = -1;
        end else if (sched_book[egress].valid === 1'b1) begin
          latency_unmatched_bookings++;
        end

        // Open the eligibility of heads that request without a booking this cycle
        latency_requested[egress] = '0;
        for (int requester = 0; requester < REQUESTERS; requester++) begin
          sched_req_t request;
          int tlp_class;
          request   = request_of(requester, egress);
          tlp_class = int'(request.tlp_class);
          if (request.valid !== 1'b1 || tlp_class >= NUM_CLASSES) continue;
          latency_requested[egress][tlp_class] = 1'b1;
          if (sched_book[egress].valid === 1'b1 && int'(sched_book[egress].requester) == requester &&
              int'(sched_book[egress].tlp_class) == tlp_class)
            continue;
          if (eligible_since[requester][egress][tlp_class] < 0)
            eligible_since[requester][egress][tlp_class] = cycle;
        end

        // Close the oldest booking on each TLP start that leaves
        if (slot_tx_valid[egress] === 1'b1 && slot_tx_tlp_start[egress] != '0 &&
            offered_since[egress] < 0)
          offered_since[egress] = cycle;
        if (slot_tx_valid[egress] === 1'b1 && slot_tx_ready[egress] === 1'b1 &&
            slot_tx_tlp_start[egress] != '0) begin
          latency_record_t record;

          // Skip INTx bookings, which may be consumed without a transmission
          while (booked[egress].size() > 0 && booked[egress][0].consumed)
          void'(booked[egress].pop_front());
          if (booked[egress].size() == 0) begin
            latency_unmatched_starts++;
          end else begin
            record = booked[egress].pop_front();
            record.egress_first = offered_since[egress];
            latency_records.push_back(record);
          end
          offered_since[egress] = -1;
        end

        // Count the bookings still to be sent and name the oldest
        open_bookings = 0;
        latency_oldest_requester[egress] = -1;
        foreach (booked[egress][k]) begin
          if (booked[egress][k].consumed) continue;
          if (open_bookings == 0) begin
            latency_oldest_requester[egress] = booked[egress][k].requester;
            latency_oldest_class[egress] = booked[egress][k].tlp_class;
          end
          open_bookings++;
        end
        latency_open_bookings[egress] = open_bookings;
      end
    end
  end
endmodule

bind pza_tb pza_dv_latency_monitor latency_monitor (
    .clk(clk),
    .rst_n(rst_n),
    .cycle(cycle),
    .queue_sched_req(dut.queue_sched_req),
    .egress_sched_local_req(dut.egress_sched_local_req),
    .sched_book(dut.sched_book),
    .slot_tx_valid(dut.slot_tx_valid),
    .slot_tx_ready(dut.slot_tx_ready),
    .slot_tx_tlp_start(dut.slot_tx_tlp_start)
);
