// Crossbar output staging and width conversion

module pza_xbar_output
  import pza_pkg::*;
  import pza_xbar_pkg::*;
#(
    parameter int unsigned SLOT = 0,
    localparam int unsigned ROWS = slot_staging_rows(SLOT),
    localparam int unsigned ORDER_DEPTH = 2 ** $clog2(ROWS),
    localparam int unsigned RowW = $clog2(ROWS),
    localparam int unsigned PENDING_COUNT_W = pending_count_w(SLOT),
    localparam int unsigned HOLD_BITS = next_beat_dw(slot_dw(SLOT)) * DW_BITS
) (
    input logic clk,
    input logic rst_n,
    input logic [5:0] egress_beat_dw,

    // Bookings of this output
    input logic book_valid,
    // Bookings fit the staging, so the top bit is always clear and only the
    // checker reads it.
    /* verilator lint_off UNUSEDSIGNAL */
    input book_rows_t book_rows,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [ROWS_FREE_W-1:0] rows_free,

    // Accepted takes, discarded while the egress is down
    input logic accept_valid,
    input logic accept_discard,
    input port_t accept_source,
    input book_rows_t accept_rows,
    input logic [TAKE_HOLD_W-1:0] accept_hold,
    output xbar_pending_t pending,
    output logic output_wait,

    // Held path, the oldest accepted take not yet fully crossed
    output logic path_valid,
    output port_t path_source,
    input logic path_move,
    input logic path_last,
    input xbar_row_t [NUM_PORTS-1:0] input_row,

    // Beats toward the egress
    output logic egress_valid,
    output logic [MAX_BITS-1:0] egress_data,
    output logic egress_first,
    output logic egress_last,
    output logic egress_bad_end,
    output xbar_side_t egress_side,
    input logic egress_ready,

    // First beat of the next packet, offered beside the last beat of the one before
    output logic egress_next_valid,
    output logic [NEXT_BITS-1:0] egress_next_data,
    output xbar_side_t egress_next_side,
    input logic egress_next_ready
);

  typedef logic [RowW-1:0] row_t;

  // Row address after another, wrapping at the staging size
  function automatic row_t next_row(row_t row);
    return (row == row_t'(ROWS - 1)) ? '0 : row + 1'b1;
  endfunction

  // Every accepted take holds a booked row, so the order FIFO never fills and
  // its ready flag feeds only the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic order_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic order_push;
  xbar_order_t order_entry;
  logic order_store_push;
  logic order_store_valid;
  xbar_order_t order_store_head;
  logic order_pop;
  logic order_head_free;
  logic order_head_valid_q;
  xbar_order_t order_head;
  logic path_crossing;
  logic path_started_q;
  logic [TAKE_HOLD_W-1:0] path_crossed_q;
  logic [TAKE_HOLD_W-1:0] path_hold_left;
  logic [TAKE_HOLD_W-1:0] pending_drop;
  logic [PENDING_COUNT_W-1:0] pending_count_q;
  logic [PENDING_COUNT_W-1:0] pending_count_next;
  xbar_pending_t pending_q;
  book_rows_t path_sent_q;
  logic [ROWS_FREE_W-1:0] rows_unsent;
  logic write_valid_q;
  port_mask_t write_select_q;
  row_t write_row_q;
  xbar_row_t write_data;
  logic [10:0] write_payload_q;
  logic [10:0] row_payload;
  logic [2:0] write_beats;
  logic release_valid_q;
  logic [ROWS_FREE_W-1:0] release_rows_q;
  // Sized to the whole index range, so a row index never reads outside it
  logic [2**RowW-1:0] row_last_q;
  logic [2**RowW-1:0] row_first_q;
  logic [2**RowW-1:0] row_bad_q;
  logic [2**RowW-1:0][2:0] row_beats_q;
  logic [RowW:0] staged_q;
  logic [ROWS_FREE_W-1:0] rows_free_q;
  row_t read_row_q;
  logic [ROWS-1:0] read_onehot_q;
  logic read_row_last;
  logic read_row_first;
  logic read_row_bad;
  logic [2:0] read_row_beats;
  logic read_in_packet_q;
  logic read_allowed;
  logic read_enable;
  logic convert_valid_q;
  logic head_first_q;
  logic head_last_q;
  logic head_bad_q;
  logic head_single;
  logic next_ends;
  xbar_row_t row_head;
  logic [1:0] beat_index_q;
  logic [2:0] beats_q;
  logic last_beat;
  logic beat_taken;
  logic hold_valid_q;
  logic [HOLD_BITS-1:0] hold_data_q;
  logic hold_first_q;
  logic hold_last_q;
  logic hold_bad_q;
  xbar_side_t hold_side_q;
  logic [HOLD_BITS-1:0] capture_data;
  logic [1:0] last_index;
  logic next_taken;
  logic row_beat_taken;
  logic [2:0] beats_unsent;
  logic row_done_kept;
  logic row_done_taken;
  logic capture_kept;
  logic capture_taken;
  logic hold_free;
  logic row_done;
  logic capture;

  // Serve accepted takes in accept order
  assign order_push = accept_valid && !accept_discard;
  assign order_entry.source = accept_source;
  assign order_entry.rows = accept_rows;
  assign order_entry.hold = accept_hold;

  // Keep the oldest take in a register of its own in front of the FIFO. Its source
  // steers the ready of every ingress, so it must not wait on the FIFO read multiplexer.
  assign order_pop = path_move && path_last;
  assign order_head_free = !order_head_valid_q || order_pop;
  assign order_store_push = order_push && !(order_head_free && !order_store_valid);

  pza_fifo #(
      .WIDTH($bits(xbar_order_t)),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(order_store_push),
      .push_ready(order_push_ready),
      .push_data (order_entry),
      .pop_valid (order_store_valid),
      .pop_ready (order_head_free),
      .pop_data  (order_store_head)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_head_valid_q <= 1'b0;
    end else if (order_head_free) begin
      order_head_valid_q <= order_store_valid || order_push;
    end
  end

  always_ff @(posedge clk) begin
    if (order_head_free && (order_store_valid || order_push)) begin
      order_head <= order_store_valid ? order_store_head : order_entry;
    end
  end

  assign path_valid  = order_head_valid_q;
  assign path_source = order_head.source;

  // Count the rows of the crossing packet. A packet that its ingress ends bad
  // before its last booked row gives back the rows it never sent.
  assign rows_unsent = ROWS_FREE_W'(order_head.rows - path_sent_q - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      path_sent_q <= '0;
    end else if (path_move) begin
      path_sent_q <= path_last ? '0 : path_sent_q + 1'b1;
    end
  end

  // Count the cycles the crossing packet has held the path, from its first row
  // to its last, and drop what is left of its hold with the last row
  assign path_crossing = path_move || path_started_q;
  assign path_hold_left = (order_head.hold > path_crossed_q) ? order_head.hold - path_crossed_q : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      path_started_q <= 1'b0;
      path_crossed_q <= '0;
    end else if (path_crossing) begin
      path_started_q <= !(path_move && path_last);
      path_crossed_q <= (path_move && path_last) ? '0 :
          path_crossed_q + TAKE_HOLD_W'(path_crossed_q != '1);
    end
  end

  always_comb begin
    pending_drop = '0;
    if (path_move && path_last) begin
      pending_drop = path_hold_left;
    end else if (path_crossing && path_hold_left != '0) begin
      pending_drop = TAKE_HOLD_W'(1);
    end
  end

  // Publish the pending cycles, saturated
  assign pending_count_next = pending_count_q + (order_push ? PENDING_COUNT_W'(accept_hold) : '0) -
      PENDING_COUNT_W'(pending_drop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_count_q <= '0;
      pending_q <= '0;
    end else if (order_push || path_crossing) begin
      pending_count_q <= pending_count_next;
      pending_q <= (pending_count_next > PENDING_COUNT_W'(2 ** XBAR_PENDING_W - 1)) ? '1 :
          XBAR_PENDING_W'(pending_count_next);
    end
  end

  assign pending = pending_q;
  assign output_wait = path_valid && !path_move;

  // Select the path source one cycle later, behind the input register. The
  // select is kept one-hot so that the 1,024-bit row select is an AND-OR.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q  <= 1'b0;
      write_select_q <= '0;
    end else begin
      write_valid_q <= path_move;
      if (path_move) begin
        write_select_q <= port_mask_t'(1) << path_source;
      end
    end
  end

  // Select the moved row of the path's source
  always_comb begin
    write_data = '0;
    for (int source = 0; source < NUM_PORTS; source++) begin
      write_data = write_data | (input_row[source] & {$bits(xbar_row_t) {write_select_q[source]}});
    end
  end

  // Stage rows in ring order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_row_q <= '0;
    end else if (write_valid_q) begin
      write_row_q <= next_row(write_row_q);
    end
  end

  // Count egress beats of each row as it is written, so the read side decides
  // from flops alone and the RAM output never reaches the read enable
  assign row_payload = write_data.first ? write_data.side.payload_dw : write_payload_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_payload_q <= '0;
    end else if (write_valid_q && write_data.first) begin
      write_payload_q <= write_data.side.payload_dw;
    end
  end

  always_comb begin
    logic [5:0] last_row_dw;
    last_row_dw = (row_payload[4:0] != '0) ? {1'b0, row_payload[4:0]} :
        ((row_payload == '0) ? 6'd0 : 6'd32);
    if (egress_beat_dw >= 6'd32) begin
      write_beats = 3'd1;
    end else if (egress_beat_dw >= 6'd16) begin
      write_beats = (!write_data.last || last_row_dw > 6'd16) ? 3'd2 : 3'd1;
    end else if (!write_data.last) begin
      write_beats = 3'd4;
    end else begin
      write_beats = (last_row_dw == '0) ? 3'd1 : 3'((last_row_dw + 6'd7) >> 3);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_last_q  <= '0;
      row_first_q <= '0;
      row_bad_q   <= '0;
      row_beats_q <= '0;
    end else if (write_valid_q) begin
      row_last_q[write_row_q]  <= write_data.last;
      row_first_q[write_row_q] <= write_data.first;
      row_bad_q[write_row_q]   <= write_data.bad_end;
      row_beats_q[write_row_q] <= write_beats;
    end
  end

  pza_ram_2p #(
      .WIDTH($bits(xbar_row_t)),
      .DEPTH(ROWS)
  ) u_stage (
      .clk          (clk),
      .read_enable  (read_enable),
      .read_address (read_row_q),
      .read_data    (row_head),
      .write_enable (write_valid_q),
      .write_address(write_row_q),
      .write_data   (write_data)
  );

  // Count free rows, booked rows count as used. Rows are given back a cycle
  // late, which only delays a booking, to keep the crossing handshake and the
  // RAM read enable out of the adder. A discarded take returns all its rows.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid_q <= 1'b0;
      release_rows_q  <= '0;
    end else begin
      release_valid_q <= read_enable || (path_move && path_last) || (accept_valid && accept_discard);
      release_rows_q  <= ROWS_FREE_W'(read_enable) + ((path_move && path_last) ? rows_unsent : '0) +
          ((accept_valid && accept_discard) ? ROWS_FREE_W'(accept_rows) : '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_free_q <= ROWS_FREE_W'(ROWS);
    end else if (book_valid || release_valid_q) begin
      rows_free_q <= rows_free_q - (book_valid ? ROWS_FREE_W'(book_rows) : '0) +
          (release_valid_q ? release_rows_q : '0);
    end
  end

  assign rows_free = rows_free_q;

  // Look up the row to read through a one-hot copy of its address. The RAM
  // address drives every macro of the row unbuffered, so no logic hangs on it.
  always_comb begin
    read_row_last  = 1'b0;
    read_row_first = 1'b0;
    read_row_bad   = 1'b0;
    read_row_beats = '0;
    for (int row = 0; row < ROWS; row++) begin
      read_row_last  = read_row_last | (read_onehot_q[row] & row_last_q[row]);
      read_row_first = read_row_first | (read_onehot_q[row] & row_first_q[row]);
      read_row_bad   = read_row_bad | (read_onehot_q[row] & row_bad_q[row]);
      read_row_beats = read_row_beats | ({3{read_onehot_q[row]}} & row_beats_q[row]);
    end
  end

  // Start a packet once two rows or all of it are staged
  always_comb begin
    if (read_in_packet_q) begin
      read_allowed = (staged_q != '0);
    end else begin
      read_allowed = (staged_q > (RowW + 1)'(1)) || (staged_q != '0 && read_row_last);
    end
  end

  // The RAM holds its read data between reads, so its output is the converter's row. The last
  // beat of a row moves to the hold register once it is the only beat left, and the next row
  // is read meanwhile. At x16 that is every row the egress does not take at once. A last beat
  // in the hold register then meets the first beat of the next packet, which is offered beside
  // it so that the egress can pack both into one link beat. A held first beat keeps its
  // sideband in the hold register, because the RAM output moves on to the next row.
  assign egress_valid = hold_valid_q || convert_valid_q;
  assign beat_taken = egress_valid && egress_ready;

  // Offer the next packet's first beat beside a held last beat. A first beat that also ends
  // its packet is offered only with a good end, because the egress finds that end from the
  // payload length alone.
  assign head_single = beats_q == 3'd1;
  assign next_ends = head_last_q && head_single;
  assign egress_next_valid = hold_valid_q && hold_last_q && convert_valid_q && head_first_q &&
      !(next_ends && head_bad_q);
  assign next_taken = egress_next_valid && egress_next_ready && egress_ready;

  // Count the beats of the RAM row still to go after this cycle. Both outcomes of the
  // egress handshake are decided from flops, so the readies from the egress only select.
  assign row_beat_taken = hold_valid_q ? next_taken : (convert_valid_q && egress_ready);
  assign beats_unsent = beats_q - {1'b0, beat_index_q};
  assign row_done_kept = convert_valid_q && beats_unsent == '0;
  assign row_done_taken = convert_valid_q && beats_unsent == 3'd1;
  assign capture_kept = convert_valid_q && beats_unsent == 3'd1 && read_allowed;
  assign capture_taken = convert_valid_q && beats_unsent == 3'd2 && read_allowed;
  assign hold_free = !hold_valid_q || egress_ready;
  assign row_done = row_beat_taken ? row_done_taken : row_done_kept;
  assign capture = (row_beat_taken ? capture_taken : capture_kept) && hold_free;
  assign read_enable = read_allowed && (!convert_valid_q || row_done || capture);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_q <= '0;
    end else if (write_valid_q != read_enable) begin
      staged_q <= write_valid_q ? staged_q + 1'b1 : staged_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_row_q <= '0;
      read_onehot_q <= ROWS'(1);
      read_in_packet_q <= 1'b0;
      head_first_q <= 1'b0;
      head_last_q <= 1'b0;
      head_bad_q <= 1'b0;
    end else if (read_enable) begin
      read_row_q <= next_row(read_row_q);
      read_onehot_q <= {read_onehot_q[ROWS-2:0], read_onehot_q[ROWS-1]};
      read_in_packet_q <= !read_row_last;
      head_first_q <= read_row_first;
      head_last_q <= read_row_last;
      head_bad_q <= read_row_bad;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      convert_valid_q <= 1'b0;
    end else if (read_enable || row_done) begin
      convert_valid_q <= read_enable;
    end
  end

  // Count beats of the row at the egress width
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_q <= 3'd1;
    end else if (read_enable) begin
      beats_q <= read_row_beats;
    end
  end

  assign last_beat = ({1'b0, beat_index_q} == beats_q - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_index_q <= '0;
    end else if (read_enable || row_beat_taken) begin
      beat_index_q <= read_enable ? '0 : beat_index_q + 1'b1;
    end
  end

  // Hold the last beat of the row. Slots that never run wider than x4 hold an x4 beat, and
  // slots that never run wider than x8 an x8 beat.
  assign last_index = 2'(beats_q - 1'b1);

  if (HOLD_BITS == MAX_BITS) begin : g_hold_x16
    always_comb begin
      capture_data = '0;
      if (egress_beat_dw >= 6'd32) begin
        capture_data = row_head.data;
      end else if (egress_beat_dw >= 6'd16) begin
        capture_data[MAX_BITS/2-1:0] = row_head.data[last_index[0]*(MAX_BITS/2)+:MAX_BITS/2];
      end else begin
        capture_data[MAX_BITS/4-1:0] = row_head.data[last_index*(MAX_BITS/4)+:MAX_BITS/4];
      end
    end
  end else if (HOLD_BITS > MAX_BITS / 4) begin : g_hold_x8
    always_comb begin
      if (egress_beat_dw >= 6'd16) begin
        capture_data = row_head.data[last_index[0]*(MAX_BITS/2)+:MAX_BITS/2];
      end else begin
        capture_data = {
          {(HOLD_BITS - MAX_BITS / 4) {1'b0}}, row_head.data[last_index*(MAX_BITS/4)+:MAX_BITS/4]
        };
      end
    end
  end else begin : g_hold_x4
    assign capture_data = row_head.data[last_index*(MAX_BITS/4)+:MAX_BITS/4];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
      hold_first_q <= 1'b0;
      hold_last_q  <= 1'b0;
      hold_bad_q   <= 1'b0;
    end else if (capture || beat_taken) begin
      hold_valid_q <= capture;
      if (capture) begin
        hold_first_q <= head_first_q && head_single;
        hold_last_q  <= head_last_q;
        hold_bad_q   <= head_bad_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (capture) begin
      hold_data_q <= capture_data;
    end
  end

  always_ff @(posedge clk) begin
    if (capture && head_first_q && head_single) begin
      hold_side_q <= row_head.side;
    end
  end

  // Present the beat in the low DWs
  always_comb begin
    egress_data = '0;
    if (hold_valid_q) begin
      egress_data[HOLD_BITS-1:0] = hold_data_q;
    end else if (egress_beat_dw >= 6'd32) begin
      egress_data = row_head.data;
    end else if (egress_beat_dw >= 6'd16) begin
      egress_data[MAX_BITS/2-1:0] = row_head.data[beat_index_q[0]*(MAX_BITS/2)+:MAX_BITS/2];
    end else begin
      egress_data[MAX_BITS/4-1:0] = row_head.data[beat_index_q*(MAX_BITS/4)+:MAX_BITS/4];
    end
  end

  assign egress_first = hold_valid_q ? hold_first_q :
      (convert_valid_q && row_head.first && beat_index_q == '0);
  assign egress_last = hold_valid_q ? hold_last_q : (convert_valid_q && row_head.last && last_beat);
  assign egress_bad_end = hold_valid_q ? hold_bad_q :
      (convert_valid_q && row_head.bad_end && last_beat);

  // Give the sideband of a held first beat from its register, and otherwise that of the row
  // at the RAM output, which belongs to the next packet whenever one is offered
  assign egress_side = (hold_valid_q && hold_first_q) ? hold_side_q : row_head.side;
  assign egress_next_side = row_head.side;

  always_comb begin
    egress_next_data = '0;
    if (egress_beat_dw >= 6'd32) begin
      egress_next_data = row_head.data[NEXT_BITS-1:0];
    end else if (egress_beat_dw >= 6'd16) begin
      egress_next_data[MAX_BITS/2-1:0] = row_head.data[MAX_BITS/2-1:0];
    end else begin
      egress_next_data[MAX_BITS/4-1:0] = row_head.data[MAX_BITS/4-1:0];
    end
  end

endmodule
