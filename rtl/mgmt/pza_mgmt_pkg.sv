// Management register block definitions

package pza_mgmt_pkg;
  import pza_pkg::*;

  // Register offsets, byte addresses
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_STRAP = 12'h004;
  localparam logic [11:0] REG_CONTAIN_TRIGGER = 12'h008;
  localparam logic [11:0] REG_CONTAIN_RELEASE = 12'h00C;
  localparam logic [11:0] REG_TRACKER_TIMEOUT = 12'h010;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h014;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h018;
  localparam logic [11:0] REG_CONTAIN_MASK = 12'h040;
  localparam logic [11:0] REG_CONTAIN_STATUS = 12'h080;
  localparam logic [11:0] REG_P2P_MASK = 12'h0C0;
  localparam logic [11:0] REG_COUNT = 12'h400;

  localparam logic [31:0] ID_VALUE = 32'h505A_0100;
  localparam logic [15:0] TRACKER_TIMEOUT_RESET = 16'hFFFF;
  localparam int unsigned IRQ_AGE_OUT_SHIFT = 16;
  localparam int unsigned IRQ_W = IRQ_AGE_OUT_SHIFT + NUM_PORTS;

  // Counter block of a port: four 64-bit traffic counters, then the error counters
  localparam int unsigned NUM_TRAFFIC = 4;
  localparam int unsigned TRAFFIC_W = 2;
  localparam int unsigned TRAFFIC_TLP_IN = 0;
  localparam int unsigned TRAFFIC_TLP_OUT = 1;
  localparam int unsigned TRAFFIC_DW_IN = 2;
  localparam int unsigned TRAFFIC_DW_OUT = 3;
  localparam int unsigned COUNT_ERROR_WORD = 2 * NUM_TRAFFIC;
  localparam int unsigned COUNT_WORDS = COUNT_ERROR_WORD + NUM_ERROR_KINDS;
  localparam int unsigned COUNT_WORD_W = 5;
  localparam int unsigned COUNT_BLOCK_SHIFT = 7;

  // Register access carried into clk
  typedef struct packed {
    logic write;
    logic [11:0] addr;
    logic [31:0] wdata;
    logic [3:0] strb;
  } mgmt_request_t;

  typedef struct packed {
    logic slverr;
    logic [31:0] rdata;
  } mgmt_response_t;

endpackage
