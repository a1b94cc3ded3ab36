// Round-robin arbiter bench

module pza_rr_arb_bench #(
    parameter int N = 9,
    parameter int CYCLES = 20000
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   error_count
);

  logic [N-1:0] request;
  logic advance;
  logic [N-1:0] grant;
  logic [N-1:0] expected_grant;
  int last_index;
  int wait_count[N];
  int worst_wait;
  int cycle;
  int request_percent;
  int drop_percent;

  pza_rr_arb #(
      .N(N)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(request),
      .advance(advance),
      .grant  (grant)
  );

  // Round-robin reference, starting after requester 0
  always_comb begin
    expected_grant = '0;
    for (int step = N; step >= 1; step--) begin
      if (request[(last_index+step)%N]) begin
        expected_grant = '0;
        expected_grant[(last_index+step)%N] = 1'b1;
      end
    end
  end

  // Change traffic density every 2,000 cycles
  always_comb begin
    case ((cycle / 2000) % 4)
      0: begin
        request_percent = 95;
        drop_percent = 0;
      end
      1: begin
        request_percent = 30;
        drop_percent = 10;
      end
      2: begin
        request_percent = 70;
        drop_percent = 3;
      end
      default: begin
        request_percent = 100;
        drop_percent = 0;
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request <= '0;
      advance <= 1'b0;
      last_index <= 0;
      worst_wait <= 0;
      cycle <= 0;
      done <= 1'b0;
      error_count <= 0;
      for (int index = 0; index < N; index++) wait_count[index] <= 0;
    end else if (!done) begin
      // Compare with the reference
      if (grant !== expected_grant) begin
        $display("FAIL N=%0d cycle %0d: request %b grant %b expected %b", N, cycle, request, grant,
                 expected_grant);
        error_count <= error_count + 1;
      end

      // Measure the wait of each held request in used grants
      if (advance && grant != '0) begin
        for (int index = 0; index < N; index++) begin
          if (grant[index]) begin
            last_index <= index;
            wait_count[index] <= 0;
            if (wait_count[index] + 1 > worst_wait) worst_wait <= wait_count[index] + 1;
            if (wait_count[index] + 1 > N) begin
              $display("FAIL N=%0d cycle %0d: requester %0d waited %0d grants", N, cycle, index,
                       wait_count[index] + 1);
              error_count <= error_count + 1;
            end
          end else if (request[index]) begin
            wait_count[index] <= wait_count[index] + 1;
          end
        end
      end

      // Hold requests until granted, with some withdrawn
      for (int index = 0; index < N; index++) begin
        if (request[index] && !(advance && grant[index])) begin
          if ($urandom_range(99) < drop_percent) begin
            request[index] <= 1'b0;
            wait_count[index] <= 0;
          end
        end else begin
          request[index] <= ($urandom_range(99) < request_percent);
          if (!(advance && grant[index])) wait_count[index] <= 0;
        end
      end
      advance <= ($urandom_range(99) < 85);

      cycle   <= cycle + 1;
      if (cycle % 5000 == 4999) begin
        $display("pza_rr_arb N=%0d: cycle %0d, worst wait %0d grants", N, cycle + 1, worst_wait);
      end
      if (cycle == CYCLES - 1) begin
        $display("pza_rr_arb N=%0d: worst wait %0d grants, limit %0d, %0d errors", N, worst_wait,
                 N, error_count);
        done <= 1'b1;
      end
    end
  end

endmodule
