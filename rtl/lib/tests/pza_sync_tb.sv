// Synchronizer test

module pza_sync_tb;

  localparam int Width = 8;

  logic clk = 1'b0;
  logic async_rst_n = 1'b1;
  logic sync_rst_n;
  logic [Width-1:0] async_data;
  logic [Width-1:0] sync_data;
  logic [Width-1:0] history[3];
  int error_count = 0;

  always #5 clk = ~clk;

  pza_reset_sync u_reset_sync (
      .clk        (clk),
      .async_rst_n(async_rst_n),
      .sync_rst_n (sync_rst_n)
  );

  pza_sync_2ff #(
      .WIDTH      (Width),
      .RESET_VALUE(8'h5a)
  ) u_sync (
      .clk       (clk),
      .rst_n     (sync_rst_n),
      .async_data(async_data),
      .sync_data (sync_data)
  );

  task automatic check(input logic condition, input string message);
    if (!condition) begin
      $display("FAIL pza_sync_tb at %0t: %s", $time, message);
      error_count++;
    end
  endtask

  // Release takes two edges, assertion none
  task automatic reset_cycle(input int release_offset);
    #(release_offset);
    async_rst_n = 1'b0;
    #1;
    check(!sync_rst_n, "reset not asserted at once");
    repeat (3) @(posedge clk);
    #1 check(sync_data == 8'h5a, "synchronizer not at its reset value");
    #1 async_rst_n = 1'b1;
    @(posedge clk);
    #1 check(!sync_rst_n, "reset released after one edge");
    @(posedge clk);
    #1 check(sync_rst_n, "reset not released after two edges");
  endtask

  initial begin
    $display("pza_sync_tb: reset synchronizer and two-flop synchronizer");
    async_data = '0;
    reset_cycle(3);

    // Data arrives two edges later
    $display("pza_sync_tb: random data through the synchronizer");
    for (int cycle = 0; cycle < 2000; cycle++) begin
      @(negedge clk);
      async_data = Width'($urandom);
      history[2] = history[1];
      history[1] = history[0];
      history[0] = async_data;
      @(posedge clk);
      #1;
      if (cycle >= 2) check(sync_data == history[1], "data not delayed by two edges");
    end

    // Reset again in mid-traffic, off the clock edge
    $display("pza_sync_tb: reset in mid-traffic");
    reset_cycle(2);
    @(negedge clk);
    async_data = 8'hc3;
    repeat (2) @(posedge clk);
    #1 check(sync_data == 8'hc3, "first value after reset lost");

    if (error_count == 0) begin
      $display("PASS pza_sync_tb: reset and data synchronizers");
    end else begin
      $display("FAIL pza_sync_tb: %0d errors", error_count);
      $fatal(1);
    end
    $finish;
  end

endmodule
