// Power Management, MSI and PCI Express capabilities

module pza_cfg_capability
  import pza_pkg::*;
  import pza_cfg_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic clk,
    input logic rst_n,
    input logic config_reset,
    input lane_mode_e strap_lane_mode,

    // Register access
    input reg_write_t bridge_capability_write,
    input reg_index_t bridge_capability_read_index,
    output logic [31:0] capability_bridge_read_data,

    // Link and slot state
    input dl_state_e   link_dl_state,
    input link_width_t phy_link_width,
    input link_rate_t  phy_link_rate,
    input slot_event_t hotplug_slot_event,

    // Status events and captured power limit
    input logic [3:0] bridge_capability_device_status_set,
    input logic bridge_capability_power_limit_valid,
    input logic [7:0] bridge_capability_power_limit_value,
    input logic [1:0] bridge_capability_power_limit_scale,

    // Controls
    output logic [3:0] capability_bridge_error_reporting,
    output logic [2:0] capability_bridge_max_payload_size,
    output logic capability_bridge_d3hot,
    output logic capability_bridge_link_disable,
    output logic capability_bridge_retrain,
    output logic capability_bridge_ari_forwarding,
    output logic capability_bridge_slot_power_enable,
    output logic [1:0] capability_bridge_attention_led,
    output logic [1:0] capability_bridge_power_led,
    output logic capability_bridge_hotplug_interrupt,
    output logic capability_bridge_msi_enable,
    output logic [63:0] capability_bridge_msi_address,
    output logic [15:0] capability_bridge_msi_data
);

  localparam bit Upstream = (PORT == 0);

  // Power Management
  localparam logic [31:0] PmCapValue = {16'h0003, PCIE_OFFSET, CAP_ID_PM};
  localparam logic [1:0] PowerStateD0 = 2'd0;
  localparam logic [1:0] PowerStateD3hot = 2'd3;

  // MSI, 64-bit address, one vector
  localparam logic [31:0] MsiControlValue = {16'h0080, 8'h00, CAP_ID_MSI};
  localparam logic [31:0] MsiControlWriteMask = 32'h0071_0000;

  // PCI Express capability
  localparam logic [3:0] PortTypeUpstream = 4'd5;
  localparam logic [3:0] PortTypeDownstream = 4'd6;
  localparam logic [15:0] PcieCapabilities = Upstream ? {8'h00, PortTypeUpstream, 4'd2} :
      {8'h01, PortTypeDownstream, 4'd2};
  localparam logic [31:0] PcieCapValue = {PcieCapabilities, MSI_OFFSET, CAP_ID_PCIE};
  localparam logic [31:0] DeviceCapValue = 32'h0000_8022;
  localparam logic [31:0] DeviceControlValue = 32'h0000_2810;
  localparam logic [31:0] DeviceControlWriteMask = 32'h0000_79FF;
  localparam logic [31:0] DeviceStatusClearMask = 32'h000F_0000;
  localparam logic [31:0] LinkControlWriteMask = Upstream ? 32'h0000_00C3 : 32'h0000_00D3;
  localparam logic [3:0] MaxLinkSpeed = 4'd5;
  localparam logic [31:0] LinkCapFixed = {
    8'(PORT), 1'b0, 1'b1, 1'b0, !Upstream, !Upstream, 19'h00000
  };
  localparam logic [31:0] SlotCapValue = Upstream ? 32'h0 :
      {13'(PORT), 1'b1, 1'b0, SLOT_POWER_SCALE, SLOT_POWER_VALUE, 7'h5B};
  localparam logic [31:0] SlotControlValue = 32'h0000_03C0;
  localparam logic [31:0] SlotControlWriteMask = Upstream ? 32'h0 : 32'h0000_17EB;
  localparam logic [31:0] SlotStatusClearMask = Upstream ? 32'h0 : 32'h010B_0000;
  localparam logic [31:0] DeviceCap2Value = Upstream ? 32'h0011_0000 : 32'h0011_0020;
  localparam logic [31:0] DeviceControl2WriteMask = Upstream ? 32'h0 : 32'h0000_0020;
  localparam logic [31:0] LinkCap2Value = 32'h0000_003E;
  localparam logic [31:0] LinkControl2Value = 32'h0000_0005;
  localparam logic [31:0] LinkControl2WriteMask = 32'h0000_003F;

  logic [1:0] power_state_q;
  logic power_state_write;
  logic [31:0] msi_control_value;
  logic [31:0] msi_address_value;
  logic [31:0] msi_address_upper_value;
  logic [31:0] msi_data_value;
  logic [31:0] device_control_value;
  logic [31:0] link_control_value;
  logic [31:0] slot_control_value;
  logic [31:0] device_control2_value;
  logic [31:0] link_control2_value;
  logic [7:0] power_limit_value_q;
  logic [1:0] power_limit_scale_q;
  logic [5:0] max_link_width;
  logic link_active;
  logic [31:0] slot_status_set;

  // Select the written register
  function automatic logic selected(logic valid, reg_index_t write_index, reg_index_t index);
    return valid && write_index == index;
  endfunction

  // Accept only D0 and D3hot
  assign power_state_write = selected(
      bridge_capability_write.valid, bridge_capability_write.index, REG_PM_CONTROL
  ) && bridge_capability_write.byte_enable[0] &&
      (bridge_capability_write.data[1:0] == PowerStateD0 ||
       bridge_capability_write.data[1:0] == PowerStateD3hot);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_state_q <= PowerStateD0;
    end else if (config_reset || power_state_write) begin
      power_state_q <= config_reset ? PowerStateD0 : bridge_capability_write.data[1:0];
    end
  end

  // MSI registers
  pza_cfg_reg #(
      .RESET_VALUE(MsiControlValue),
      .WRITE_MASK (MsiControlWriteMask)
  ) u_msi_control (
      .clk(clk),
      .rst_n(rst_n),
      .config_reset(config_reset),
      .write_enable(selected(
          bridge_capability_write.valid, bridge_capability_write.index, REG_MSI_CONTROL
      )),
      .write_byte_enable(bridge_capability_write.byte_enable),
      .write_data(bridge_capability_write.data),
      .set_bits('0),
      .value(msi_control_value)
  );

  pza_cfg_reg #(
      .WRITE_MASK(32'hFFFF_FFFC)
  ) u_msi_address (
      .clk(clk),
      .rst_n(rst_n),
      .config_reset(config_reset),
      .write_enable(selected(
          bridge_capability_write.valid, bridge_capability_write.index, REG_MSI_ADDRESS
      )),
      .write_byte_enable(bridge_capability_write.byte_enable),
      .write_data(bridge_capability_write.data),
      .set_bits('0),
      .value(msi_address_value)
  );

  pza_cfg_reg #(
      .WRITE_MASK(32'hFFFF_FFFF)
  ) u_msi_address_upper (
      .clk(clk),
      .rst_n(rst_n),
      .config_reset(config_reset),
      .write_enable(selected(
          bridge_capability_write.valid, bridge_capability_write.index, REG_MSI_ADDRESS_UPPER
      )),
      .write_byte_enable(bridge_capability_write.byte_enable),
      .write_data(bridge_capability_write.data),
      .set_bits('0),
      .value(msi_address_upper_value)
  );

  pza_cfg_reg #(
      .WRITE_MASK(32'h0000_FFFF)
  ) u_msi_data (
      .clk(clk),
      .rst_n(rst_n),
      .config_reset(config_reset),
      .write_enable(selected(
          bridge_capability_write.valid, bridge_capability_write.index, REG_MSI_DATA
      )),
      .write_byte_enable(bridge_capability_write.byte_enable),
      .write_data(bridge_capability_write.data),
      .set_bits('0),
      .value(msi_data_value)
  );

  // Device Control and Device Status
  pza_cfg_reg #(
      .RESET_VALUE(DeviceControlValue),
      .WRITE_MASK (DeviceControlWriteMask),
      .CLEAR_MASK (DeviceStatusClearMask)
  ) u_device_control (
      .clk(clk),
      .rst_n(rst_n),
      .config_reset(config_reset),
      .write_enable(selected(
          bridge_capability_write.valid, bridge_capability_write.index, REG_DEVICE_CONTROL
      )),
      .write_byte_enable(bridge_capability_write.byte_enable),
      .write_data(bridge_capability_write.data),
      .set_bits({12'h000, bridge_capability_device_status_set, 16'h0000}),
      .value(device_control_value)
  );

  // Captured Slot Power Limit of the upstream port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_limit_value_q <= '0;
      power_limit_scale_q <= '0;
    end else if (config_reset || (Upstream && bridge_capability_power_limit_valid)) begin
      power_limit_value_q <= config_reset ? '0 : bridge_capability_power_limit_value;
      power_limit_scale_q <= config_reset ? '0 : bridge_capability_power_limit_scale;
    end
  end

  // Link Control and Link Status
  pza_cfg_reg #(
      .WRITE_MASK(LinkControlWriteMask)
  ) u_link_control (
      .clk(clk),
      .rst_n(rst_n),
      .config_reset(config_reset),
      .write_enable(selected(
          bridge_capability_write.valid, bridge_capability_write.index, REG_LINK_CONTROL
      )),
      .write_byte_enable(bridge_capability_write.byte_enable),
      .write_data(bridge_capability_write.data),
      .set_bits('0),
      .value(link_control_value)
  );

  assign capability_bridge_retrain = !Upstream && selected(
      bridge_capability_write.valid, bridge_capability_write.index, REG_LINK_CONTROL
  ) && bridge_capability_write.byte_enable[0] && bridge_capability_write.data[5];

  always_comb begin
    if (Upstream) begin
      max_link_width = 6'd16;
    end else begin
      case (strap_lane_mode)
        LANE_MODE_X16: max_link_width = 6'd16;
        LANE_MODE_X8: max_link_width = 6'd8;
        default: max_link_width = 6'd4;
      endcase
    end
  end

  assign link_active = !Upstream && link_dl_state == DL_ACTIVE;

  // Slot Control and Slot Status
  assign slot_status_set = {
    7'h00,
    hotplug_slot_event.dll_state_changed,
    4'h0,
    hotplug_slot_event.presence_changed,
    1'b0,
    hotplug_slot_event.power_fault_detected,
    hotplug_slot_event.attention_button_pressed,
    16'h0000
  };

  pza_cfg_reg #(
      .RESET_VALUE(SlotControlValue & SlotControlWriteMask),
      .WRITE_MASK (SlotControlWriteMask),
      .CLEAR_MASK (SlotStatusClearMask)
  ) u_slot_control (
      .clk(clk),
      .rst_n(rst_n),
      .config_reset(config_reset),
      .write_enable(selected(
          bridge_capability_write.valid, bridge_capability_write.index, REG_SLOT_CONTROL
      )),
      .write_byte_enable(bridge_capability_write.byte_enable),
      .write_data(bridge_capability_write.data),
      .set_bits(slot_status_set),
      .value(slot_control_value)
  );

  // Second Device and Link Control
  pza_cfg_reg #(
      .WRITE_MASK(DeviceControl2WriteMask)
  ) u_device_control2 (
      .clk(clk),
      .rst_n(rst_n),
      .config_reset(config_reset),
      .write_enable(selected(
          bridge_capability_write.valid, bridge_capability_write.index, REG_DEVICE_CONTROL2
      )),
      .write_byte_enable(bridge_capability_write.byte_enable),
      .write_data(bridge_capability_write.data),
      .set_bits('0),
      .value(device_control2_value)
  );

  pza_cfg_reg #(
      .RESET_VALUE(LinkControl2Value),
      .WRITE_MASK (LinkControl2WriteMask)
  ) u_link_control2 (
      .clk(clk),
      .rst_n(rst_n),
      .config_reset(config_reset),
      .write_enable(selected(
          bridge_capability_write.valid, bridge_capability_write.index, REG_LINK_CONTROL2
      )),
      .write_byte_enable(bridge_capability_write.byte_enable),
      .write_data(bridge_capability_write.data),
      .set_bits('0),
      .value(link_control2_value)
  );

  // Read the selected register
  always_comb begin
    case (bridge_capability_read_index)
      REG_PM_CAP: capability_bridge_read_data = PmCapValue;
      REG_PM_CONTROL: capability_bridge_read_data = {28'h0000000, 2'b10, power_state_q};
      REG_MSI_CONTROL: capability_bridge_read_data = msi_control_value;
      REG_MSI_ADDRESS: capability_bridge_read_data = msi_address_value;
      REG_MSI_ADDRESS_UPPER: capability_bridge_read_data = msi_address_upper_value;
      REG_MSI_DATA: capability_bridge_read_data = msi_data_value;
      REG_PCIE_CAP: capability_bridge_read_data = PcieCapValue;
      REG_DEVICE_CAP:
      capability_bridge_read_data = DeviceCapValue |
          {4'h0, power_limit_scale_q, power_limit_value_q, 18'h00000};
      REG_DEVICE_CONTROL: capability_bridge_read_data = device_control_value;
      REG_LINK_CAP:
      capability_bridge_read_data = LinkCapFixed | {22'h000000, max_link_width, MaxLinkSpeed};
      REG_LINK_CONTROL:
      capability_bridge_read_data = link_control_value |
          {2'b00, link_active, 3'b000, 6'(phy_link_width), 1'b0, phy_link_rate, 16'h0000};
      REG_SLOT_CAP: capability_bridge_read_data = SlotCapValue;
      REG_SLOT_CONTROL:
      capability_bridge_read_data = slot_control_value |
          {9'h000, !Upstream && hotplug_slot_event.presence, 22'h000000};
      REG_DEVICE_CAP2: capability_bridge_read_data = DeviceCap2Value;
      REG_DEVICE_CONTROL2: capability_bridge_read_data = device_control2_value;
      REG_LINK_CAP2: capability_bridge_read_data = LinkCap2Value;
      REG_LINK_CONTROL2: capability_bridge_read_data = link_control2_value;
      default: capability_bridge_read_data = '0;
    endcase
  end

  // Decode controls
  assign capability_bridge_error_reporting = device_control_value[3:0];
  assign capability_bridge_max_payload_size = device_control_value[7:5];
  assign capability_bridge_d3hot = power_state_q == PowerStateD3hot;
  assign capability_bridge_link_disable = link_control_value[4];
  assign capability_bridge_ari_forwarding = device_control2_value[5];
  assign capability_bridge_slot_power_enable = !Upstream && !slot_control_value[10];
  assign capability_bridge_attention_led = slot_control_value[7:6];
  assign capability_bridge_power_led = slot_control_value[9:8];
  assign capability_bridge_msi_enable = msi_control_value[16];
  assign capability_bridge_msi_address = {msi_address_upper_value, msi_address_value};
  assign capability_bridge_msi_data = msi_data_value[15:0];

  // Raise the hot-plug interrupt from enabled slot events
  assign capability_bridge_hotplug_interrupt = slot_control_value[5] &&
      ((slot_control_value[0] && slot_control_value[16]) ||
       (slot_control_value[1] && slot_control_value[17]) ||
       (slot_control_value[3] && slot_control_value[19]) ||
       (slot_control_value[12] && slot_control_value[24]));

endmodule
