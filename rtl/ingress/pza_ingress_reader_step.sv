// Receive buffer reader row steps

module pza_ingress_reader_step
  import pza_pkg::*;
  import pza_ingress_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Head job of the walk queue
    input logic head_valid,
    input logic head_is_transfer,
    input logic head_synthesized,
    input logic head_release_storage,
    input group_index_t head_group_index,
    input logic [SUB_BANK_W-1:0] head_first_bank,
    input granule_count_t head_expected,
    input granule_count_t head_actual,
    input logic head_actual_valid,
    input logic head_done,
    input logic head_status_bad,

    // Fetched group rows
    input logic [2:0] row_count,
    input group_index_t [1:0] row_head_index,
    input group_row_t [1:0] row_head_entries,
    input logic [1:0] row_head_complete,
    output logic [1:0] row_pop_count,
    input logic [1:0] row_free_valid,
    input group_index_t [1:0] row_free_index,

    // Room behind the payload read
    input logic output_room,

    // Step of this cycle
    output logic step_output,
    output logic step_free,
    output logic step_abort,
    output logic step_header_only,
    output logic job_done,
    output logic head_bad,
    output logic head_sent_q,
    output granule_count_t head_granules,
    output granule_count_t out_index_q,
    output logic [GRANULE_COUNT_W+1:0] out_start,
    output logic last_output,
    output logic lo_needed,
    output group_index_t hi_index,
    output group_index_t lo_index,
    output logic [SUB_BANKS-1:0] granule_used,
    output granule_addr_t [SUB_BANKS-1:0] granule_address
);

  typedef struct packed {
    group_index_t index;
    logic complete;
    group_row_t entries;
  } fetched_row_t;

  // Rows ready for the read stage
  fetched_row_t [1:0] row_fifo_q;

  for (genvar entry = 0; entry < 2; entry++) begin : g_row_head
    assign row_fifo_q[entry] = '{
            index: row_head_index[entry],
            complete: row_head_complete[entry],
            entries: row_head_entries[entry]
        };
  end

  // Stage A: one crossbar row or one free step per cycle
  logic carry_valid_q;
  fetched_row_t carry_row_q;
  logic head_aborted_q;

  logic head_known;
  granule_count_t head_outputs;
  logic [SUB_BANK_W-1:0] s0;
  logic head_transfer;

  assign s0 = head_first_bank;
  assign head_bad = !head_synthesized && head_status_bad;
  assign head_transfer = head_is_transfer && !head_aborted_q;

  always_comb begin
    if (head_synthesized) begin
      head_known = 1'b1;
      head_granules = '0;
    end else if (!head_transfer) begin
      head_known = head_actual_valid;
      head_granules = head_actual;
    end else begin
      head_known = 1'b1;
      head_granules = head_expected;
    end
    head_outputs = granule_count_t'((10'(head_granules) + 10'd7) >> 3);
  end

  // Keep the last row popped. A job that starts in that row uses it again,
  // as the fetch skipped it by the same rule.
  logic last_pop_valid_q;
  fetched_row_t last_pop_q;
  logic reuse_first;
  logic carry_now;

  assign reuse_first = (out_index_q == '0) && last_pop_valid_q && last_pop_q.complete &&
      (last_pop_q.index == head_group_index);
  assign carry_now = carry_valid_q || reuse_first;

  // Rows of the current output
  // Only the last row popped keeps its complete flag
  /* verilator lint_off UNUSEDSIGNAL */
  fetched_row_t hi_row;
  fetched_row_t lo_row;
  /* verilator lint_on UNUSEDSIGNAL */
  logic rows_ready;
  logic [1:0] pops_needed;

  always_comb begin
    out_start = (GRANULE_COUNT_W + 2)'(out_index_q) << 3;
    lo_needed = (s0 != '0) && ((GRANULE_COUNT_W + 2)'(head_granules) > out_start + 11'd8 - 11'(s0));
    if (carry_valid_q) begin
      hi_row = carry_row_q;
    end else if (reuse_first) begin
      hi_row = last_pop_q;
    end else begin
      hi_row = row_fifo_q[0];
    end
    lo_row = carry_now ? row_fifo_q[0] : row_fifo_q[1];
    pops_needed = 2'(!carry_now) + 2'(lo_needed);
    rows_ready = (row_count >= 3'(pops_needed));
    last_output = (out_index_q + 1'b1 >= head_outputs);
  end

  // Decide the step
  logic step_finish;
  logic finish_now;

  always_comb begin
    step_output = 1'b0;
    step_free = 1'b0;
    step_abort = 1'b0;
    step_header_only = 1'b0;
    step_finish = 1'b0;
    row_pop_count = '0;
    if (head_valid && head_known) begin
      if (head_transfer && !head_synthesized && head_bad) begin
        // The TLP ended bad: close the packet and keep freeing
        step_abort = output_room;
      end else if (out_index_q < head_outputs) begin
        if (rows_ready && (!last_output || head_done || !head_transfer) &&
            (output_room || !head_transfer)) begin
          step_output = head_transfer;
          step_free = !head_transfer;
          row_pop_count = pops_needed;
        end
      end else if (head_transfer && !head_sent_q) begin
        step_header_only = output_room && (head_done || head_synthesized);
      end else if (!head_release_storage || head_done) begin
        step_finish = 1'b1;
      end
    end
  end

  // Retire the job with its last row when nothing is left to wait for
  assign finish_now = step_header_only ||
      ((step_output || step_free) && last_output && (!head_release_storage || head_done));
  assign job_done = step_finish || finish_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_index_q <= '0;
      carry_valid_q <= 1'b0;
      head_aborted_q <= 1'b0;
      head_sent_q <= 1'b0;
    end else begin
      if (step_output || step_free) begin
        out_index_q   <= out_index_q + 1'b1;
        carry_valid_q <= lo_needed && !last_output;
        head_sent_q   <= 1'b1;
      end
      if (step_header_only) begin
        head_sent_q <= 1'b1;
      end
      if (step_abort) begin
        head_aborted_q <= 1'b1;
        head_sent_q <= 1'b1;
      end
      if (job_done) begin
        out_index_q <= '0;
        carry_valid_q <= 1'b0;
        head_aborted_q <= 1'b0;
        head_sent_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if ((step_output || step_free) && lo_needed) begin
      carry_row_q <= lo_row;
    end
  end

  // Track the last row popped, and forget it once the row is returned
  fetched_row_t popped_row;
  logic popped_freed;
  logic last_freed;

  assign popped_row = (row_pop_count == 2'd2) ? row_fifo_q[1] : row_fifo_q[0];
  assign popped_freed = (row_free_valid[0] && row_free_index[0] == popped_row.index) ||
      (row_free_valid[1] && row_free_index[1] == popped_row.index);
  assign last_freed = (row_free_valid[0] && row_free_index[0] == last_pop_q.index) ||
      (row_free_valid[1] && row_free_index[1] == last_pop_q.index);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_pop_valid_q <= 1'b0;
    end else if (row_pop_count != '0) begin
      last_pop_valid_q <= !popped_freed;
    end else if (last_freed) begin
      last_pop_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (row_pop_count != '0) begin
      last_pop_q <= popped_row;
    end
  end

  // Granules of the current output by sub-bank

  always_comb begin
    for (int unsigned bank = 0; bank < SUB_BANKS; bank++) begin
      logic [GRANULE_COUNT_W+1:0] index;
      if (3'(bank) >= s0) begin
        index = out_start + 11'(bank) - 11'(s0);
        granule_address[bank] = hi_row.entries[bank];
      end else begin
        index = out_start + 11'd8 + 11'(bank) - 11'(s0);
        granule_address[bank] = lo_row.entries[bank];
      end
      granule_used[bank] = (index < (GRANULE_COUNT_W + 2)'(head_granules));
    end
  end

  assign hi_index = hi_row.index;
  assign lo_index = lo_row.index;

endmodule
