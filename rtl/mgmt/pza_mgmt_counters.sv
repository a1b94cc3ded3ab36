// Traffic and error counters of one port

module pza_mgmt_counters
  import pza_pkg::*;
  import pza_mgmt_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic active,

    // Events of this port
    input count_event_t ingress_count,
    input count_event_t egress_count,
    input error_event_t link_error,
    input link_error_count_t link_error_count,
    input error_event_t ingress_error,
    input error_event_t hotplug_error,
    input error_event_t cfg_error,

    // Clear one counter
    input logic clear_valid,
    input logic [COUNT_WORD_W-1:0] clear_word,

    // Read one word; a traffic word also gives its high half and pending carry
    input logic [COUNT_WORD_W-1:0] read_word,
    output logic [31:0] read_low,
    output logic [31:0] read_high,
    output logic read_carry
);

  localparam int unsigned STEP_W = ERROR_COUNT_W + 1;
  localparam error_event_t KIND_RECEIVER_ERROR = '{receiver_error: 1'b1, default: 1'b0};
  localparam error_event_t KIND_BAD_TLP = '{bad_tlp: 1'b1, default: 1'b0};
  localparam error_event_t KIND_BAD_DLLP = '{bad_dllp: 1'b1, default: 1'b0};

  // Registered increments
  logic [NUM_TRAFFIC-1:0][5:0] traffic_step_q;
  logic [NUM_ERROR_KINDS-1:0][STEP_W-1:0] error_step_q;

  // Take the link's count where a beat can hold several errors of one kind
  logic [NUM_ERROR_KINDS-1:0][ERROR_COUNT_W-1:0] link_step;

  always_comb begin
    for (int kind = 0; kind < NUM_ERROR_KINDS; kind++) begin
      if (KIND_RECEIVER_ERROR[kind]) link_step[kind] = link_error_count.receiver_error;
      else if (KIND_BAD_TLP[kind]) link_step[kind] = link_error_count.bad_tlp;
      else if (KIND_BAD_DLLP[kind]) link_step[kind] = link_error_count.bad_dllp;
      else link_step[kind] = ERROR_COUNT_W'(link_error[kind]);
    end
  end

  // Counter state
  logic [NUM_TRAFFIC-1:0][31:0] traffic_low_q;
  logic [NUM_TRAFFIC-1:0] traffic_carry_q;
  logic [NUM_TRAFFIC-1:0][31:0] traffic_high_q;
  logic [NUM_ERROR_KINDS-1:0][31:0] error_count_q;

  // Register the increments of each cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      traffic_step_q <= '0;
      error_step_q   <= '0;
    end else begin
      traffic_step_q[TRAFFIC_TLP_IN]  <= active ? 6'(ingress_count.tlps) : '0;
      traffic_step_q[TRAFFIC_TLP_OUT] <= active ? 6'(egress_count.tlps) : '0;
      traffic_step_q[TRAFFIC_DW_IN]   <= active ? ingress_count.dws : '0;
      traffic_step_q[TRAFFIC_DW_OUT]  <= active ? egress_count.dws : '0;
      for (int kind = 0; kind < NUM_ERROR_KINDS; kind++) begin
        error_step_q[kind] <= !active ? '0 : STEP_W'(link_step[kind]) + STEP_W'(ingress_error[kind])
            + STEP_W'(hotplug_error[kind]) + STEP_W'(cfg_error[kind]);
      end
    end
  end

  // Count traffic in two 32-bit halves, the carry entering the high half a cycle later
  for (genvar counter = 0; counter < NUM_TRAFFIC; counter++) begin : g_traffic
    logic clear;

    assign clear = clear_valid && clear_word[COUNT_WORD_W-1:1] == (COUNT_WORD_W - 1)'(counter);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        traffic_low_q[counter]   <= '0;
        traffic_carry_q[counter] <= 1'b0;
        traffic_high_q[counter]  <= '0;
      end else if (clear) begin
        traffic_low_q[counter]   <= 32'(traffic_step_q[counter]);
        traffic_carry_q[counter] <= 1'b0;
        traffic_high_q[counter]  <= '0;
      end else begin
        {traffic_carry_q[counter], traffic_low_q[counter]} <= 33'(traffic_low_q[counter])
            + 33'(traffic_step_q[counter]);
        traffic_high_q[counter] <= traffic_high_q[counter] + 32'(traffic_carry_q[counter]);
      end
    end
  end

  // Count errors, saturating
  for (genvar kind = 0; kind < NUM_ERROR_KINDS; kind++) begin : g_error
    logic clear;
    logic [32:0] sum;

    assign clear = clear_valid && clear_word == COUNT_WORD_W'(COUNT_ERROR_WORD + kind);
    assign sum   = 33'(error_count_q[kind]) + 33'(error_step_q[kind]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        error_count_q[kind] <= '0;
      end else if (clear) begin
        error_count_q[kind] <= 32'(error_step_q[kind]);
      end else if (error_step_q[kind] != '0) begin
        error_count_q[kind] <= sum[32] ? '1 : sum[31:0];
      end
    end
  end

  // Select the word read
  always_comb begin
    read_low   = '0;
    read_high  = '0;
    read_carry = 1'b0;
    if (read_word < COUNT_WORD_W'(COUNT_ERROR_WORD)) begin
      read_low   = traffic_low_q[read_word[TRAFFIC_W:1]];
      read_high  = traffic_high_q[read_word[TRAFFIC_W:1]];
      read_carry = traffic_carry_q[read_word[TRAFFIC_W:1]];
    end
    for (int kind = 0; kind < NUM_ERROR_KINDS; kind++) begin
      if (read_word == COUNT_WORD_W'(COUNT_ERROR_WORD + kind)) read_low = error_count_q[kind];
    end
  end

endmodule
