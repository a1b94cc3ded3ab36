// Flop FIFO

module pza_fifo #(
    parameter int WIDTH = 64,
    parameter int DEPTH = 4,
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

  // Packed, so synthesis keeps the entries in flops instead of inferring a memory
  logic [DEPTH-1:0][WIDTH-1:0] entry_data;
  logic [PointerWidth-1:0] write_pointer_q;
  logic [PointerWidth-1:0] read_pointer_q;
  logic [CountWidth-1:0] fill_count_q;
  logic push_accept;
  logic pop_accept;

  assign push_ready = (fill_count_q != CountWidth'(DEPTH));
  assign pop_valid = (fill_count_q != '0);
  assign push_accept = push_valid & push_ready;
  assign pop_accept = pop_valid & pop_ready;
  assign pop_data = entry_data[read_pointer_q];

  // Store pushed entries
  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
    always_ff @(posedge clk) begin
      if (push_accept && write_pointer_q == PointerWidth'(entry)) begin
        entry_data[entry] <= push_data;
      end
    end
  end

  // Advance pointers and count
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
    end else if (pop_accept) begin
      read_pointer_q <= read_pointer_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_count_q <= '0;
    end else if (push_accept != pop_accept) begin
      fill_count_q <= push_accept ? fill_count_q + 1'b1 : fill_count_q - 1'b1;
    end
  end

endmodule
