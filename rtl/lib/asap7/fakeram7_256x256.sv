// ASAP7 fakeram7_256x256 simulation model

// The name and pins follow the platform macro, whose Liberty file has no function.
module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  logic [255:0] memory_data[256];

  // Write or read one word, holding the output on writes
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      memory_data[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= memory_data[addr_in];
    end
  end

endmodule
