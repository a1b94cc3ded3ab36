// Two-flop synchronizer

module pza_sync_2ff #(
    parameter int WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] async_data,
    output logic [WIDTH-1:0] sync_data
);

  logic [WIDTH-1:0] capture_q1;
  logic [WIDTH-1:0] capture_q2;

  // Sample twice in the destination clock
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_q1 <= RESET_VALUE;
      capture_q2 <= RESET_VALUE;
    end else begin
      capture_q1 <= async_data;
      capture_q2 <= capture_q1;
    end
  end

  assign sync_data = capture_q2;

endmodule
