// RAM macro equivalence bench

module pza_ram_equiv_bench #(
    parameter int WIDTH = 128,
    parameter int DEPTH = 64,
    parameter bit TWO_PORT = 1'b0,
    parameter int FLOP_BITS = 4096,
    parameter int CYCLES = 6000,
    localparam int AddressWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   error_count
);

  logic read_enable;
  logic write_enable;
  logic [AddressWidth-1:0] read_address;
  logic [AddressWidth-1:0] write_address;
  logic [WIDTH-1:0] write_data;
  logic [WIDTH-1:0] tiled_read_data;
  logic [WIDTH-1:0] model_read_data;
  logic [WIDTH-1:0] expected_data;
  logic [WIDTH-1:0] reference_data[DEPTH];
  logic [WIDTH+31:0] random_bits;
  logic read_seen;
  int cycle;
  int read_count;

  // Tiled wrapper and flop model, side by side
  if (TWO_PORT) begin : g_two_port
    pza_ram_2p #(
        .WIDTH    (WIDTH),
        .DEPTH    (DEPTH),
        .FLOP_BITS(FLOP_BITS)
    ) u_tiled (
        .clk          (clk),
        .read_enable  (read_enable),
        .read_address (read_address),
        .read_data    (tiled_read_data),
        .write_enable (write_enable),
        .write_address(write_address),
        .write_data   (write_data)
    );

    pza_ram_2p_flops #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_model (
        .clk          (clk),
        .read_enable  (read_enable),
        .read_address (read_address),
        .read_data    (model_read_data),
        .write_enable (write_enable),
        .write_address(write_address),
        .write_data   (write_data)
    );

    if (WIDTH * DEPTH > FLOP_BITS) begin : g_report
      initial begin
        $display("ram 2p %0dx%0d: %0d rows by %0d columns of %0dx%0d macros", DEPTH, WIDTH,
                 u_tiled.g_macros.u_macros.Rows, u_tiled.g_macros.u_macros.Columns,
                 u_tiled.g_macros.u_macros.MacroDepth, u_tiled.g_macros.u_macros.MacroWidth);
      end
    end
  end else begin : g_one_port
    pza_ram_1p #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_tiled (
        .clk         (clk),
        .read_enable (read_enable),
        .write_enable(write_enable),
        .address     (read_enable ? read_address : write_address),
        .write_data  (write_data),
        .read_data   (tiled_read_data)
    );

    pza_ram_1p_flops #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_model (
        .clk         (clk),
        .read_enable (read_enable),
        .write_enable(write_enable),
        .address     (read_enable ? read_address : write_address),
        .write_data  (write_data),
        .read_data   (model_read_data)
    );

    if (WIDTH * DEPTH > 4096) begin : g_report
      initial begin
        $display("ram 1p %0dx%0d: %0d rows by %0d columns of %0dx256 macros", DEPTH, WIDTH,
                 u_tiled.g_macros.u_macros.Rows, u_tiled.g_macros.u_macros.Columns,
                 u_tiled.g_macros.u_macros.MacroDepth);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_enable <= 1'b0;
      write_enable <= 1'b0;
      read_seen <= 1'b0;
      cycle <= 0;
      read_count <= 0;
      error_count <= 0;
      done <= 1'b0;
    end else if (!done) begin
      // Both builds hold the last read, and match the reference
      if (read_seen && (tiled_read_data !== expected_data || model_read_data !== expected_data))
      begin
        $display("FAIL ram %0dx%0d two-port %0d cycle %0d: tiled %h model %h expected %h", DEPTH,
                 WIDTH, TWO_PORT, cycle, tiled_read_data, model_read_data, expected_data);
        error_count <= error_count + 1;
      end
      if (read_enable) begin
        expected_data <= reference_data[read_address];
        read_seen <= 1'b1;
        read_count <= read_count + 1;
      end
      if (write_enable) reference_data[write_address] <= write_data;

      // Fill every word first, then mix reads and writes
      for (int word = 0; word < (WIDTH + 31) / 32; word++) begin
        random_bits[word*32+:32] = $urandom;
      end
      write_data <= random_bits[WIDTH-1:0];
      if (cycle < DEPTH) begin
        write_enable  <= 1'b1;
        write_address <= AddressWidth'(cycle);
        read_enable   <= 1'b0;
      end else begin
        read_address  <= AddressWidth'($urandom_range(DEPTH - 1));
        write_address <= AddressWidth'($urandom_range(DEPTH - 1));
        if (TWO_PORT) begin
          read_enable  <= ($urandom_range(99) < 60);
          write_enable <= ($urandom_range(99) < 60);
        end else begin
          case ($urandom_range(
              4
          ))
            0, 1: begin
              read_enable  <= 1'b1;
              write_enable <= 1'b0;
            end
            2, 3: begin
              read_enable  <= 1'b0;
              write_enable <= 1'b1;
            end
            default: begin
              read_enable  <= 1'b0;
              write_enable <= 1'b0;
            end
          endcase
        end
      end

      cycle <= cycle + 1;
      if (cycle == CYCLES - 1) begin
        $display("ram %0dx%0d two-port %0d: %0d reads compared, %0d errors", DEPTH, WIDTH,
                 TWO_PORT, read_count, error_count);
        done <= 1'b1;
      end
    end
  end

endmodule
