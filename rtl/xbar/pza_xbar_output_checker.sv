// Crossbar output checker

module pza_xbar_output_checker
  import pza_pkg::*;
  import pza_xbar_pkg::*;
#(
    parameter  int unsigned SLOT = 0,
    parameter  int unsigned ROWS = 12,
    localparam int unsigned RowW = $clog2(ROWS)
) (
    input logic clk,
    input logic rst_n,
    input logic [5:0] egress_beat_dw,
    input logic book_valid,
    input book_rows_t book_rows,
    input logic [ROWS_FREE_W-1:0] rows_free_q,
    input logic order_push,
    input logic order_push_ready,
    input logic path_valid,
    input logic path_move,
    input logic path_last,
    input book_rows_t path_sent_q,
    input book_rows_t path_rows,
    input logic write_valid_q,
    input logic [RowW-1:0] write_row_q,
    input logic read_enable,
    input logic [RowW-1:0] read_row_q,
    input logic egress_valid,
    input logic egress_ready,
    input logic egress_first,
    input logic egress_last,
    input logic egress_bad_end,
    input logic [MAX_BITS-1:0] egress_data,
    input xbar_side_t egress_side,
    input logic egress_next_valid,
    input logic egress_next_ready,
    input logic [NEXT_BITS-1:0] egress_next_data,
    input xbar_side_t egress_next_side
);

  logic [ROWS-1:0] occupied_q;
  logic in_packet_q;
  logic [10:0] open_left_q;
  logic [10:0] beat_left;
  logic next_taken;
  logic next_runs_on;

  // Book only what fits
  a_book_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      book_valid |-> book_rows != '0 && ROWS_FREE_W'(book_rows) <= rows_free_q);

  a_order_room :
  assert property (@(posedge clk) disable iff (!rst_n) order_push |-> order_push_ready);

  a_rows_free_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rows_free_q <= ROWS_FREE_W'(ROWS));

  // Rows move only on an accepted path, never more than booked
  a_move_booked :
  assert property (@(posedge clk) disable iff (!rst_n) path_move |-> path_valid);

  a_rows_as_booked :
  assert property (@(posedge clk) disable iff (!rst_n)
      path_move |-> path_sent_q < path_rows && (path_last || path_sent_q + 1'b1 < path_rows));

  // Never overwrite a staged row before it is read, and read only staged rows
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupied_q <= '0;
    end else begin
      if (read_enable) occupied_q[read_row_q] <= 1'b0;
      if (write_valid_q) occupied_q[write_row_q] <= 1'b1;
    end
  end

  a_write_free_row :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid_q |-> !occupied_q[write_row_q]);

  a_read_staged_row :
  assert property (@(posedge clk) disable iff (!rst_n) read_enable |-> occupied_q[read_row_q]);

  a_rows_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(write_row_q) < ROWS && 32'(read_row_q) < ROWS);

  // Count rows held from booking until the converter takes them. With
  // +row_hold the run ends with the distribution, the mean and, by Little's law,
  // the mean time a row is held.
  longint unsigned held_cycles[2**ROWS_FREE_W];
  longint unsigned rows_taken;
  longint unsigned measured_cycles;

  initial begin
    foreach (held_cycles[rows]) held_cycles[rows] = 0;
    rows_taken = 0;
    measured_cycles = 0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      held_cycles[ROWS_FREE_W'(ROWS)-rows_free_q] <= held_cycles[ROWS_FREE_W'(ROWS)-rows_free_q] + 1;
      measured_cycles <= measured_cycles + 1;
      if (read_enable) rows_taken <= rows_taken + 1;
    end
  end

  final begin
    if ($test$plusargs("row_hold") && rows_taken != 0) begin
      longint unsigned held_sum;
      longint unsigned seen;
      int unsigned peak;
      int unsigned percentile;
      held_sum = 0;
      peak = 0;
      for (int unsigned rows = 0; rows < 2 ** ROWS_FREE_W; rows++) begin
        held_sum += held_cycles[rows] * rows;
        if (held_cycles[rows] != 0) peak = rows;
      end
      seen = 0;
      percentile = 0;
      for (int unsigned rows = 0; rows < 2 ** ROWS_FREE_W; rows++) begin
        seen += held_cycles[rows];
        if (seen * 1000 < measured_cycles * 999) percentile = rows + 1;
      end
      $display("row hold: output %0d holds %0d rows at most, %0d at the 99.9th percentile, ", SLOT,
               peak, percentile, "%.2f on average, full in %0d of %0d cycles, ",
               real'(held_sum) / measured_cycles, held_cycles[ROWS], measured_cycles,
               "mean hold %.1f cycles per row over %0d rows (staging %0d rows)",
               real'(held_sum) / rows_taken, rows_taken, ROWS);
    end
  end

  // Hold an offered beat and frame packets
  a_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_valid && !egress_ready |=> egress_valid && $stable(
      egress_data
  ) && $stable(
      egress_first
  ) && $stable(
      egress_last
  ));

  // Follow the open packet's payload at the egress port
  assign beat_left = egress_first ? egress_side.payload_dw : open_left_q;
  assign next_taken = egress_next_valid && egress_next_ready && egress_ready;
  assign next_runs_on = egress_next_side.payload_dw > 11'(egress_beat_dw);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet_q <= 1'b0;
      open_left_q <= '0;
    end else if (egress_valid && egress_ready) begin
      in_packet_q <= !egress_last || (next_taken && next_runs_on);
      open_left_q <= next_taken ? egress_next_side.payload_dw - 11'(egress_beat_dw) :
          beat_left - 11'(egress_beat_dw);
    end
  end

  a_first_framed :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_valid |-> egress_first == !in_packet_q);

  // End a good packet exactly where its payload ends
  a_last_at_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_valid && !egress_bad_end |-> egress_last == (beat_left <= 11'(egress_beat_dw)));

  // Offer a next packet's first beat only beside a last beat, and hold it with that beat
  a_next_beside_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_next_valid |-> egress_valid && egress_last);

  a_next_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_next_valid && !egress_ready |=> egress_next_valid && $stable(
      egress_next_data
  ) && $stable(
      egress_next_side
  ));

  // A first beat left behind comes next as the offered beat, and a first beat that was
  // offered beside never ends its packet bad
  a_next_left :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_next_valid && egress_ready && !egress_next_ready |=>
      egress_valid && egress_first && !(egress_last && egress_bad_end) &&
      egress_data[NEXT_BITS-1:0] == $past(
      egress_next_data
  ) && egress_side == $past(
      egress_next_side
  ));

  // Follow a first beat taken beside a last beat with the next beat of its packet at once
  a_join_runs_on :
  assert property (@(posedge clk) disable iff (!rst_n) next_taken && next_runs_on |=> egress_valid);

endmodule

bind pza_xbar_output pza_xbar_output_checker #(
    .SLOT(SLOT),
    .ROWS(ROWS)
) u_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .egress_beat_dw   (egress_beat_dw),
    .book_valid       (book_valid),
    .book_rows        (book_rows),
    .rows_free_q      (rows_free_q),
    .order_push       (order_push),
    .order_push_ready (order_push_ready),
    .path_valid       (path_valid),
    .path_move        (path_move),
    .path_last        (path_last),
    .path_sent_q      (path_sent_q),
    .path_rows        (order_head.rows),
    .write_valid_q    (write_valid_q),
    .write_row_q      (write_row_q),
    .read_enable      (read_enable),
    .read_row_q       (read_row_q),
    .egress_valid     (egress_valid),
    .egress_ready     (egress_ready),
    .egress_first     (egress_first),
    .egress_last      (egress_last),
    .egress_bad_end   (egress_bad_end),
    .egress_data      (egress_data),
    .egress_side      (egress_side),
    .egress_next_valid(egress_next_valid),
    .egress_next_ready(egress_next_ready),
    .egress_next_data (egress_next_data),
    .egress_next_side (egress_next_side)
);
