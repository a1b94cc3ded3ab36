// FIFO bench

module pza_fifo_bench #(
    parameter int WIDTH   = 16,
    parameter int DEPTH   = 4,
    parameter bit USE_RAM = 1'b0,
    parameter int CYCLES  = 12000
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   error_count
);

  logic push_valid;
  logic push_ready;
  logic [WIDTH-1:0] push_data;
  logic pop_valid;
  logic pop_ready;
  logic [WIDTH-1:0] pop_data;
  logic [WIDTH-1:0] expected_queue[$];
  logic first_after_reset;
  logic [WIDTH+31:0] random_bits;
  int cycle;
  int phase;
  int push_percent;
  int pop_percent;
  int full_rate_pops;
  int push_count;
  int pop_count;

  if (USE_RAM) begin : g_ram
    pza_fifo_ram #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(push_valid),
        .push_ready(push_ready),
        .push_data (push_data),
        .pop_valid (pop_valid),
        .pop_ready (pop_ready),
        .pop_data  (pop_data)
    );
  end else begin : g_flops
    pza_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(push_valid),
        .push_ready(push_ready),
        .push_data (push_data),
        .pop_valid (pop_valid),
        .pop_ready (pop_ready),
        .pop_data  (pop_data)
    );
  end

  // Phases: random, fill under backpressure, drain, full rate
  assign phase = (cycle / 1000) % 4;
  always_comb begin
    case (phase)
      0: begin
        push_percent = 50;
        pop_percent  = 50;
      end
      1: begin
        push_percent = 90;
        pop_percent  = 10;
      end
      2: begin
        push_percent = 10;
        pop_percent  = 90;
      end
      default: begin
        push_percent = 100;
        pop_percent  = 100;
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_queue.delete();
      push_valid <= 1'b0;
      pop_ready <= 1'b0;
      first_after_reset <= 1'b1;
      if (cycle == 0) begin
        error_count <= 0;
        done <= 1'b0;
        full_rate_pops <= 0;
        push_count <= 0;
        pop_count <= 0;
      end
    end else if (!done) begin
      // Check popped data against the reference queue
      if (pop_valid && pop_ready) begin
        pop_count <= pop_count + 1;
        if (phase == 3 && cycle % 1000 >= 100) full_rate_pops <= full_rate_pops + 1;
        if (expected_queue.size() == 0) begin
          $display("FAIL fifo W%0d D%0d ram %0d cycle %0d: pop from empty FIFO", WIDTH, DEPTH,
                   USE_RAM, cycle);
          error_count <= error_count + 1;
        end else if (pop_data !== expected_queue.pop_front()) begin
          $display("FAIL fifo W%0d D%0d ram %0d cycle %0d: wrong data", WIDTH, DEPTH, USE_RAM,
                   cycle);
          error_count <= error_count + 1;
        end
      end
      if (push_valid && push_ready) begin
        expected_queue.push_back(push_data);
        push_count <= push_count + 1;
      end

      // Offer new data only once the last offer is taken
      if (!push_valid || push_ready) begin
        push_valid <= first_after_reset || ($urandom_range(99) < push_percent);
        for (int word = 0; word < (WIDTH + 31) / 32; word++) begin
          random_bits[word*32+:32] = $urandom;
        end
        push_data <= random_bits[WIDTH-1:0];
      end
      pop_ready <= first_after_reset || ($urandom_range(99) < pop_percent);
      first_after_reset <= 1'b0;

      cycle <= cycle + 1;
      if (cycle % 4000 == 3999) begin
        $display("fifo W%0d D%0d ram %0d: cycle %0d, %0d pushed, %0d popped", WIDTH, DEPTH,
                 USE_RAM, cycle + 1, push_count, pop_count);
      end
      if (cycle == CYCLES - 1) begin
        // Full-rate phases must move one entry a cycle once filled
        if (full_rate_pops < (CYCLES / 4000) * 890) begin
          $display("FAIL fifo W%0d D%0d ram %0d: %0d pops in full-rate phases", WIDTH, DEPTH,
                   USE_RAM, full_rate_pops);
          error_count <= error_count + 1;
        end
        $display("fifo W%0d D%0d ram %0d: %0d pushed, %0d popped, %0d full-rate pops, %0d errors",
                 WIDTH, DEPTH, USE_RAM, push_count, pop_count, full_rate_pops, error_count);
        done <= 1'b1;
      end
    end
  end

endmodule
