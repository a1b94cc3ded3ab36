// Egress tree with credit hold

module pza_sched_egress
  import pza_pkg::*;
#(
    parameter int unsigned EGRESS = 0,
    parameter int unsigned ROWS_CAPACITY = 12,
    parameter int unsigned BOOK_TO_CREDIT = 2,
    parameter int unsigned BOOK_TO_ROWS = 2,
    parameter int unsigned HDR_W = HDR_CREDIT_W,
    parameter int unsigned DATA_W = DATA_CREDIT_W,
    parameter int unsigned MAX_REQUEST_CREDITS = 256,
    localparam int unsigned RowsW = 6,
    localparam int unsigned RequesterW = $clog2(NUM_REQUESTERS)
) (
    input logic clk,
    input logic rst_n,

    // Requests of the nine ingresses and the local queue
    input sched_req_t [NUM_REQUESTERS-1:0] request,
    input logic [NUM_REQUESTERS-1:0] request_blocked,

    // Egress state
    input fc_credit_set_t egress_sched_credit,
    input logic [NUM_CLASSES-1:0] class_open,
    input logic [4:0] xbar_sched_rows_free,
    input logic port_down,

    // Clear-to-send and the requester that used it
    output logic [NUM_REQUESTERS-1:0] clear_to_send,
    input  logic [NUM_REQUESTERS-1:0] accept,

    // Booking of the last cycle
    output sched_book_t book_q
);

  logic [NUM_CLASSES-1:0] credit_hdr_infinite_q;
  logic [NUM_CLASSES-1:0] credit_data_infinite_q;
  logic [NUM_CLASSES-1:0][HDR_W-1:0] credit_hdr_avail_q;
  logic [NUM_CLASSES-1:0][DATA_W-1:0] credit_data_avail_q;
  logic [NUM_CLASSES-1:0] egress_hdr_infinite;
  logic [NUM_CLASSES-1:0] egress_data_infinite;
  logic [NUM_CLASSES-1:0][HDR_W-1:0] egress_hdr;
  logic [NUM_CLASSES-1:0][DATA_W-1:0] egress_data;
  logic [RowsW-1:0] credit_rows_avail_q;
  logic [RowsW-1:0] book_rows_q;

  logic [2:0] book_hdr;
  logic [NUM_CLASSES-1:0][2:0] class_hdr_booked;
  logic [NUM_CLASSES-1:0] class_booked;
  logic [NUM_CLASSES-1:0] class_data_plenty;
  logic [RowsW:0] rows_booked;
  logic [NUM_CLASSES-1:0] class_hdr_single_ok;
  logic [RowsW:0] rows_room;
  logic rows_room_short;
  logic rows_room_capacity;
  logic [NUM_REQUESTERS-1:0] request_valid;
  logic [NUM_REQUESTERS-1:0] request_fits;
  logic [NUM_REQUESTERS-1:0] request_covered;
  logic [NUM_REQUESTERS-1:0] request_rows_ok;
  logic [NUM_REQUESTERS-1:0] request_hold_ok;
  logic [NUM_REQUESTERS-1:0] tree_request;
  logic [NUM_REQUESTERS-1:0] tree_grant;
  logic [NUM_REQUESTERS-1:0][RowsW-1:0] request_rows;
  logic tree_advance;

  logic [NUM_CLASSES-1:0] hold_valid_q;
  logic [NUM_CLASSES-1:0][RequesterW-1:0] hold_requester_q;
  logic [NUM_CLASSES-1:0] hold_fit_q;

  sched_book_t book_next;
  logic [RowsW-1:0] book_rows_next;

  // Estimate credits and rows a cycle ahead
  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_published
    assign egress_hdr_infinite[class_index] = egress_sched_credit[class_index].hdr_infinite;
    assign egress_data_infinite[class_index] = egress_sched_credit[class_index].data_infinite;
    assign egress_hdr[class_index] = egress_sched_credit[class_index].hdr[HDR_W-1:0];
    assign egress_data[class_index] = egress_sched_credit[class_index].data[DATA_W-1:0];
  end

  pza_sched_credit #(
      .BOOK_TO_CREDIT(BOOK_TO_CREDIT),
      .BOOK_TO_ROWS  (BOOK_TO_ROWS),
      .HDR_W         (HDR_W),
      .DATA_W        (DATA_W)
  ) u_credit (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .egress_hdr_infinite   (egress_hdr_infinite),
      .egress_data_infinite  (egress_data_infinite),
      .egress_hdr            (egress_hdr),
      .egress_data           (egress_data),
      .xbar_sched_rows_free  (xbar_sched_rows_free),
      .book_valid            (book_q.valid),
      .book_class            (book_q.tlp_class),
      .book_hdr              (book_hdr),
      .book_data             (book_q.data_credits[DATA_W-1:0]),
      .book_rows             (book_rows_q),
      .credit_hdr_infinite_q (credit_hdr_infinite_q),
      .credit_data_infinite_q(credit_data_infinite_q),
      .credit_hdr_avail_q    (credit_hdr_avail_q),
      .credit_data_avail_q   (credit_data_avail_q),
      .credit_rows_avail_q   (credit_rows_avail_q)
  );

  // Book one header credit for every TLP, an INTx clear marker included
  assign book_hdr = 3'd1;

  // Add the booking the estimate does not hold yet
  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_class
    logic booked_here;

    assign booked_here = book_q.valid && book_q.tlp_class == tlp_class_e'(class_index);
    assign class_hdr_booked[class_index] = booked_here ? book_hdr : '0;
    assign class_booked[class_index] = booked_here;

    // Compare the header credits ahead of the request, which then only selects a result
    assign class_hdr_single_ok[class_index] = credit_hdr_infinite_q[class_index]
        || ((HDR_W + 1)'(1) + (HDR_W + 1)'(class_hdr_booked[class_index]))
        <= (HDR_W + 1)'(credit_hdr_avail_q[class_index]);

    // With this much left any request fits after any booking, so the exact
    // compare needs no adder for the booking in flight
    if (2 * MAX_REQUEST_CREDITS < (1 << DATA_W)) begin : g_plenty
      assign class_data_plenty[class_index] = credit_data_avail_q[class_index]
          >= DATA_W'(2 * MAX_REQUEST_CREDITS);
    end else begin : g_short
      assign class_data_plenty[class_index] = 1'b0;
    end
  end

  assign rows_booked = book_q.valid ? {1'b0, book_rows_q} : '0;

  // Find the staging room left after the booking in flight, before the requests come
  assign rows_room = {1'b0, credit_rows_avail_q} - rows_booked;
  assign rows_room_short = rows_booked > {1'b0, credit_rows_avail_q};
  assign rows_room_capacity = !rows_room_short && rows_room >= (RowsW + 1)'(ROWS_CAPACITY);

  // Qualify each request
  for (genvar requester = 0; requester < NUM_REQUESTERS; requester++) begin : g_requester
    logic class_known;
    logic data_infinite;
    logic data_booked;
    logic data_plenty;
    logic [DATA_W-1:0] data_avail;
    logic open;
    logic hdr_single_ok;
    logic hold_valid;
    logic holder_here;

    // Select the class state of the request, nothing for an unknown class
    always_comb begin
      class_known = 1'b0;
      data_infinite = 1'b0;
      data_booked = 1'b0;
      data_plenty = 1'b0;
      data_avail = '0;
      open = 1'b0;
      hdr_single_ok = 1'b0;
      hold_valid = 1'b0;
      holder_here = 1'b0;
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        if (request[requester].tlp_class == tlp_class_e'(class_index)) begin
          class_known = 1'b1;
          data_infinite = credit_data_infinite_q[class_index];
          data_booked = class_booked[class_index];
          data_plenty = class_data_plenty[class_index];
          data_avail = credit_data_avail_q[class_index];
          open = class_open[class_index];
          hdr_single_ok = class_hdr_single_ok[class_index];
          hold_valid = hold_valid_q[class_index];
          holder_here = hold_requester_q[class_index] == RequesterW'(requester)
              && hold_fit_q[class_index];
        end
      end
    end

    assign request_rows[requester] = (request[requester].rows > RowsW'(ROWS_CAPACITY)) ?
        RowsW'(ROWS_CAPACITY) : request[requester].rows;

    // One header credit gates the tree. The exact data fit is checked beside
    // it, and while credits are short a class booked in the last cycle waits
    // one cycle, which keeps one carry chain in this stage.
    assign request_covered[requester] = data_infinite || data_plenty
        || (DATA_CREDIT_W + 1)'(request[requester].data_credits)
           <= (DATA_CREDIT_W + 1)'(data_avail);
    assign request_fits[requester] = request_covered[requester]
        && (data_infinite || data_plenty || !data_booked);

    assign request_rows_ok[requester] = rows_room_capacity
        || (!rows_room_short && {1'b0, request[requester].rows} <= rows_room);

    // A held class lets only its holder in, once it fits
    assign request_hold_ok[requester] = !hold_valid || holder_here;

    // The egress never requests its own port
    assign tree_request[requester] = request[requester].valid && class_known
        && !request_blocked[requester] && !port_down && open && hdr_single_ok
        && request_rows_ok[requester] && request_hold_ok[requester] && requester != EGRESS;
  end

  for (genvar requester = 0; requester < NUM_REQUESTERS; requester++) begin : g_valid
    assign request_valid[requester] = request[requester].valid;
  end

  // Arbitrate among eligible requesters
  assign tree_advance = |accept;

  pza_rr_arb #(
      .N(NUM_REQUESTERS)
  ) u_tree (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(tree_request),
      .advance(tree_advance),
      .grant  (tree_grant)
  );

  assign clear_to_send = tree_grant & request_fits;

  // Hold a class for a winner that does not fit
  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_hold
    logic holder_requests;
    logic holder_booked;
    logic winner_short;
    logic holder_fits;
    logic [RequesterW-1:0] winner_index;
    logic [NUM_REQUESTERS-1:0] class_match;
    logic [NUM_REQUESTERS-1:0] holder_mask;

    for (genvar requester = 0; requester < NUM_REQUESTERS; requester++) begin : g_match
      assign class_match[requester] = request[requester].tlp_class == tlp_class_e'(class_index);
    end

    always_comb begin
      winner_index = '0;
      for (int requester = 0; requester < NUM_REQUESTERS; requester++) begin
        if (tree_grant[requester]) winner_index = RequesterW'(requester);
      end
    end

    // A winner that waits only for the booking of the last cycle is not held
    // for, because it fits in the next cycle anyway
    assign winner_short = |(tree_grant & ~request_covered & class_match);

    // Find the holder among the requesters
    for (genvar requester = 0; requester < NUM_REQUESTERS; requester++) begin : g_holder
      assign holder_mask[requester] = hold_requester_q[class_index] == RequesterW'(requester);
    end

    assign holder_requests = |(holder_mask & request_valid & class_match);
    assign holder_booked = |(holder_mask & accept);
    assign holder_fits = |(holder_mask & request_fits & class_match);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_valid_q[class_index] <= 1'b0;
        hold_requester_q[class_index] <= '0;
      end else if (hold_valid_q[class_index]) begin
        if (holder_booked || !holder_requests || port_down) begin
          hold_valid_q[class_index] <= 1'b0;
        end
      end else if (winner_short) begin
        hold_valid_q[class_index] <= 1'b1;
        hold_requester_q[class_index] <= winner_index;
      end
    end

    // Let the holder in once its fit is known
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_fit_q[class_index] <= 1'b0;
      end else begin
        hold_fit_q[class_index] <= hold_valid_q[class_index] && holder_fits;
      end
    end
  end

  // Book the accepted grant
  always_comb begin
    book_next = '0;
    book_rows_next = '0;
    for (int requester = 0; requester < NUM_REQUESTERS; requester++) begin
      if (accept[requester] && clear_to_send[requester]) begin
        book_next.valid = 1'b1;
        book_next.requester = 4'(requester);
        book_next.tlp_class = request[requester].tlp_class;
        book_next.rows = request[requester].rows;
        book_next.data_credits = request[requester].data_credits;
        book_next.intx_op = request[requester].intx_op;
        book_next.intx_pin = request[requester].intx_pin;
        book_rows_next = request_rows[requester];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      book_q <= '0;
      book_rows_q <= '0;
    end else if (book_next.valid || book_q.valid) begin
      book_q <= book_next;
      book_rows_q <= book_rows_next;
    end
  end

endmodule
