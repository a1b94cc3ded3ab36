// FIFO checker

module pza_fifo_checker #(
    parameter int CAPACITY = 4,
    parameter int COUNT_WIDTH = 3
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   push_valid,
    input logic                   push_ready,
    input logic                   pop_valid,
    input logic                   pop_ready,
    input logic [COUNT_WIDTH-1:0] fill_count
);

  logic push_accept;
  logic pop_accept;

  assign push_accept = push_valid & push_ready;
  assign pop_accept  = pop_valid & pop_ready;

  // Require a power-of-two capacity, because pointers wrap
  initial begin
    a_capacity_power_of_two : assert (CAPACITY >= 2 && (CAPACITY & (CAPACITY - 1)) == 0);
  end

  // Forbid a push when full or a pop when empty
  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_accept |-> fill_count < COUNT_WIDTH'(CAPACITY));

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop_accept |-> fill_count != '0);

  // Keep the count in bounds and in step with the handshakes
  a_count_in_bounds :
  assert property (@(posedge clk) disable iff (!rst_n) fill_count <= COUNT_WIDTH'(CAPACITY));

  a_count_tracks :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> fill_count == $past(
      fill_count + COUNT_WIDTH'(push_accept) - COUNT_WIDTH'(pop_accept)
  ));

  // Hold offered data until taken
  a_pop_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid && !pop_ready |=> pop_valid);

endmodule

bind pza_fifo pza_fifo_checker #(
    .CAPACITY   (DEPTH),
    .COUNT_WIDTH(CountWidth)
) u_fifo_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .fill_count(fill_count_q)
);

// The RAM part of the deep FIFO pops into its prefetch buffer.
bind pza_fifo_ram pza_fifo_checker #(
    .CAPACITY   (DEPTH),
    .COUNT_WIDTH(CountWidth)
) u_fifo_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .pop_valid (stored_count_q != '0),
    .pop_ready (read_issue),
    .fill_count(stored_count_q)
);
