// RAM-backed FIFO

module pza_fifo_ram #(
    parameter int WIDTH = 128,
    parameter int DEPTH = 64,
    localparam int PointerWidth = $clog2(DEPTH),
    localparam int CountWidth = $clog2(DEPTH + 1)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             push_valid,
    output logic             push_ready,
    input  logic [WIDTH-1:0] push_data,
    output logic             pop_valid,
    input  logic             pop_ready,
    output logic [WIDTH-1:0] pop_data
);

  localparam int PrefetchDepth = 2;

  logic [PointerWidth-1:0] write_pointer_q;
  logic [PointerWidth-1:0] read_pointer_q;
  logic [CountWidth-1:0] stored_count_q;
  logic [1:0] prefetch_count_q;
  logic push_accept;
  logic pop_accept;
  logic read_issue;
  logic read_issue_q1;
  logic [WIDTH-1:0] ram_read_data;
  // Room is reserved at read issue, so the prefetch buffer never refuses.
  /* verilator lint_off UNUSEDSIGNAL */
  logic prefetch_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign push_ready = (stored_count_q != CountWidth'(DEPTH));
  assign push_accept = push_valid & push_ready;
  assign pop_accept = pop_valid & pop_ready;

  // Read ahead while the prefetch buffer and reads in flight leave room
  assign read_issue = (stored_count_q != '0) &&
      ((prefetch_count_q != 2'(PrefetchDepth)) || pop_accept);

  pza_ram_2p #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk          (clk),
      .read_enable  (read_issue),
      .read_address (read_pointer_q),
      .read_data    (ram_read_data),
      .write_enable (push_accept),
      .write_address(write_pointer_q),
      .write_data   (push_data)
  );

  // Catch read data one cycle after the read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_issue_q1 <= 1'b0;
    end else begin
      read_issue_q1 <= read_issue;
    end
  end

  // Hold read data until popped
  pza_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(PrefetchDepth)
  ) u_prefetch (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(read_issue_q1),
      .push_ready(prefetch_push_ready),
      .push_data (ram_read_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data)
  );

  // Advance pointers and counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
    end else if (push_accept) begin
      write_pointer_q <= write_pointer_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pointer_q <= '0;
    end else if (read_issue) begin
      read_pointer_q <= read_pointer_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored_count_q <= '0;
    end else if (push_accept != read_issue) begin
      stored_count_q <= push_accept ? stored_count_q + 1'b1 : stored_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefetch_count_q <= '0;
    end else if (read_issue != pop_accept) begin
      prefetch_count_q <= read_issue ? prefetch_count_q + 1'b1 : prefetch_count_q - 1'b1;
    end
  end

endmodule
