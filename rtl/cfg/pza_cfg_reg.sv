// Configuration register DW

// Bits outside WRITE_MASK and CLEAR_MASK read as RESET_VALUE and hold no state.
// A hardware set wins over a write-one-to-clear in the same cycle, so no event
// is lost.
module pza_cfg_reg #(
    parameter logic [31:0] RESET_VALUE = '0,
    parameter logic [31:0] WRITE_MASK  = '0,
    parameter logic [31:0] CLEAR_MASK  = '0
) (
    input logic clk,
    input logic rst_n,
    input logic config_reset,
    input logic write_enable,
    input logic [3:0] write_byte_enable,
    input logic [31:0] write_data,
    input logic [31:0] set_bits,
    output logic [31:0] value
);

  localparam logic [31:0] StoredMask = WRITE_MASK | CLEAR_MASK;

  logic [31:0] value_q;
  logic [31:0] enabled_bits;
  logic [31:0] next_value;
  logic update;

  // Merge writes, clears and sets
  assign enabled_bits = write_enable ? write_data & pza_cfg_pkg::byte_mask(write_byte_enable) : '0;
  assign next_value = ((value_q & ~(WRITE_MASK & (write_enable ? pza_cfg_pkg::byte_mask(
      write_byte_enable
  ) : '0))) | (enabled_bits & WRITE_MASK)) & ~(enabled_bits & CLEAR_MASK) | (set_bits & CLEAR_MASK);
  assign update = config_reset | write_enable | ((set_bits & CLEAR_MASK) != '0);

  // Hold the stored bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      value_q <= RESET_VALUE & StoredMask;
    end else if (update) begin
      value_q <= config_reset ? RESET_VALUE & StoredMask : next_value & StoredMask;
    end
  end

  assign value = value_q | (RESET_VALUE & ~StoredMask);

endmodule
