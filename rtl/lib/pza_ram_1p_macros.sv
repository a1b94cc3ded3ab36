// Single-port RAM tiled from ASAP7 macros

module pza_ram_1p_macros #(
    parameter int WIDTH = 128,
    parameter int DEPTH = 64,
    localparam int AddressWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                    clk,
    input  logic                    read_enable,
    input  logic                    write_enable,
    input  logic [AddressWidth-1:0] address,
    input  logic [       WIDTH-1:0] write_data,
    output logic [       WIDTH-1:0] read_data
);

  // Choose the macro that wastes the fewest bits
  localparam int MacroWidth = 256;
  localparam int Columns = (WIDTH + MacroWidth - 1) / MacroWidth;
  localparam int ShallowBits = Columns * ((DEPTH + 63) / 64) * 64 * MacroWidth;
  localparam int DeepBits = Columns * ((DEPTH + 255) / 256) * 256 * MacroWidth;
  localparam bit UseDeep = (DeepBits <= ShallowBits);
  localparam int MacroDepth = UseDeep ? 256 : 64;
  localparam int MacroAddressWidth = $clog2(MacroDepth);
  localparam int Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
  localparam int RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int PaddedWidth = Columns * MacroWidth;

  logic [MacroAddressWidth+RowWidth-1:0] address_wide;
  logic [MacroAddressWidth-1:0] macro_address;
  logic [RowWidth-1:0] address_row;
  logic [RowWidth-1:0] read_row_q;
  logic [PaddedWidth-1:0] write_data_padded;
  logic [PaddedWidth-1:0] row_read_data[Rows];
  // Macro bits above WIDTH are written as zero and never read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PaddedWidth-1:0] read_data_padded;
  /* verilator lint_on UNUSEDSIGNAL */

  // Split the address into row and macro address
  always_comb begin
    address_wide = '0;
    address_wide[AddressWidth-1:0] = address;
    write_data_padded = '0;
    write_data_padded[WIDTH-1:0] = write_data;
  end

  assign macro_address = address_wide[MacroAddressWidth-1:0];
  assign address_row   = address_wide[MacroAddressWidth+:RowWidth];

  // Remember the row being read
  always_ff @(posedge clk) begin
    if (read_enable) begin
      read_row_q <= address_row;
    end
  end

  // Select the row read last cycle
  always_comb begin
    read_data_padded = '0;
    for (int row = 0; row < Rows; row++) begin
      if (read_row_q == RowWidth'(row)) begin
        read_data_padded = read_data_padded | row_read_data[row];
      end
    end
  end

  assign read_data = read_data_padded[WIDTH-1:0];

  // Tile the macros
  for (genvar row = 0; row < Rows; row++) begin : g_row
    logic row_select;
    assign row_select = (address_row == RowWidth'(row));

    for (genvar column = 0; column < Columns; column++) begin : g_column
      if (UseDeep) begin : g_deep
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  ((read_enable | write_enable) & row_select),
            .we_in  (write_enable & row_select),
            .addr_in(macro_address),
            .wd_in  (write_data_padded[column*MacroWidth+:MacroWidth]),
            .rd_out (row_read_data[row][column*MacroWidth+:MacroWidth])
        );
      end else begin : g_shallow
        fakeram7_64x256 u_macro (
            .clk    (clk),
            .ce_in  ((read_enable | write_enable) & row_select),
            .we_in  (write_enable & row_select),
            .addr_in(macro_address),
            .wd_in  (write_data_padded[column*MacroWidth+:MacroWidth]),
            .rd_out (row_read_data[row][column*MacroWidth+:MacroWidth])
        );
      end
    end
  end

endmodule
