// Header record queue

module pza_ingress_record_fifo
  import pza_ingress_pkg::*;
#(
    parameter int unsigned WIDTH = 16,
    parameter int unsigned DEPTH = 64,
    localparam int unsigned POINTER_W = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic push_valid,
    output logic push_ready,
    input logic [WIDTH-1:0] push_data,
    output logic pop_valid,
    input logic pop_ready,
    output logic [WIDTH-1:0] pop_data
);

  localparam int unsigned BUFFER = 2;

  logic [POINTER_W-1:0] write_pointer_q;
  logic [POINTER_W-1:0] read_pointer_q;
  logic [COUNT_W-1:0] stored_count_q;
  logic [1:0] buffer_count_q;
  logic read_issue_q1;
  logic [WIDTH-1:0] ram_read_data;
  logic [BUFFER-1:0][WIDTH-1:0] buffer_q;
  logic [WIDTH-1:0] incoming;
  logic read_issue;
  logic ram_push;

  assign pop_valid  = (buffer_count_q != '0);
  assign pop_data   = buffer_q[0];
  assign push_ready = (stored_count_q != COUNT_W'(DEPTH));
  assign incoming   = read_issue_q1 ? ram_read_data : push_data;

  // Advance the pointers, the depth need not be a power of two
  logic [POINTER_W-1:0] write_pointer_step;
  logic [POINTER_W-1:0] read_pointer_step;

  assign write_pointer_step = (write_pointer_q == POINTER_W'(DEPTH - 1)) ? '0 :
      write_pointer_q + 1'b1;
  assign read_pointer_step = (read_pointer_q == POINTER_W'(DEPTH - 1)) ? '0 : read_pointer_q + 1'b1;

  // Work out the next state with and without a pop from registered state, so
  // the pop, which comes late from the check stage, only picks one at the end
  logic [1:0] case_read_issue;
  logic [1:0] case_ram_push;
  logic [1:0][POINTER_W-1:0] case_write_pointer;
  logic [1:0][POINTER_W-1:0] case_read_pointer;
  logic [1:0][COUNT_W-1:0] case_stored_count;
  logic [1:0][1:0] case_buffer_count;
  logic [1:0][BUFFER-1:0][WIDTH-1:0] case_buffer;
  logic [1:0] case_direct;

  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic direct;
  /* verilator lint_on UNUSEDSIGNAL */

  assign direct = case_direct[pop_ready];

  for (genvar popped = 0; popped < 2; popped++) begin : g_case
    logic [1:0] kept;
    logic bypass;

    assign kept = buffer_count_q - 2'(popped == 1 && pop_valid);

    // Skip the RAM while it is empty, so an idle queue adds one cycle only
    assign bypass = push_valid && (stored_count_q == '0) && !read_issue_q1 && (kept < 2'(BUFFER));
    assign case_ram_push[popped] = push_valid && push_ready && !bypass;
    assign case_read_issue[popped] = (stored_count_q != '0) &&
        (3'(kept) + 3'(read_issue_q1) < 3'(BUFFER));

    assign case_write_pointer[popped] = case_ram_push[popped] ? write_pointer_step :
        write_pointer_q;
    assign case_read_pointer[popped] = case_read_issue[popped] ? read_pointer_step : read_pointer_q;
    assign case_stored_count[popped] = stored_count_q + COUNT_W'(case_ram_push[popped]) -
        COUNT_W'(case_read_issue[popped]);
    assign case_buffer_count[popped] = kept + 2'(read_issue_q1 || bypass);

    // Take RAM data or a direct push behind the kept entries, never both
    for (genvar slot = 0; slot < BUFFER; slot++) begin : g_slot
      logic [WIDTH-1:0] shifted;

      if (slot + 1 < BUFFER) begin : g_shift
        assign shifted = (popped == 1 && pop_valid) ? buffer_q[slot+1] : buffer_q[slot];
      end else begin : g_last
        assign shifted = buffer_q[slot];
      end

      assign case_buffer[popped][slot] = ((read_issue_q1 || bypass) && kept[0] == 1'(slot)) ?
          incoming : shifted;
    end

    assign case_direct[popped] = bypass;
  end

  assign read_issue = case_read_issue[pop_ready];
  assign ram_push   = case_ram_push[pop_ready];

  pza_ram_2p #(
      .WIDTH    (WIDTH),
      .DEPTH    (DEPTH),
      .FLOP_BITS(TABLE_FLOP_BITS)
  ) u_ram (
      .clk          (clk),
      .read_enable  (read_issue),
      .read_address (read_pointer_q),
      .read_data    (ram_read_data),
      .write_enable (ram_push),
      .write_address(write_pointer_q),
      .write_data   (push_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      stored_count_q  <= '0;
      read_issue_q1   <= 1'b0;
      buffer_count_q  <= '0;
    end else begin
      write_pointer_q <= case_write_pointer[pop_ready];
      read_pointer_q  <= case_read_pointer[pop_ready];
      stored_count_q  <= case_stored_count[pop_ready];
      read_issue_q1   <= read_issue;
      buffer_count_q  <= case_buffer_count[pop_ready];
    end
  end

  always_ff @(posedge clk) begin
    if (pop_valid || read_issue_q1 || push_valid) begin
      buffer_q <= case_buffer[pop_ready];
    end
  end

endmodule
