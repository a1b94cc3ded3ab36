// Scheduler credit and staging estimate

module pza_sched_credit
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

    // Published counts and this egress's booking register
    input logic [NUM_CLASSES-1:0] egress_hdr_infinite,
    input logic [NUM_CLASSES-1:0] egress_data_infinite,
    input logic [NUM_CLASSES-1:0][HDR_W-1:0] egress_hdr,
    input logic [NUM_CLASSES-1:0][DATA_W-1:0] egress_data,
    input logic [4:0] xbar_sched_rows_free,
    input logic book_valid,
    input tlp_class_e book_class,
    input logic [2:0] book_hdr,
    input logic [DATA_W-1:0] book_data,
    input logic [RowsW-1:0] book_rows,

    // Estimate for the next cycle, excluding the booking shown on book_*
    output logic [NUM_CLASSES-1:0] credit_hdr_infinite_q,
    output logic [NUM_CLASSES-1:0] credit_data_infinite_q,
    output logic [NUM_CLASSES-1:0][HDR_W-1:0] credit_hdr_avail_q,
    output logic [NUM_CLASSES-1:0][DATA_W-1:0] credit_data_avail_q,
    output logic [RowsW-1:0] credit_rows_avail_q
);

  localparam int unsigned HdrSumW = HDR_W + $clog2(BOOK_TO_CREDIT + 2) + 3;
  localparam int unsigned DataSumW = DATA_W + $clog2(BOOK_TO_CREDIT + 2) + 1;
  localparam int unsigned RowsSumW = RowsW + $clog2(BOOK_TO_ROWS + 2) + 1;

  typedef struct packed {
    logic valid;
    tlp_class_e tlp_class;
    logic [2:0] hdr;
    logic [DATA_W-1:0] data;
  } credit_step_t;

  logic [NUM_CLASSES-1:0] hdr_infinite_q;
  logic [NUM_CLASSES-1:0] data_infinite_q;
  logic [NUM_CLASSES-1:0][HDR_W-1:0] hdr_q;
  logic [NUM_CLASSES-1:0][DATA_W-1:0] data_q;
  logic [4:0] rows_free_q;
  credit_step_t credit_step;
  credit_step_t credit_history_q[1:BOOK_TO_CREDIT];
  logic [RowsW-1:0] rows_step;
  logic [RowsW-1:0] rows_history_q[1:BOOK_TO_ROWS];
  logic [NUM_CLASSES-1:0][HdrSumW-1:0] hdr_pending;
  logic [NUM_CLASSES-1:0][DataSumW-1:0] data_pending;
  logic [RowsSumW-1:0] rows_pending;
  logic [NUM_CLASSES-1:0][HdrSumW-1:0] hdr_avail_next;
  logic [NUM_CLASSES-1:0][DataSumW-1:0] data_avail_next;
  logic [RowsSumW-1:0] rows_avail_next;

  // Register the published counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_infinite_q <= '0;
      data_infinite_q <= '0;
      hdr_q <= '0;
      data_q <= '0;
      rows_free_q <= '0;
    end else begin
      hdr_infinite_q <= egress_hdr_infinite;
      data_infinite_q <= egress_data_infinite;
      hdr_q <= egress_hdr;
      data_q <= egress_data;
      rows_free_q <= xbar_sched_rows_free;
    end
  end

  // Keep the bookings the counts may not show yet
  assign credit_step = '{valid: book_valid, tlp_class: book_class, hdr: book_hdr, data: book_data};
  assign rows_step   = book_valid ? book_rows : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_history_q[1] <= '0;
      rows_history_q[1]   <= '0;
    end else begin
      credit_history_q[1] <= credit_step;
      rows_history_q[1]   <= rows_step;
    end
  end

  for (genvar age = 2; age <= BOOK_TO_CREDIT; age++) begin : g_credit_age
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credit_history_q[age] <= '0;
      end else begin
        credit_history_q[age] <= credit_history_q[age-1];
      end
    end
  end

  for (genvar age = 2; age <= BOOK_TO_ROWS; age++) begin : g_rows_age
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rows_history_q[age] <= '0;
      end else begin
        rows_history_q[age] <= rows_history_q[age-1];
      end
    end
  end

  // Subtract every booking the counts may not show yet, the current one
  // included. The terms are summed straight from the history rather than
  // kept in a running sum, so a disturbed register clears within the window.
  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_class
    always_comb begin
      hdr_pending[class_index]  = '0;
      data_pending[class_index] = '0;
      if (credit_step.valid && credit_step.tlp_class == tlp_class_e'(class_index)) begin
        hdr_pending[class_index]  = HdrSumW'(credit_step.hdr);
        data_pending[class_index] = DataSumW'(credit_step.data);
      end
      for (int age = 1; age <= BOOK_TO_CREDIT; age++) begin
        if (credit_history_q[age].valid
            && credit_history_q[age].tlp_class == tlp_class_e'(class_index)) begin
          hdr_pending[class_index] += HdrSumW'(credit_history_q[age].hdr);
          data_pending[class_index] += DataSumW'(credit_history_q[age].data);
        end
      end
    end

    assign hdr_avail_next[class_index] = HdrSumW'(hdr_q[class_index]) - hdr_pending[class_index];
    assign data_avail_next[class_index] = DataSumW'(data_q[class_index])
        - data_pending[class_index];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credit_hdr_avail_q[class_index] <= '0;
        credit_data_avail_q[class_index] <= '0;
        credit_hdr_infinite_q[class_index] <= 1'b0;
        credit_data_infinite_q[class_index] <= 1'b0;
      end else begin
        credit_hdr_avail_q[class_index] <= hdr_avail_next[class_index][HdrSumW-1] ? '0 :
            hdr_avail_next[class_index][HDR_W-1:0];
        credit_data_avail_q[class_index] <= data_avail_next[class_index][DataSumW-1] ? '0 :
            data_avail_next[class_index][DATA_W-1:0];
        credit_hdr_infinite_q[class_index] <= hdr_infinite_q[class_index];
        credit_data_infinite_q[class_index] <= data_infinite_q[class_index];
      end
    end
  end

  // Same estimate for the staging rows
  always_comb begin
    rows_pending = RowsSumW'(rows_step);
    for (int age = 1; age <= BOOK_TO_ROWS; age++) begin
      rows_pending += RowsSumW'(rows_history_q[age]);
    end
  end

  assign rows_avail_next = RowsSumW'(rows_free_q) - rows_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_rows_avail_q <= '0;
    end else begin
      credit_rows_avail_q <= rows_avail_next[RowsSumW-1] ? '0 : rows_avail_next[RowsW-1:0];
    end
  end

endmodule
