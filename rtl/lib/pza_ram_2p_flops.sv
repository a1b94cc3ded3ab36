// Two-port RAM model

module pza_ram_2p_flops #(
    parameter int WIDTH = 128,
    parameter int DEPTH = 64,
    localparam int AddressWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                    clk,
    input  logic                    read_enable,
    input  logic [AddressWidth-1:0] read_address,
    output logic [       WIDTH-1:0] read_data,
    input  logic                    write_enable,
    input  logic [AddressWidth-1:0] write_address,
    input  logic [       WIDTH-1:0] write_data
);

  logic [WIDTH-1:0] memory_data[DEPTH];

  // Write one word
  always_ff @(posedge clk) begin
    if (write_enable) begin
      memory_data[write_address] <= write_data;
    end
  end

  // Read one word, old data on a same-address write
  always_ff @(posedge clk) begin
    if (read_enable) begin
      read_data <= memory_data[read_address];
    end
  end

endmodule
