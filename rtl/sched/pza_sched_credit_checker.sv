// Scheduler credit checker

module pza_sched_credit_checker
  import pza_pkg::*;
#(
    parameter int unsigned BOOK_TO_CREDIT = 2,
    parameter int unsigned BOOK_TO_ROWS = 2,
    parameter int unsigned HDR_W = HDR_CREDIT_W,
    parameter int unsigned DATA_W = DATA_CREDIT_W,
    localparam int unsigned RowsW = 6
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_CLASSES-1:0] hdr_infinite_q,
    input logic [NUM_CLASSES-1:0] data_infinite_q,
    input logic [NUM_CLASSES-1:0][HDR_W-1:0] hdr_q,
    input logic [NUM_CLASSES-1:0][DATA_W-1:0] data_q,
    input logic [4:0] rows_free_q,
    input logic book_valid,
    input tlp_class_e book_class,
    input logic [2:0] book_hdr,
    input logic [DATA_W-1:0] book_data,
    input logic [RowsW-1:0] book_rows
);

  localparam int unsigned SumW = DATA_W + 4;

  // Bookings of the last cycles, kept apart from the design's running sums
  logic [BOOK_TO_CREDIT:0] seen_valid_q;
  tlp_class_e seen_class_q[BOOK_TO_CREDIT+1];
  logic [DATA_W-1:0] seen_data_q[BOOK_TO_CREDIT+1];
  logic [2:0] seen_hdr_q[BOOK_TO_CREDIT+1];
  logic [RowsW-1:0] seen_rows_q[BOOK_TO_ROWS+1];
  logic [NUM_CLASSES-1:0] hdr_infinite_prev_q;
  logic [NUM_CLASSES-1:0] data_infinite_prev_q;
  logic [NUM_CLASSES-1:0][HDR_W-1:0] hdr_prev_q;
  logic [NUM_CLASSES-1:0][DATA_W-1:0] data_prev_q;
  logic [4:0] rows_free_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_valid_q <= '0;
      hdr_infinite_prev_q <= '0;
      data_infinite_prev_q <= '0;
      hdr_prev_q <= '0;
      data_prev_q <= '0;
      rows_free_prev_q <= '0;
      for (int age = 0; age <= BOOK_TO_CREDIT; age++) begin
        seen_class_q[age] <= CLASS_P;
        seen_data_q[age]  <= '0;
        seen_hdr_q[age]   <= '0;
      end
      for (int age = 0; age <= BOOK_TO_ROWS; age++) seen_rows_q[age] <= '0;
    end else begin
      seen_valid_q <= {seen_valid_q[BOOK_TO_CREDIT-1:0], book_valid};
      seen_class_q[0] <= book_class;
      seen_data_q[0] <= book_data;
      seen_hdr_q[0] <= book_hdr;
      seen_rows_q[0] <= book_valid ? book_rows : '0;
      for (int age = 1; age <= BOOK_TO_CREDIT; age++) begin
        seen_class_q[age] <= seen_class_q[age-1];
        seen_data_q[age]  <= seen_data_q[age-1];
        seen_hdr_q[age]   <= seen_hdr_q[age-1];
      end
      for (int age = 1; age <= BOOK_TO_ROWS; age++) seen_rows_q[age] <= seen_rows_q[age-1];
      hdr_infinite_prev_q <= hdr_infinite_q;
      data_infinite_prev_q <= data_infinite_q;
      hdr_prev_q <= hdr_q;
      data_prev_q <= data_q;
      rows_free_prev_q <= rows_free_q;
    end
  end

  // A booking and those the published count may not show yet fit in that count
  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_class
    logic [SumW-1:0] data_total;
    logic [SumW-1:0] hdr_total;

    always_comb begin
      data_total = SumW'(book_data);
      hdr_total  = SumW'(1);
      for (int age = 0; age <= BOOK_TO_CREDIT; age++) begin
        if (seen_valid_q[age] && seen_class_q[age] == tlp_class_e'(class_index)) begin
          data_total += SumW'(seen_data_q[age]);
          hdr_total += SumW'(seen_hdr_q[age]);
        end
      end
    end

    a_data_within_credit :
    assert property (@(posedge clk) disable iff (!rst_n)
        book_valid && book_class == tlp_class_e'(class_index) && !data_infinite_prev_q[class_index]
        |-> data_total <= SumW'(data_prev_q[class_index]));

    a_hdr_within_credit :
    assert property (@(posedge clk) disable iff (!rst_n)
        book_valid && book_class == tlp_class_e'(class_index) && !hdr_infinite_prev_q[class_index]
        |-> hdr_total <= SumW'(hdr_prev_q[class_index]));
  end

  // The same for staging rows
  logic [RowsW+3:0] rows_total;

  always_comb begin
    rows_total = (RowsW + 4)'(book_rows);
    for (int age = 0; age <= BOOK_TO_ROWS; age++) rows_total += (RowsW + 4)'(seen_rows_q[age]);
  end

  a_rows_within_staging :
  assert property (@(posedge clk) disable iff (!rst_n)
      book_valid |-> rows_total <= (RowsW + 4)'(rows_free_prev_q));

endmodule

bind pza_sched_credit pza_sched_credit_checker #(
    .BOOK_TO_CREDIT(BOOK_TO_CREDIT),
    .BOOK_TO_ROWS  (BOOK_TO_ROWS),
    .HDR_W         (HDR_W),
    .DATA_W        (DATA_W)
) u_credit_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .hdr_infinite_q (hdr_infinite_q),
    .data_infinite_q(data_infinite_q),
    .hdr_q          (hdr_q),
    .data_q         (data_q),
    .rows_free_q    (rows_free_q),
    .book_valid     (book_valid),
    .book_class     (book_class),
    .book_hdr       (book_hdr),
    .book_data      (book_data),
    .book_rows      (book_rows)
);
