// ASAP7 fakeregfile_64x64 simulation model

// The name and pins follow the platform macro, whose Liberty file has no function.
module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  logic [63:0] memory_data[64];

  // Write under the bit mask
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      memory_data[waddr_in] <= (wdata_in & wmask_in) | (memory_data[waddr_in] & ~wmask_in);
    end
  end

  // Read one word, old data on a same-address write
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= memory_data[raddr_in];
    end
  end

endmodule
