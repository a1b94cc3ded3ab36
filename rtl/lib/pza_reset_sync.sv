// Reset synchronizer

module pza_reset_sync (
    input  logic clk,
    input  logic async_rst_n,
    output logic sync_rst_n
);

  logic release_q1;
  logic release_q2;

  // Assert at once, release after two edges
  always_ff @(posedge clk or negedge async_rst_n) begin
    if (!async_rst_n) begin
      release_q1 <= 1'b0;
      release_q2 <= 1'b0;
    end else begin
      release_q1 <= 1'b1;
      release_q2 <= release_q1;
    end
  end

  assign sync_rst_n = release_q2;

endmodule
