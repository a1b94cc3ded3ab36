// INTx virtual wire aggregation of the upstream port

module pza_egress_intx
  import pza_pkg::*;
  import pza_egress_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Upstream reset clears every source without messages
    input logic clear_all,

    // INTx message or clear marker taken for transmission
    input logic decide_valid,
    input port_t decide_source,
    input intx_op_e decide_op,
    input logic [1:0] decide_pin,

    // Wires whose OR changes with this message
    output logic [INTX_WIRES-1:0] send_wires,
    output logic send_assert
);

  logic [NUM_PORTS-1:0][INTX_WIRES-1:0] source_q;
  logic [NUM_PORTS-1:0][INTX_WIRES-1:0] source_next;
  logic [INTX_WIRES-1:0] wire_before;
  logic [INTX_WIRES-1:0] wire_after;

  // Apply the operation to the source's bits
  always_comb begin
    source_next = source_q;
    if (decide_valid) begin
      case (decide_op)
        INTX_ASSERT: source_next[decide_source][decide_pin] = 1'b1;
        INTX_DEASSERT: source_next[decide_source][decide_pin] = 1'b0;
        INTX_CLEAR: source_next[decide_source] = '0;
        default: ;
      endcase
    end
  end

  // Compare the OR of each wire before and after
  always_comb begin
    wire_before = '0;
    wire_after  = '0;
    for (int source = 0; source < NUM_PORTS; source++) begin
      wire_before |= source_q[source];
      wire_after |= source_next[source];
    end
  end

  assign send_assert = decide_op == INTX_ASSERT;
  assign send_wires = (!decide_valid || clear_all) ? '0 :
      (send_assert ? (wire_after & ~wire_before) : (wire_before & ~wire_after));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      source_q <= '0;
    end else if (clear_all) begin
      source_q <= '0;
    end else if (decide_valid) begin
      source_q <= source_next;
    end
  end

endmodule
