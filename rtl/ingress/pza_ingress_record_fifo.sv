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
  logic read_issue;
  logic read_issue_q1;
  logic [WIDTH-1:0] ram_read_data;
  logic [BUFFER-1:0][WIDTH-1:0] buffer_q;
  logic pop_accept;
  logic direct;
  logic ram_push;
  logic [1:0] buffer_kept;

  assign pop_valid = (buffer_count_q != '0);
  assign pop_data = buffer_q[0];
  assign pop_accept = pop_valid && pop_ready;
  assign push_ready = (stored_count_q != COUNT_W'(DEPTH));
  assign buffer_kept = buffer_count_q - 2'(pop_accept);

  // Skip the RAM while it is empty, so an idle queue adds one cycle only
  assign direct = push_valid && (stored_count_q == '0) && !read_issue_q1 &&
      (buffer_kept < 2'(BUFFER));
  assign ram_push = push_valid && push_ready && !direct;
  assign read_issue = (stored_count_q != '0) && (3'(buffer_kept) + 3'(read_issue_q1) < 3'(BUFFER));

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
    end else begin
      // The depth need not be a power of two
      if (ram_push) begin
        write_pointer_q <= (write_pointer_q == POINTER_W'(DEPTH - 1)) ? '0 : write_pointer_q + 1'b1;
      end
      if (read_issue) begin
        read_pointer_q <= (read_pointer_q == POINTER_W'(DEPTH - 1)) ? '0 : read_pointer_q + 1'b1;
      end
      if (ram_push != read_issue) begin
        stored_count_q <= ram_push ? stored_count_q + 1'b1 : stored_count_q - 1'b1;
      end
      read_issue_q1 <= read_issue;
    end
  end

  // Output buffer takes RAM data or a direct push, never both in one cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_count_q <= '0;
    end else begin
      buffer_count_q <= buffer_kept + 2'(read_issue_q1 || direct);
    end
  end

  always_ff @(posedge clk) begin
    if (pop_accept) begin
      buffer_q[0] <= buffer_q[1];
    end
    if (read_issue_q1) begin
      buffer_q[buffer_kept[0]] <= ram_read_data;
    end else if (direct) begin
      buffer_q[buffer_kept[0]] <= push_data;
    end
  end

endmodule
