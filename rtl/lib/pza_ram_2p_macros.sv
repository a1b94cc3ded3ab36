// Two-port RAM tiled from ASAP7 macros

module pza_ram_2p_macros #(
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

  // Choose the macro that wastes the fewest bits
  localparam int Bits128x64 = ((WIDTH + 63) / 64) * ((DEPTH + 127) / 128) * 128 * 64;
  localparam int Bits64x64 = ((WIDTH + 63) / 64) * ((DEPTH + 63) / 64) * 64 * 64;
  localparam int Bits32x46 = ((WIDTH + 45) / 46) * ((DEPTH + 31) / 32) * 32 * 46;
  localparam int MacroKind = (Bits128x64 <= Bits64x64 && Bits128x64 <= Bits32x46) ? 2 :
      (Bits64x64 <= Bits32x46) ? 1 : 0;
  localparam int MacroWidth = (MacroKind == 0) ? 46 : 64;
  localparam int MacroDepth = (MacroKind == 2) ? 128 : (MacroKind == 1) ? 64 : 32;
  localparam int MacroAddressWidth = $clog2(MacroDepth);
  localparam int Columns = (WIDTH + MacroWidth - 1) / MacroWidth;
  localparam int Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
  localparam int RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int PaddedWidth = Columns * MacroWidth;

  logic [MacroAddressWidth+RowWidth-1:0] read_address_wide;
  logic [MacroAddressWidth+RowWidth-1:0] write_address_wide;
  logic [MacroAddressWidth-1:0] read_macro_address;
  logic [MacroAddressWidth-1:0] write_macro_address;
  logic [RowWidth-1:0] read_row;
  logic [RowWidth-1:0] write_row;
  logic [RowWidth-1:0] read_row_q;
  logic [PaddedWidth-1:0] write_data_padded;
  logic [PaddedWidth-1:0] row_read_data[Rows];
  // Macro bits above WIDTH are written as zero and never read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PaddedWidth-1:0] read_data_padded;
  /* verilator lint_on UNUSEDSIGNAL */

  // Split the addresses into row and macro address
  always_comb begin
    read_address_wide = '0;
    read_address_wide[AddressWidth-1:0] = read_address;
    write_address_wide = '0;
    write_address_wide[AddressWidth-1:0] = write_address;
    write_data_padded = '0;
    write_data_padded[WIDTH-1:0] = write_data;
  end

  assign read_macro_address = read_address_wide[MacroAddressWidth-1:0];
  assign write_macro_address = write_address_wide[MacroAddressWidth-1:0];
  assign read_row = read_address_wide[MacroAddressWidth+:RowWidth];
  assign write_row = write_address_wide[MacroAddressWidth+:RowWidth];

  // Remember the row being read
  always_ff @(posedge clk) begin
    if (read_enable) begin
      read_row_q <= read_row;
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
    logic read_select;
    logic write_select;
    assign read_select  = read_enable & (read_row == RowWidth'(row));
    assign write_select = write_enable & (write_row == RowWidth'(row));

    for (genvar column = 0; column < Columns; column++) begin : g_column
      if (MacroKind == 2) begin : g_128x64
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (read_select),
            .raddr_in (read_macro_address),
            .rdata_out(row_read_data[row][column*MacroWidth+:MacroWidth]),
            .wen_in   (write_select),
            .waddr_in (write_macro_address),
            .wdata_in (write_data_padded[column*MacroWidth+:MacroWidth]),
            .wmask_in ({MacroWidth{1'b1}})
        );
      end else if (MacroKind == 1) begin : g_64x64
        fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (read_select),
            .raddr_in (read_macro_address),
            .rdata_out(row_read_data[row][column*MacroWidth+:MacroWidth]),
            .wen_in   (write_select),
            .waddr_in (write_macro_address),
            .wdata_in (write_data_padded[column*MacroWidth+:MacroWidth]),
            .wmask_in ({MacroWidth{1'b1}})
        );
      end else begin : g_32x46
        fakeregfile_32x46 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (read_select),
            .raddr_in (read_macro_address),
            .rdata_out(row_read_data[row][column*MacroWidth+:MacroWidth]),
            .wen_in   (write_select),
            .waddr_in (write_macro_address),
            .wdata_in (write_data_padded[column*MacroWidth+:MacroWidth]),
            .wmask_in ({MacroWidth{1'b1}})
        );
      end
    end
  end

endmodule
