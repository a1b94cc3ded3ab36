// Throughput monitor

module pza_dv_throughput_monitor
  import pza_pkg::*;
  import pza_dv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input reader_state_e [NUM_PORTS-1:0] ingress_reader_state,
    input port_mask_t xbar_output_wait
);

  // Count each reader's activity and each waiting output while measuring
  always @(posedge clk) begin
    if (rst_n === 1'b1 && throughput_measuring) begin
      throughput_cycles++;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (!$isunknown(ingress_reader_state[port]) && int'(ingress_reader_state[port]) < 5) begin
          reader_state_cycles[port][int'(ingress_reader_state[port])]++;
        end else begin
          reader_unknown_cycles[port]++;
        end
        if (xbar_output_wait[port] === 1'b1) output_wait_cycles[port]++;
      end
    end
  end

endmodule

bind pza_tb pza_dv_throughput_monitor throughput_monitor (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ingress_reader_state(dut.ingress_reader_state),
    .xbar_output_wait    (dut.xbar_output_wait)
);
