// Scheduler credit bookkeeping proof

module pza_sched_credit_formal
  import pza_pkg::*;
#(
    parameter int unsigned EGRESS = 1,
    parameter int unsigned BOOK_TO_CREDIT = 2,
    parameter int unsigned CREDIT_MAX = 31,
    parameter int unsigned COUNT_W = 5,
    parameter int unsigned ROWS_CAPACITY = 20,
    parameter int unsigned ACTIVE = 3
) (
    input logic clk,
    input logic [ACTIVE-1:0] request_valid,
    input logic [ACTIVE-1:0][1:0] request_class,
    input logic [ACTIVE-1:0][3:0] request_data,
    input logic [ACTIVE-1:0][2:0] request_rows,
    input logic [ACTIVE-1:0] request_intx,
    input logic [ACTIVE-1:0] request_blocked,
    input logic accept_free,
    input logic [NUM_CLASSES-1:0] class_open,
    input logic port_down,
    input logic [NUM_CLASSES-1:0][1:0] hdr_return,
    input logic [NUM_CLASSES-1:0][3:0] data_return,
    input logic [1:0] rows_return
);

  localparam int unsigned CountW = 6;

  logic rst_n = 1'b0;
  sched_req_t [NUM_REQUESTERS-1:0] request;
  logic [NUM_REQUESTERS-1:0] blocked;
  logic [NUM_REQUESTERS-1:0] clear_to_send;
  logic [NUM_REQUESTERS-1:0] accept;
  sched_book_t book_q;
  fc_credit_set_t published;
  logic [4:0] rows_published;

  // Egress model: counts debited from the booking and published through a register
  logic [NUM_CLASSES-1:0][CountW-1:0] hdr_count_q;
  logic [NUM_CLASSES-1:0][CountW-1:0] data_count_q;
  logic [NUM_CLASSES-1:0][CountW-1:0] hdr_published_q;
  logic [NUM_CLASSES-1:0][CountW-1:0] data_published_q;
  logic [CountW-1:0] rows_count_q;
  logic [CountW-1:0] rows_published_q;

  sched_book_t book_prev_q;

  always_ff @(posedge clk) rst_n <= 1'b1;
  always_ff @(posedge clk) book_prev_q <= book_q;

  // A few requesters with small packets, the local queue among them
  always_comb begin
    request = '0;
    blocked = '0;
    for (int active = 0; active < ACTIVE; active++) begin
      int requester;
      requester = (active == ACTIVE - 1) ? LOCAL_REQUESTER : active * 2;
      request[requester].valid = request_valid[active];
      request[requester].tlp_class = tlp_class_e'(request_class[active]);
      request[requester].data_credits = DATA_CREDIT_W'(request_data[active]);
      request[requester].rows = 6'(request_rows[active]);
      request[requester].intx_op = request_intx[active] ? INTX_CLEAR : INTX_NONE;
      blocked[requester] = request_blocked[active];
    end
  end

  // The ingress takes the clear-to-send or releases it
  assign accept = accept_free ? clear_to_send : '0;

  pza_sched_egress #(
      .EGRESS             (EGRESS),
      .ROWS_CAPACITY      (ROWS_CAPACITY),
      .BOOK_TO_CREDIT     (BOOK_TO_CREDIT),
      .BOOK_TO_ROWS       (BOOK_TO_CREDIT),
      .HDR_W              (COUNT_W),
      .DATA_W             (COUNT_W),
      .MAX_REQUEST_CREDITS(15)
  ) u_egress (
      .clk                 (clk),
      .rst_n               (rst_n),
      .request             (request),
      .request_blocked     (blocked),
      .egress_sched_credit (published),
      .class_open          (class_open),
      .xbar_sched_rows_free(rows_published),
      .port_down           (port_down),
      .clear_to_send       (clear_to_send),
      .accept              (accept),
      .book_q              (book_q)
  );

  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_class
    logic booked;
    logic [CountW-1:0] hdr_debit;
    logic [CountW-1:0] data_debit;
    logic [CountW:0] hdr_next;
    logic [CountW:0] data_next;

    assign booked = book_q.valid && book_q.tlp_class == tlp_class_e'(class_index);
    // Every booking debits one header credit, a clear marker included
    assign hdr_debit = booked ? CountW'(1) : '0;
    assign data_debit = booked ? CountW'(book_q.data_credits) : '0;
    assign hdr_next = {1'b0, hdr_count_q[class_index]} - {1'b0, hdr_debit}
        + (CountW + 1)'(hdr_return[class_index]);
    assign data_next = {1'b0, data_count_q[class_index]} - {1'b0, data_debit}
        + (CountW + 1)'(data_return[class_index]);

    // Returns never lift a count past what the partner advertised
    always_comb begin
      if (rst_n) begin
        assume (hdr_next[CountW] || hdr_next <= (CountW + 1)'(CREDIT_MAX));
        assume (data_next[CountW] || data_next <= (CountW + 1)'(CREDIT_MAX));
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        hdr_count_q[class_index] <= CountW'(4);
        data_count_q[class_index] <= CountW'(16);
        hdr_published_q[class_index] <= CountW'(4);
        data_published_q[class_index] <= CountW'(16);
      end else begin
        hdr_count_q[class_index] <= hdr_next[CountW-1:0];
        data_count_q[class_index] <= data_next[CountW-1:0];
        hdr_published_q[class_index] <= hdr_count_q[class_index];
        data_published_q[class_index] <= data_count_q[class_index];
      end
    end

    assign published[class_index].hdr_infinite = 1'b0;
    assign published[class_index].data_infinite = 1'b0;
    assign published[class_index].hdr = HDR_CREDIT_W'(hdr_published_q[class_index]);
    assign published[class_index].data = DATA_CREDIT_W'(data_published_q[class_index]);

    // A booking never takes more than the egress has left
    always_comb begin
      if (rst_n && booked) begin
        a_hdr_within_credit : assert (hdr_debit <= hdr_count_q[class_index]);
        a_data_within_credit : assert (data_debit <= data_count_q[class_index]);
      end
    end
  end

  // Staging rows, returned as packets leave
  logic [CountW:0] rows_next;

  assign rows_next = {1'b0, rows_count_q} - (book_q.valid ? (CountW + 1)'(book_q.rows) : '0)
      + (CountW + 1)'(rows_return);
  assign rows_published = 5'(rows_published_q);

  always_comb begin
    if (rst_n) assume (rows_next[CountW] || rows_next <= (CountW + 1)'(ROWS_CAPACITY));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rows_count_q <= CountW'(ROWS_CAPACITY);
      rows_published_q <= CountW'(ROWS_CAPACITY);
    end else begin
      rows_count_q <= rows_next[CountW-1:0];
      rows_published_q <= rows_count_q;
    end
  end

  always_comb begin
    if (rst_n && book_q.valid) begin
      a_rows_within_staging : assert (CountW'(book_q.rows) <= rows_count_q);
    end
  end

  // Reach an empty class and a full staging, so the proof is not vacuous
  always_comb begin
    if (rst_n) begin
      c_data_exhausted : cover (book_q.valid && data_count_q[CLASS_P] < CountW'(4));
      c_rows_exhausted : cover (book_q.valid && rows_count_q < CountW'(3));
      c_plenty_back_to_back :
      cover (book_q.valid && book_prev_q.valid
                                     && book_q.tlp_class == book_prev_q.tlp_class
                                     && data_count_q[book_q.tlp_class] >= CountW'(16));
      c_intx_tight :
      cover (book_q.valid && book_q.intx_op != INTX_NONE
                            && hdr_count_q[book_q.tlp_class] == CountW'(1));
    end
  end

endmodule
