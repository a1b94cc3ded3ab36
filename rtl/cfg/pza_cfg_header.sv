// Type 1 configuration header

module pza_cfg_header
  import pza_pkg::*;
  import pza_cfg_pkg::*;
#(
    parameter bit UPSTREAM = 1'b0,
    parameter logic [15:0] VENDOR_ID = 16'h0000,
    parameter logic [15:0] DEVICE_ID = 16'h0000,
    parameter logic [7:0] REVISION_ID = 8'h00
) (
    input logic clk,
    input logic rst_n,
    input logic config_reset,

    // Register access
    input reg_write_t bridge_header_write,
    input reg_index_t bridge_header_read_index,
    output logic [31:0] header_bridge_read_data,

    // Status events and live bits
    input logic bridge_header_interrupt_status,
    input logic [15:0] bridge_header_status_set,
    input logic [15:0] bridge_header_secondary_status_set,

    // Decoded fields
    output route_bridge_t header_bridge_route,
    output logic header_bridge_parity_response,
    output logic header_bridge_interrupt_disable,
    output logic header_bridge_secondary_parity_response,
    output logic header_bridge_secondary_reset
);

  // Field masks
  localparam logic [31:0] CommandWriteMask = 32'h0000_0547;
  localparam logic [31:0] StatusClearMask = 32'hF900_0000;
  localparam logic [31:0] StatusCapabilityList = 32'h0010_0000;
  localparam logic [31:0] HeaderTypeValue = 32'h0001_0000;
  localparam logic [31:0] IoValue = 32'h0000_0101;
  localparam logic [31:0] IoWriteMask = 32'h0000_F0F0;
  localparam logic [31:0] WindowWriteMask = 32'hFFF0_FFF0;
  localparam logic [31:0] PrefetchValue = 32'h0001_0001;
  localparam logic [31:0] InterruptValue = UPSTREAM ? 32'h0000_0000 : 32'h0000_0100;
  // ISA Enable, VGA Enable and VGA 16-bit Decode are hardwired to zero, so no
  // bridge claims the legacy ISA and VGA ranges.
  localparam logic [31:0] InterruptWriteMask = 32'h0043_00FF;

  logic [31:0] command_value;
  logic [31:0] header_type_value;
  logic [31:0] bus_value;
  logic [31:0] io_value;
  logic [31:0] memory_value;
  logic [31:0] prefetch_value;
  logic [31:0] prefetch_base_upper_value;
  logic [31:0] prefetch_limit_upper_value;
  logic [31:0] io_upper_value;
  logic [31:0] interrupt_value;

  // Select the written register
  function automatic logic selected(logic valid, reg_index_t write_index, reg_index_t index);
    return valid && write_index == index;
  endfunction

  // Command and Status
  pza_cfg_reg #(
      .RESET_VALUE(StatusCapabilityList),
      .WRITE_MASK (CommandWriteMask),
      .CLEAR_MASK (StatusClearMask)
  ) u_command (
      .clk(clk),
      .rst_n(rst_n),
      .config_reset(config_reset),
      .write_enable(selected(bridge_header_write.valid, bridge_header_write.index, REG_COMMAND)),
      .write_byte_enable(bridge_header_write.byte_enable),
      .write_data(bridge_header_write.data),
      .set_bits({bridge_header_status_set, 16'h0000}),
      .value(command_value)
  );

  // Cache Line Size and Header Type
  pza_cfg_reg #(
      .RESET_VALUE(HeaderTypeValue),
      .WRITE_MASK (32'h0000_00FF)
  ) u_header_type (
      .clk(clk),
      .rst_n(rst_n),
      .config_reset(config_reset),
      .write_enable(selected(
          bridge_header_write.valid, bridge_header_write.index, REG_HEADER_TYPE
      )),
      .write_byte_enable(bridge_header_write.byte_enable),
      .write_data(bridge_header_write.data),
      .set_bits('0),
      .value(header_type_value)
  );

  // Bus numbers
  pza_cfg_reg #(
      .WRITE_MASK(32'h00FF_FFFF)
  ) u_bus (
      .clk              (clk),
      .rst_n            (rst_n),
      .config_reset     (config_reset),
      .write_enable     (selected(bridge_header_write.valid, bridge_header_write.index, REG_BUS)),
      .write_byte_enable(bridge_header_write.byte_enable),
      .write_data       (bridge_header_write.data),
      .set_bits         ('0),
      .value            (bus_value)
  );

  // I/O window and Secondary Status
  pza_cfg_reg #(
      .RESET_VALUE(IoValue),
      .WRITE_MASK (IoWriteMask),
      .CLEAR_MASK (StatusClearMask)
  ) u_io (
      .clk              (clk),
      .rst_n            (rst_n),
      .config_reset     (config_reset),
      .write_enable     (selected(bridge_header_write.valid, bridge_header_write.index, REG_IO)),
      .write_byte_enable(bridge_header_write.byte_enable),
      .write_data       (bridge_header_write.data),
      .set_bits         ({bridge_header_secondary_status_set, 16'h0000}),
      .value            (io_value)
  );

  // Memory window
  pza_cfg_reg #(
      .WRITE_MASK(WindowWriteMask)
  ) u_memory (
      .clk(clk),
      .rst_n(rst_n),
      .config_reset(config_reset),
      .write_enable(selected(bridge_header_write.valid, bridge_header_write.index, REG_MEMORY)),
      .write_byte_enable(bridge_header_write.byte_enable),
      .write_data(bridge_header_write.data),
      .set_bits('0),
      .value(memory_value)
  );

  // Prefetchable window
  pza_cfg_reg #(
      .RESET_VALUE(PrefetchValue),
      .WRITE_MASK (WindowWriteMask)
  ) u_prefetch (
      .clk(clk),
      .rst_n(rst_n),
      .config_reset(config_reset),
      .write_enable(selected(bridge_header_write.valid, bridge_header_write.index, REG_PREFETCH)),
      .write_byte_enable(bridge_header_write.byte_enable),
      .write_data(bridge_header_write.data),
      .set_bits('0),
      .value(prefetch_value)
  );

  pza_cfg_reg #(
      .WRITE_MASK(32'hFFFF_FFFF)
  ) u_prefetch_base_upper (
      .clk(clk),
      .rst_n(rst_n),
      .config_reset(config_reset),
      .write_enable(selected(
          bridge_header_write.valid, bridge_header_write.index, REG_PREFETCH_BASE_UPPER
      )),
      .write_byte_enable(bridge_header_write.byte_enable),
      .write_data(bridge_header_write.data),
      .set_bits('0),
      .value(prefetch_base_upper_value)
  );

  pza_cfg_reg #(
      .WRITE_MASK(32'hFFFF_FFFF)
  ) u_prefetch_limit_upper (
      .clk(clk),
      .rst_n(rst_n),
      .config_reset(config_reset),
      .write_enable(selected(
          bridge_header_write.valid, bridge_header_write.index, REG_PREFETCH_LIMIT_UPPER
      )),
      .write_byte_enable(bridge_header_write.byte_enable),
      .write_data(bridge_header_write.data),
      .set_bits('0),
      .value(prefetch_limit_upper_value)
  );

  // Upper I/O window
  pza_cfg_reg #(
      .WRITE_MASK(32'hFFFF_FFFF)
  ) u_io_upper (
      .clk(clk),
      .rst_n(rst_n),
      .config_reset(config_reset),
      .write_enable(selected(bridge_header_write.valid, bridge_header_write.index, REG_IO_UPPER)),
      .write_byte_enable(bridge_header_write.byte_enable),
      .write_data(bridge_header_write.data),
      .set_bits('0),
      .value(io_upper_value)
  );

  // Interrupt Line, Interrupt Pin and Bridge Control
  pza_cfg_reg #(
      .RESET_VALUE(InterruptValue),
      .WRITE_MASK (InterruptWriteMask)
  ) u_interrupt (
      .clk(clk),
      .rst_n(rst_n),
      .config_reset(config_reset),
      .write_enable(selected(bridge_header_write.valid, bridge_header_write.index, REG_INTERRUPT)),
      .write_byte_enable(bridge_header_write.byte_enable),
      .write_data(bridge_header_write.data),
      .set_bits('0),
      .value(interrupt_value)
  );

  // Read the selected register
  always_comb begin
    case (bridge_header_read_index)
      REG_ID: header_bridge_read_data = {DEVICE_ID, VENDOR_ID};
      REG_COMMAND:
      header_bridge_read_data = command_value | {12'h000, bridge_header_interrupt_status, 19'h00000};
      REG_CLASS: header_bridge_read_data = {CLASS_BRIDGE, REVISION_ID};
      REG_HEADER_TYPE: header_bridge_read_data = header_type_value;
      REG_BUS: header_bridge_read_data = bus_value;
      REG_IO: header_bridge_read_data = io_value;
      REG_MEMORY: header_bridge_read_data = memory_value;
      REG_PREFETCH: header_bridge_read_data = prefetch_value;
      REG_PREFETCH_BASE_UPPER: header_bridge_read_data = prefetch_base_upper_value;
      REG_PREFETCH_LIMIT_UPPER: header_bridge_read_data = prefetch_limit_upper_value;
      REG_IO_UPPER: header_bridge_read_data = io_upper_value;
      REG_CAP_POINTER: header_bridge_read_data = {24'h000000, PM_OFFSET};
      REG_INTERRUPT: header_bridge_read_data = interrupt_value;
      default: header_bridge_read_data = '0;
    endcase
  end

  // Decode routing fields
  always_comb begin
    header_bridge_route = '0;
    header_bridge_route.primary_bus = bus_value[7:0];
    header_bridge_route.secondary_bus = bus_value[15:8];
    header_bridge_route.subordinate_bus = bus_value[23:16];
    header_bridge_route.io_base = {io_upper_value[15:0], io_value[7:4]};
    header_bridge_route.io_limit = {io_upper_value[31:16], io_value[15:12]};
    header_bridge_route.memory_base = memory_value[15:4];
    header_bridge_route.memory_limit = memory_value[31:20];
    header_bridge_route.prefetch_base = {prefetch_base_upper_value, prefetch_value[15:4]};
    header_bridge_route.prefetch_limit = {prefetch_limit_upper_value, prefetch_value[31:20]};
    header_bridge_route.io_enable = command_value[0];
    header_bridge_route.memory_enable = command_value[1];
    header_bridge_route.bus_master_enable = command_value[2];
    header_bridge_route.serr_enable = command_value[8];
    header_bridge_route.bridge_serr_enable = interrupt_value[17];
  end

  assign header_bridge_parity_response = command_value[6];
  assign header_bridge_interrupt_disable = command_value[10];
  assign header_bridge_secondary_parity_response = interrupt_value[16];
  assign header_bridge_secondary_reset = interrupt_value[22];

endmodule
