// Receive buffer reader group row fetch

module pza_ingress_reader_fetch
  import pza_pkg::*;
  import pza_ingress_pkg::*;
#(
    parameter int unsigned GROUP_ROWS = 128,
    parameter int unsigned WRITE_QUEUE = 4,
    localparam int unsigned GROUP_INDEX_LOCAL_W = $clog2(GROUP_ROWS),
    localparam int unsigned ROW_FIFO = 4
) (
    input logic clk,
    input logic rst_n,

    // Job being fetched
    input logic fetch_valid,
    input logic fetch_known,
    input granule_count_t fetch_granules,
    input logic fetch_done,
    input logic fetch_transfer,
    input hdr_index_t fetch_hdr_index,
    input group_index_t fetch_group_index,
    input logic [SUB_BANK_W-1:0] fetch_first_bank,
    input granule_count_t fetch_expected,
    input logic fetch_started,
    input logic fetch_skipped,
    output logic fetch_next_job,
    output logic fetch_free,

    // First row of a stored transfer ahead of its walk entry
    input logic early_valid,
    input group_index_t early_group_index,
    input logic early_many_rows,
    output logic early_issue,
    output logic early_skip,

    // Group rows returned to the free list
    input logic [1:0] row_free_valid,
    input group_index_t [1:0] row_free_index,

    // Write side state
    input logic store_open_valid,
    input hdr_index_t store_open_index,
    input granule_count_t store_open_placed,
    input group_index_t store_active_row,
    input group_row_t store_active_entries,
    input logic [WRITE_QUEUE-1:0] store_pending_valid,
    input group_write_t [WRITE_QUEUE-1:0] store_pending,
    input logic store_group_write_q5,
    input group_index_t store_group_index_q5,
    input group_index_t store_link_next_q5,

    // Group table read
    output logic reader_group_read_q,
    output group_index_t reader_group_index_q,
    input logic [RX_GROUP_BITS-1:0] group_read_data,

    // Rows toward stage A, the oldest two shown
    input logic [1:0] row_pop_count,
    output logic [2:0] row_count,
    output group_index_t [1:0] row_head_index,
    output group_row_t [1:0] row_head_entries,
    output logic [1:0] row_head_complete
);

  function automatic granule_count_t rows_of(logic [SUB_BANK_W-1:0] first_bank,
                                             granule_count_t granules);
    if (granules == '0) return '0;
    return granule_count_t'((10'(first_bank) + 10'(granules) + 10'd7) >> 3);
  endfunction

  granule_count_t fetch_row_q;
  granule_count_t rows_issued;
  logic link_read;
  // Quad bits above the slot's own quads are always zero
  /* verilator lint_off UNUSEDSIGNAL */
  group_index_t link_address;
  /* verilator lint_on UNUSEDSIGNAL */
  group_index_t link_data;
  logic link_bypass_q;
  group_index_t link_bypass_next_q;
  group_index_t next_index;
  logic fetch_issue;
  logic row_issue;
  logic row_room;
  logic [2:0] rows_in_flight_q;
  logic [2:0] row_fifo_count_q;
  granule_count_t fetch_rows;
  granule_count_t fetch_need;
  logic fetch_allowed;

  // Remember the last row issued. A job whose first row is that row, and
  // that row was complete when read, skips it, because stage A still holds it.
  logic last_valid_q;
  logic last_complete_q;
  group_index_t last_index_q;
  logic skip_now;
  logic early_match;

  function automatic logic last_match(logic valid, logic complete, group_index_t last,
                                      group_index_t index);
    return valid && complete && (last == index);
  endfunction

  assign skip_now = fetch_valid && (fetch_row_q == '0) && !fetch_started && !fetch_skipped &&
      last_match(
      last_valid_q, last_complete_q, last_index_q, fetch_group_index
  );
  assign early_match = last_match(last_valid_q, last_complete_q, last_index_q, early_group_index);

  assign fetch_rows = rows_of(fetch_first_bank, fetch_granules);
  assign rows_issued = fetch_row_q + granule_count_t'(fetch_started) +
      granule_count_t'(fetch_skipped) + granule_count_t'(skip_now);
  assign next_index = link_bypass_q ? link_bypass_next_q : link_data;

  always_comb begin
    logic [GRANULE_COUNT_W+1:0] row_end;
    row_end = ((GRANULE_COUNT_W + 2)'(rows_issued) << 3) + 11'd8 - 11'(fetch_first_bank);
    fetch_need = (row_end > 11'(fetch_expected)) ? fetch_expected : granule_count_t'(row_end);
    if (fetch_done) begin
      fetch_allowed = fetch_known;
    end else begin
      fetch_allowed = store_open_valid && (store_open_index == fetch_hdr_index) &&
          (store_open_placed >= fetch_need);
    end
    row_room = (rows_in_flight_q + row_fifo_count_q < 3'(ROW_FIFO));
    fetch_issue = fetch_valid && fetch_allowed && (rows_issued < fetch_rows) && row_room;
    fetch_next_job = fetch_valid && fetch_known && (fetch_done || fetch_transfer) &&
        ((rows_issued >= fetch_rows) || (fetch_issue && rows_issued + 1'b1 >= fetch_rows));
    fetch_free = !fetch_valid || (fetch_next_job && !fetch_issue);
  end

  // Keep the early issue apart, because the reader's early request depends on fetch_free.
  // An early job that skips its first row is fetched ahead only if it surely
  // has a second row.
  assign early_issue = early_valid && (!early_match || early_many_rows) && !fetch_issue && row_room;
  assign early_skip = early_match;
  assign row_issue = fetch_issue || early_issue;

  // Follow the links of the TLP's rows
  group_index_t fetch_address;
  always_comb begin
    if (early_issue) begin
      fetch_address = early_match ? next_index : early_group_index;
    end else if (rows_issued == '0) begin
      fetch_address = fetch_group_index;
    end else begin
      fetch_address = next_index;
    end
  end

  assign link_read = row_issue;
  assign link_address = fetch_address;

  pza_ram_2p #(
      .WIDTH(GROUP_INDEX_W),
      .DEPTH(GROUP_ROWS)
  ) u_links (
      .clk          (clk),
      .read_enable  (link_read),
      .read_address (link_address[GROUP_INDEX_LOCAL_W-1:0]),
      .read_data    (link_data),
      .write_enable (store_group_write_q5),
      .write_address(store_group_index_q5[GROUP_INDEX_LOCAL_W-1:0]),
      .write_data   (store_link_next_q5)
  );

  // Rows not yet in the group table come from the write side
  logic row_bypass;
  group_row_t row_bypass_entries;
  logic next_bypass;
  group_index_t next_bypass_index;

  always_comb begin
    row_bypass = 1'b0;
    row_bypass_entries = '0;
    next_bypass = 1'b0;
    next_bypass_index = '0;
    if (store_group_write_q5 && store_group_index_q5 == fetch_address) begin
      next_bypass = 1'b1;
      next_bypass_index = store_link_next_q5;
    end
    for (int unsigned entry = 0; entry < WRITE_QUEUE; entry++) begin
      if (store_pending_valid[entry] && store_pending[entry].index == fetch_address) begin
        row_bypass = 1'b1;
        row_bypass_entries = store_pending[entry].row;
        next_bypass = 1'b1;
        next_bypass_index = store_pending[entry].next;
      end
    end
    if (fetch_address == store_active_row) begin
      row_bypass = 1'b1;
      row_bypass_entries = store_active_entries;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_row_q <= '0;
      link_bypass_q <= 1'b0;
      reader_group_read_q <= 1'b0;
    end else begin
      if (fetch_next_job) begin
        fetch_row_q <= '0;
      end else if (fetch_issue || skip_now) begin
        fetch_row_q <= fetch_row_q + granule_count_t'(fetch_issue) + granule_count_t'(skip_now);
      end
      if (row_issue) begin
        link_bypass_q <= next_bypass;
      end
      reader_group_read_q <= row_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (row_issue) begin
      link_bypass_next_q   <= next_bypass_index;
      reader_group_index_q <= fetch_address;
    end
  end

  // Track the last row issued, and forget it once the row is returned
  logic row_complete;

  assign row_complete = (fetch_address != store_active_row);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
      last_complete_q <= 1'b0;
      last_index_q <= '0;
    end else if (row_issue) begin
      last_valid_q <= 1'b1;
      last_complete_q <= row_complete;
      last_index_q <= fetch_address;
    end else if ((row_free_valid[0] && row_free_index[0] == last_index_q) ||
                 (row_free_valid[1] && row_free_index[1] == last_index_q)) begin
      last_valid_q <= 1'b0;
    end
  end

  // Carry bypassed rows beside the group table read
  logic [1:0] row_stage_valid_q;
  logic [1:0] row_stage_bypass_q;
  logic [1:0] row_stage_complete_q;
  group_row_t [1:0] row_stage_entries_q;
  group_index_t [1:0] row_stage_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_stage_valid_q <= '0;
    end else begin
      row_stage_valid_q <= {row_stage_valid_q[0], row_issue};
    end
  end

  always_ff @(posedge clk) begin
    row_stage_bypass_q <= {row_stage_bypass_q[0], row_bypass};
    row_stage_complete_q <= {row_stage_complete_q[0], row_complete};
    row_stage_entries_q <= {row_stage_entries_q[0], row_bypass_entries};
    row_stage_index_q <= {row_stage_index_q[0], fetch_address};
  end

  // Rows ready for the read stage
  typedef struct packed {
    group_index_t index;
    logic complete;
    group_row_t entries;
  } fetched_row_t;

  fetched_row_t [ROW_FIFO-1:0] row_fifo_q;
  fetched_row_t row_arrival;

  assign row_arrival.index = row_stage_index_q[1];
  assign row_arrival.complete = row_stage_complete_q[1];
  assign row_arrival.entries = row_stage_bypass_q[1] ? row_stage_entries_q[1] : unpack_group_row(
      group_read_data
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_in_flight_q <= '0;
      row_fifo_count_q <= '0;
    end else begin
      rows_in_flight_q <= rows_in_flight_q + 3'(row_issue) - 3'(row_stage_valid_q[1]);
      row_fifo_count_q <= row_fifo_count_q + 3'(row_stage_valid_q[1]) - 3'(row_pop_count);
    end
  end

  // Keep the rows not popped. An arriving row that is popped at once is never stored.
  always_ff @(posedge clk) begin
    logic [1:0] kept;
    kept = 2'(row_fifo_count_q - 3'(row_pop_count));
    for (int unsigned entry = 0; entry < ROW_FIFO; entry++) begin
      if (3'(entry) + 3'(row_pop_count) < row_fifo_count_q) begin
        row_fifo_q[entry] <= row_fifo_q[3'(entry)+3'(row_pop_count)];
      end
    end
    if (row_stage_valid_q[1] && 3'(row_pop_count) <= row_fifo_count_q) begin
      row_fifo_q[kept] <= row_arrival;
    end
  end

  // Show the arriving row behind the stored ones, so the read stage can use it
  // in the cycle the group table returns it
  assign row_count = row_fifo_count_q + 3'(row_stage_valid_q[1]);

  always_comb begin
    for (int unsigned entry = 0; entry < 2; entry++) begin
      row_head_index[entry] = row_fifo_q[entry].index;
      row_head_entries[entry] = row_fifo_q[entry].entries;
      row_head_complete[entry] = row_fifo_q[entry].complete;
      if (row_fifo_count_q == 3'(entry)) begin
        row_head_index[entry] = row_arrival.index;
        row_head_entries[entry] = row_arrival.entries;
        row_head_complete[entry] = row_arrival.complete;
      end
    end
  end

endmodule
