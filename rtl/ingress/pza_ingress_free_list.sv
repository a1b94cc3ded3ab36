// Receive buffer free list

module pza_ingress_free_list
  import pza_ingress_pkg::*;
#(
    parameter int unsigned QUADS = 4,
    parameter int unsigned ROWS_PER_QUAD = 80,
    parameter int unsigned ROW_W = 7,
    localparam int unsigned ADDR_W = 2 + ROW_W,
    localparam int unsigned CAPACITY = QUADS * ROWS_PER_QUAD,
    localparam int unsigned POINTER_W = $clog2(CAPACITY),
    localparam int unsigned COUNT_W = $clog2(CAPACITY + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic [2:0] active_quads,

    // Two entries offered at a time
    output logic [1:0] head_valid,
    output logic [1:0][ADDR_W-1:0] head_addr,
    input logic [1:0] pop,

    // One entry returned at a time
    input logic push_valid,
    input logic [ADDR_W-1:0] push_addr,

    output logic [COUNT_W-1:0] free_count
);

  localparam int unsigned PREFETCH = 4;

  logic [1:0] fresh_quad_q;
  logic [ROW_W-1:0] fresh_row_q;
  logic fresh_done_q;
  logic fresh_take;

  logic [POINTER_W-1:0] write_pointer_q;
  logic [POINTER_W-1:0] read_pointer_q;
  logic [COUNT_W-1:0] stored_count_q;
  logic read_issue;
  logic read_issue_q1;
  logic [ADDR_W-1:0] ram_read_data;

  logic [PREFETCH-1:0][ADDR_W-1:0] buffer_addr_q;
  logic [2:0] buffer_count_q;
  logic [2:0] buffer_count_next;
  logic [1:0] head_valid_q;
  logic [1:0] pop_count;
  logic [3:0] space;
  logic refill_valid;
  logic [ADDR_W-1:0] refill_addr;
  logic [COUNT_W-1:0] handed_out_q;

  assign pop_count = 2'(pop[0]) + 2'(pop[1]);
  assign head_valid = head_valid_q;
  assign head_addr[0] = buffer_addr_q[0];
  assign head_addr[1] = buffer_addr_q[1];

  // Space left after this cycle, reads in flight counted
  assign space = 4'(PREFETCH) + 4'(pop_count) - 4'(buffer_count_q) - 4'(read_issue_q1);

  // Refill from never-used rows first, then from returned rows
  assign fresh_take = !fresh_done_q && (space != '0);
  assign read_issue = fresh_done_q && (stored_count_q != '0) && (space != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_quad_q <= '0;
      fresh_row_q  <= '0;
      fresh_done_q <= 1'b0;
    end else if (fresh_take) begin
      if (fresh_row_q == ROW_W'(ROWS_PER_QUAD - 1)) begin
        fresh_row_q  <= '0;
        fresh_quad_q <= fresh_quad_q + 1'b1;
        fresh_done_q <= (3'(fresh_quad_q) + 3'd1 >= active_quads);
      end else begin
        fresh_row_q <= fresh_row_q + 1'b1;
      end
    end
  end

  // Returned rows
  pza_ram_2p #(
      .WIDTH    (ADDR_W),
      .DEPTH    (CAPACITY),
      .FLOP_BITS(TABLE_FLOP_BITS)
  ) u_ram (
      .clk          (clk),
      .read_enable  (read_issue),
      .read_address (read_pointer_q),
      .read_data    (ram_read_data),
      .write_enable (push_valid),
      .write_address(write_pointer_q),
      .write_data   (push_addr)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
    end else if (push_valid) begin
      write_pointer_q <= (write_pointer_q == POINTER_W'(CAPACITY - 1)) ? '0 : write_pointer_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pointer_q <= '0;
    end else if (read_issue) begin
      read_pointer_q <= (read_pointer_q == POINTER_W'(CAPACITY - 1)) ? '0 : read_pointer_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored_count_q <= '0;
    end else if (push_valid != read_issue) begin
      stored_count_q <= push_valid ? stored_count_q + 1'b1 : stored_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_issue_q1 <= 1'b0;
    end else begin
      read_issue_q1 <= read_issue;
    end
  end

  // Shift out popped entries and append the refill
  assign refill_valid = fresh_take || read_issue_q1;
  assign refill_addr = read_issue_q1 ? ram_read_data : {fresh_quad_q, fresh_row_q};

  // Register the head valids with the count, because they start the granule
  // placement path of the store
  assign buffer_count_next = buffer_count_q - 3'(pop_count) + 3'(refill_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_count_q <= '0;
      head_valid_q   <= '0;
    end else if (refill_valid || pop_count != '0) begin
      buffer_count_q <= buffer_count_next;
      head_valid_q   <= {buffer_count_next > 3'd1, buffer_count_next != '0};
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < PREFETCH; slot++) begin
      logic [2:0] source;
      source = 3'(slot) + 3'(pop_count);
      if (source < buffer_count_q) begin
        buffer_addr_q[slot] <= buffer_addr_q[source[1:0]];
      end else if (source == buffer_count_q && refill_valid) begin
        buffer_addr_q[slot] <= refill_addr;
      end
    end
  end

  // Count entries handed out and not returned
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handed_out_q <= '0;
    end else if (pop_count != '0 || push_valid) begin
      handed_out_q <= handed_out_q + COUNT_W'(pop_count) - COUNT_W'(push_valid);
    end
  end

  assign free_count = COUNT_W'(active_quads) * COUNT_W'(ROWS_PER_QUAD) - handed_out_q;

endmodule
