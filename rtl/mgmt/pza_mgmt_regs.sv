// Management registers on the core clock

module pza_mgmt_regs
  import pza_pkg::*;
  import pza_mgmt_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input lane_mode_e strap_lane_mode,

    // Handshake with the APB side
    input logic request_valid,
    input mgmt_request_t request,
    output logic response_valid,
    output mgmt_response_t response,

    // Counter and error events per port
    input count_event_t [NUM_PORTS-1:0] ingress_count,
    input count_event_t [NUM_PORTS-1:0] egress_count,
    input error_event_t [NUM_PORTS-1:0] link_error,
    input link_error_count_t [NUM_PORTS-1:0] link_error_count,
    input error_event_t [NUM_PORTS-1:0] ingress_error,
    input error_event_t [NUM_PORTS-1:0] hotplug_error,
    input error_event_t [NUM_PORTS-1:0] cfg_error,

    // Containment and routing controls
    output error_event_t [NUM_PORTS-1:0] contain_mask,
    output port_mask_t contain_trigger,
    output port_mask_t contain_release,
    output logic [15:0] tracker_timeout,
    output logic [NUM_PORTS-1:0][NUM_PORTS-1:0] p2p_allow,
    input contain_status_t [NUM_PORTS-1:0] contain_status,
    input port_mask_t contain_event,
    input port_mask_t tracker_timeout_event,
    output logic irq
);

  localparam int unsigned PortIndexW = $clog2(NUM_PORTS);

  // Access sequencing
  logic request_seen;
  logic armed_q;
  logic access_start;
  logic access_q1;
  logic response_valid_q;
  mgmt_response_t response_q;

  // Address decode of the request
  logic [11:0] word_addr;
  logic [IRQ_W-1:0] byte_mask;
  logic [PortIndexW-1:0] reg_port;
  logic reg_port_valid;
  logic [PortIndexW-1:0] count_port;
  logic [COUNT_WORD_W-1:0] count_word;
  logic count_hit;
  logic count_traffic_high;
  logic count_traffic_low;
  logic decode_hit;
  logic [31:0] reg_value;
  logic write_strobe;

  // Fields of the addressed port
  error_event_t mask_value;
  contain_status_t status_value;
  port_mask_t p2p_value;
  logic [31:0] count_low_value;
  logic [31:0] count_high_value;
  logic count_carry_value;

  // Registers
  error_event_t [NUM_PORTS-1:0] contain_mask_q;
  port_mask_t trigger_q;
  port_mask_t release_q;
  logic [15:0] timeout_q;
  logic [IRQ_W-1:0] irq_status_q;
  logic [IRQ_W-1:0] irq_enable_q;
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;
  logic [IRQ_W-1:0] irq_field;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] p2p_q;
  logic irq_q;
  port_mask_t active;

  // Counters
  logic [NUM_PORTS-1:0][31:0] count_low;
  logic [NUM_PORTS-1:0][31:0] count_high;
  port_mask_t count_carry;
  logic count_clear;

  // Read pipeline
  logic read_slverr_q1;
  logic read_low_q1;
  logic read_high_q1;
  logic [31:0] read_value_q1;
  logic [31:0] read_count_high_q1;
  logic read_count_carry_q1;
  logic [31:0] snapshot_q;

  assign active = active_ports(lane_mode_normalize(strap_lane_mode));

  // Take each request once, and only after seeing the line low since reset
  pza_sync_2ff #(
      .WIDTH(1)
  ) u_request_sync (
      .clk(clk),
      .rst_n(rst_n),
      .async_data(request_valid),
      .sync_data(request_seen)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
    end else if (!request_seen) begin
      armed_q <= 1'b1;
    end
  end

  assign access_start = armed_q && request_seen && !response_valid_q && !access_q1;

  // Decode the address
  assign word_addr = {request.addr[11:2], 2'b00};

  assign byte_mask = IRQ_W'({
    {8{request.strb[3]}}, {8{request.strb[2]}}, {8{request.strb[1]}}, {8{request.strb[0]}}
  });

  always_comb begin
    reg_port = PortIndexW'(word_addr[5:2]);
    reg_port_valid = word_addr[5:2] < 4'(NUM_PORTS);
    count_port = word_addr[10:COUNT_BLOCK_SHIFT] - 4'(REG_COUNT >> COUNT_BLOCK_SHIFT);
    count_word = COUNT_WORD_W'(word_addr[COUNT_BLOCK_SHIFT-1:2]);
    count_hit = word_addr >= REG_COUNT
        && word_addr < REG_COUNT + 12'(NUM_PORTS << COUNT_BLOCK_SHIFT)
        && word_addr[COUNT_BLOCK_SHIFT-1:2] < 5'(COUNT_WORDS);
    count_traffic_low = count_hit && count_word < COUNT_WORD_W'(COUNT_ERROR_WORD) && !count_word[0];
    count_traffic_high = count_hit && count_word < COUNT_WORD_W'(COUNT_ERROR_WORD) && count_word[0];
  end

  // Select the addressed port's fields, reading zero beyond the last port
  always_comb begin
    mask_value = '0;
    status_value = '0;
    p2p_value = '0;
    count_low_value = '0;
    count_high_value = '0;
    count_carry_value = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (reg_port == PortIndexW'(port)) begin
        mask_value = contain_mask_q[port];
        status_value = contain_status[port];
        p2p_value = p2p_q[port];
      end
      if (count_port == PortIndexW'(port)) begin
        count_low_value   = count_low[port];
        count_high_value  = count_high[port];
        count_carry_value = count_carry[port];
      end
    end
  end

  // Assemble the register read
  always_comb begin
    decode_hit = 1'b1;
    reg_value = '0;
    irq_field = '0;
    irq_field[NUM_PORTS-1:1] = '1;
    irq_field[IRQ_AGE_OUT_SHIFT+1+:NUM_PORTS-1] = '1;
    if (count_hit) begin
      reg_value = count_low_value;
    end else begin
      case (word_addr[11:6])
        6'h00: begin
          case (word_addr[5:2])
            4'h0: reg_value = ID_VALUE;
            4'h1: reg_value = {7'd0, active, 14'd0, strap_lane_mode};
            4'h2, 4'h3: reg_value = '0;
            4'h4: reg_value = {16'd0, timeout_q};
            4'h5: reg_value = 32'(irq_status_q);
            4'h6: reg_value = 32'(irq_enable_q);
            default: decode_hit = 1'b0;
          endcase
        end
        6'h01: begin
          decode_hit = reg_port_valid;
          reg_value  = 32'(mask_value);
        end
        6'h02: begin
          decode_hit = reg_port_valid;
          reg_value = reg_port == '0 ? '0 : {
            28'd0,
            status_value.quiet,
            status_value.cause,
            status_value.triggered
          };
        end
        6'h03: begin
          decode_hit = reg_port_valid;
          reg_value  = 32'(p2p_value);
        end
        default: decode_hit = 1'b0;
      endcase
    end
  end

  // Perform writes in the access cycle
  assign write_strobe = access_start && request.write && decode_hit && request.strb != '0;
  assign count_clear = write_strobe && count_hit;
  assign irq_clear = write_strobe && word_addr == REG_IRQ_STATUS ?
      request.wdata[IRQ_W-1:0] & byte_mask[IRQ_W-1:0] & irq_field : '0;

  always_comb begin
    irq_set = '0;
    for (int port = 1; port < NUM_PORTS; port++) begin
      irq_set[port] = contain_event[port];
      irq_set[IRQ_AGE_OUT_SHIFT+port] = tracker_timeout_event[port];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
      timeout_q <= TRACKER_TIMEOUT_RESET;
    end else if (write_strobe) begin
      if (word_addr == REG_IRQ_ENABLE) begin
        irq_enable_q <= (irq_enable_q & ~(byte_mask[IRQ_W-1:0] & irq_field))
            | (request.wdata[IRQ_W-1:0] & byte_mask[IRQ_W-1:0] & irq_field);
      end
      if (word_addr == REG_TRACKER_TIMEOUT) begin
        timeout_q <= (timeout_q & ~byte_mask[15:0]) | (request.wdata[15:0] & byte_mask[15:0]);
      end
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port_regs
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        p2p_q[port] <= '1;
      end else if (write_strobe && word_addr == REG_P2P_MASK + 12'(4 * port)) begin
        p2p_q[port] <= (p2p_q[port] & ~byte_mask[NUM_PORTS-1:0])
            | (request.wdata[NUM_PORTS-1:0] & byte_mask[NUM_PORTS-1:0]);
      end
    end

    // Port 0 has no containment mask
    if (port == UPSTREAM_PORT) begin : g_upstream
      assign contain_mask_q[port] = '0;
    end else begin : g_downstream
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          contain_mask_q[port] <= '0;
        end else if (write_strobe && word_addr == REG_CONTAIN_MASK + 12'(4 * port)) begin
          contain_mask_q[port] <= (contain_mask_q[port] & ~byte_mask[NUM_ERROR_KINDS-1:0])
              | (request.wdata[NUM_ERROR_KINDS-1:0] & byte_mask[NUM_ERROR_KINDS-1:0]);
        end
      end
    end
  end

  // Pulse trigger and release for one cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trigger_q <= '0;
      release_q <= '0;
    end else begin
      trigger_q <= write_strobe && word_addr == REG_CONTAIN_TRIGGER ?
          request.wdata[NUM_PORTS-1:0] & byte_mask[NUM_PORTS-1:0] & ~port_mask_t'(1) : '0;
      release_q <= write_strobe && word_addr == REG_CONTAIN_RELEASE ?
          request.wdata[NUM_PORTS-1:0] & byte_mask[NUM_PORTS-1:0] & ~port_mask_t'(1) : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= (irq_status_q & irq_enable_q) != '0;
    end
  end

  // Count per port
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_counters
    pza_mgmt_counters u_counters (
        .clk(clk),
        .rst_n(rst_n),
        .active(active[port]),
        .ingress_count(ingress_count[port]),
        .egress_count(egress_count[port]),
        .link_error(link_error[port]),
        .link_error_count(link_error_count[port]),
        .ingress_error(ingress_error[port]),
        .hotplug_error(hotplug_error[port]),
        .cfg_error(cfg_error[port]),
        .clear_valid(count_clear && count_port == PortIndexW'(port)),
        .clear_word(count_word),
        .read_word(count_word),
        .read_low(count_low[port]),
        .read_high(count_high[port]),
        .read_carry(count_carry[port])
    );
  end

  // Sample the read in the access cycle, finish the high half a cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_q1 <= 1'b0;
      read_slverr_q1 <= 1'b0;
      read_low_q1 <= 1'b0;
      read_high_q1 <= 1'b0;
      read_value_q1 <= '0;
      read_count_high_q1 <= '0;
      read_count_carry_q1 <= 1'b0;
    end else begin
      access_q1 <= access_start;
      if (access_start) begin
        read_slverr_q1 <= !decode_hit;
        read_low_q1 <= !request.write && count_traffic_low;
        read_high_q1 <= !request.write && count_traffic_high;
        read_value_q1 <= request.write ? '0 : reg_value;
        read_count_high_q1 <= count_high_value;
        read_count_carry_q1 <= count_carry_value;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snapshot_q <= '0;
    end else if (access_q1 && read_low_q1) begin
      snapshot_q <= read_count_high_q1 + 32'(read_count_carry_q1);
    end
  end

  // Answer, and drop the acknowledge once the request line falls
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_valid_q <= 1'b0;
    end else if (access_q1) begin
      response_valid_q <= 1'b1;
    end else if (!request_seen) begin
      response_valid_q <= 1'b0;
    end
  end

  // Keep the response fields out of reset, because pclk may be taking them when rst_n falls
  always_ff @(posedge clk) begin
    if (access_q1) begin
      response_q <= '{slverr: read_slverr_q1, rdata: read_high_q1 ? snapshot_q : read_value_q1};
    end
  end

  assign response_valid = response_valid_q;
  assign response = response_q;
  assign contain_mask = contain_mask_q;
  assign contain_trigger = trigger_q;
  assign contain_release = release_q;
  assign tracker_timeout = timeout_q;
  assign p2p_allow = p2p_q;
  assign irq = irq_q;

endmodule
