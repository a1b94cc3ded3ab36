// Two-port RAM wrapper

module pza_ram_2p #(
    parameter int WIDTH = 128,
    parameter int DEPTH = 64,
    // Read only where macros exist
    /* verilator lint_off UNUSEDPARAM */
    parameter int FLOP_BITS = 4096,
    /* verilator lint_on UNUSEDPARAM */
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

  // Pick macros or flops. The flow takes no array over 4,096 bits in flops, and
  // a smaller FLOP_BITS moves small tables to macros, because a flop bit with
  // its write enable and read select costs about five cells.
`ifdef PZA_ASAP7
  localparam bit UseMacros = (WIDTH * DEPTH > ((FLOP_BITS < 4096) ? FLOP_BITS : 4096));
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (UseMacros) begin : g_macros
    pza_ram_2p_macros #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_macros (
        .clk          (clk),
        .read_enable  (read_enable),
        .read_address (read_address),
        .read_data    (read_data),
        .write_enable (write_enable),
        .write_address(write_address),
        .write_data   (write_data)
    );
  end else begin : g_flops
    pza_ram_2p_flops #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_flops (
        .clk          (clk),
        .read_enable  (read_enable),
        .read_address (read_address),
        .read_data    (read_data),
        .write_enable (write_enable),
        .write_address(write_address),
        .write_data   (write_data)
    );
  end

endmodule
