// Crossbar output staging and width conversion

module pza_xbar_output
  import pza_pkg::*;
  import pza_xbar_pkg::*;
#(
    parameter int unsigned SLOT = 0,
    localparam int unsigned ROWS = stage_rows(SLOT),
    localparam int unsigned ORDER_DEPTH = (ROWS > 8) ? 16 : ((ROWS > 4) ? 8 : 4),
    localparam int unsigned RowW = $clog2(ROWS)
) (
    input logic clk,
    input logic rst_n,
    input logic [5:0] egress_beat_dw,

    // Bookings of this output
    input logic book_valid,
    input book_rows_t book_rows,
    output row_addr_t book_base,
    output logic [ROWS_FREE_W-1:0] rows_free,

    // Rows from every input, each with its staging row
    input port_mask_t write_valid,
    input row_addr_t [NUM_PORTS-1:0] write_addr,
    input xbar_row_t [NUM_PORTS-1:0] write_row,

    // Beats toward the egress
    output logic egress_valid,
    output logic [MAX_BITS-1:0] egress_data,
    output logic egress_first,
    output logic egress_last,
    output logic egress_bad_end,
    output xbar_side_t egress_side,
    input logic egress_ready
);

  typedef logic [RowW-1:0] row_t;

  // Row address after another, wrapping at the staging size
  function automatic row_t next_row(row_t row);
    return (row == row_t'(ROWS - 1)) ? '0 : row + 1'b1;
  endfunction

  row_t alloc_q;
  logic [RowW:0] alloc_sum;
  logic [ROWS_FREE_W-1:0] rows_free_q;
  xbar_row_t [ROWS-1:0] rows_q;
  logic [ROWS-1:0] arrived_q;
  logic [ROWS-1:0][NUM_PORTS-1:0] row_hit;
  // Bookings fit the rows by construction, so the ready flag feeds only the
  // bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic order_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic order_valid;
  logic order_pop;
  xbar_slot_t order_head;
  row_t order_base;
  logic reading_q;
  row_t read_addr_q;
  book_rows_t read_left_q;
  row_t read_row;
  logic row_ready;
  xbar_row_t row_head;
  logic row_pop;
  book_rows_t read_left;
  logic [ROWS_FREE_W-1:0] rows_returned;
  logic [1:0] beat_index_q;
  logic [10:0] payload_q;
  logic [10:0] row_payload;
  logic [5:0] last_row_dw;
  logic [2:0] beats_in_row;
  logic last_beat;
  logic beat_taken;

  // Reserve rows in booking order
  assign alloc_sum = {1'b0, alloc_q} + (RowW + 1)'(book_rows);
  assign book_base = row_addr_t'(alloc_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_q <= '0;
    end else if (book_valid) begin
      alloc_q <= (alloc_sum >= (RowW + 1)'(ROWS)) ?
          row_t'(alloc_sum - (RowW + 1)'(ROWS)) : row_t'(alloc_sum);
    end
  end

  pza_fifo #(
      .WIDTH($bits(xbar_slot_t)),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(book_valid),
      .push_ready(order_push_ready),
      .push_data ({row_addr_t'(alloc_q), book_rows}),
      .pop_valid (order_valid),
      .pop_ready (order_pop),
      .pop_data  (order_head)
  );

  assign order_base = row_t'(order_head.base);

  // Count free rows, booked rows count as used. A packet that its ingress ends
  // bad before its last booked row returns the rows it never sent with its end.
  assign rows_returned = !row_pop ? '0 : (row_head.last ? ROWS_FREE_W'(read_left) : ROWS_FREE_W'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_free_q <= ROWS_FREE_W'(ROWS);
    end else if (book_valid || row_pop) begin
      rows_free_q <= rows_free_q - (book_valid ? ROWS_FREE_W'(book_rows) : '0) + rows_returned;
    end
  end

  assign rows_free = rows_free_q;

  // Stage rows in flops. Packets from several ingresses can land in one cycle
  // and the ingress cannot be stalled, so every row takes a write from any input.
  for (genvar row = 0; row < ROWS; row++) begin : g_row
    logic write_hit;
    logic read_hit;
    xbar_row_t write_data;

    for (genvar source = 0; source < NUM_PORTS; source++) begin : g_source
      assign row_hit[row][source] = write_valid[source] &&
          row_t'(write_addr[source]) == row_t'(row);
    end

    always_comb begin
      write_data = '0;
      for (int source = 0; source < NUM_PORTS; source++) begin
        write_data |= row_hit[row][source] ? write_row[source] : '0;
      end
    end

    assign write_hit = |row_hit[row];
    assign read_hit  = row_pop && read_row == row_t'(row);

    always_ff @(posedge clk) begin
      if (write_hit) begin
        rows_q[row] <= write_data;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        arrived_q[row] <= 1'b0;
      end else if (write_hit || read_hit) begin
        arrived_q[row] <= write_hit;
      end
    end
  end

  // Start a packet once two rows or all of it are staged
  function automatic logic arrived_at(row_t row);
    logic hit;
    hit = 1'b0;
    for (int index = 0; index < ROWS; index++) begin
      hit |= (row == row_t'(index)) && arrived_q[index];
    end
    return hit;
  endfunction

  function automatic logic ends_at(row_t row);
    logic hit;
    hit = 1'b0;
    for (int index = 0; index < ROWS; index++) begin
      hit |= (row == row_t'(index)) && arrived_q[index] && rows_q[index].last;
    end
    return hit;
  endfunction

  assign read_row = reading_q ? read_addr_q : order_base;
  assign row_ready = reading_q ? arrived_at(
      read_addr_q
  ) : (order_valid && arrived_at(
      order_base
  ) && (order_head.rows == book_rows_t'(1) || ends_at(
      order_base
  ) || arrived_at(
      next_row(order_base)
  )));

  // Read the head row with a one-hot select, as row numbers past the staging
  // size never occur
  always_comb begin
    row_head = '0;
    for (int row = 0; row < ROWS; row++) begin
      row_head |= (read_row == row_t'(row)) ? rows_q[row] : '0;
    end
  end
  assign read_left = reading_q ? read_left_q : order_head.rows;
  assign order_pop = row_pop && row_head.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading_q   <= 1'b0;
      read_addr_q <= '0;
      read_left_q <= '0;
    end else if (row_pop) begin
      reading_q   <= !order_pop;
      read_addr_q <= next_row(read_row);
      read_left_q <= read_left - 1'b1;
    end
  end

  // Count beats of the head row at the egress width
  assign row_payload = row_head.first ? row_head.side.payload_dw : payload_q;
  assign last_row_dw = (row_payload[4:0] != '0) ? {1'b0, row_payload[4:0]} :
      ((row_payload == '0) ? 6'd0 : 6'd32);

  always_comb begin
    if (egress_beat_dw >= 6'd32) begin
      beats_in_row = 3'd1;
    end else if (egress_beat_dw >= 6'd16) begin
      beats_in_row = (!row_head.last || last_row_dw > 6'd16) ? 3'd2 : 3'd1;
    end else if (!row_head.last) begin
      beats_in_row = 3'd4;
    end else begin
      beats_in_row = (last_row_dw == '0) ? 3'd1 : 3'((last_row_dw + 6'd7) >> 3);
    end
  end

  assign last_beat = ({1'b0, beat_index_q} == beats_in_row - 1'b1);
  assign beat_taken = row_ready && egress_ready;
  assign row_pop = beat_taken && last_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_index_q <= '0;
    end else if (beat_taken) begin
      beat_index_q <= last_beat ? '0 : beat_index_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      payload_q <= '0;
    end else if (row_pop && row_head.first) begin
      payload_q <= row_head.side.payload_dw;
    end
  end

  // Present the beat in the low DWs
  always_comb begin
    egress_data = '0;
    if (egress_beat_dw >= 6'd32) begin
      egress_data = row_head.data;
    end else if (egress_beat_dw >= 6'd16) begin
      egress_data[MAX_BITS/2-1:0] = row_head.data[beat_index_q[0]*(MAX_BITS/2)+:MAX_BITS/2];
    end else begin
      egress_data[MAX_BITS/4-1:0] = row_head.data[beat_index_q*(MAX_BITS/4)+:MAX_BITS/4];
    end
  end

  assign egress_valid = row_ready;
  assign egress_first = row_head.first && beat_index_q == '0;
  assign egress_last = row_head.last && last_beat;
  assign egress_bad_end = row_head.bad_end && last_beat;
  assign egress_side = row_head.side;

endmodule
