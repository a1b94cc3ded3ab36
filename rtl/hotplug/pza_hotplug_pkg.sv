// Hot-plug unit definitions

package pza_hotplug_pkg;
  import pza_pkg::*;

  // Tracker geometry
  localparam int unsigned TRACKER_ENTRIES = 256;
  localparam int unsigned TRACKER_GROUP = 16;
  localparam int unsigned TRACKER_KEY_W = 26;

  // Age-out runs on epochs of 256 cycles, four to a timeout unit
  localparam int unsigned EPOCH_CYCLES_W = 8;
  localparam int unsigned EPOCH_W = 20;

  // Wait this many cycles after port-down rises before trusting the drain handshake. A header
  // routed before the router saw port-down can still reach an ordering queue in that time.
  localparam int unsigned SETTLE_CYCLES = 16;

  // Payload of one tracker entry
  typedef struct packed {
    logic [EPOCH_W-1:0] stamp;
    port_t source;
    cpl_info_t info;
  } tracker_payload_t;

  // Byte Count and Lower Address a read still owes after a completion that is not its last
  typedef struct packed {
    logic [11:0] byte_count;
    logic [6:0]  lower_address;
  } owed_t;

  // Down handling of one downstream port
  typedef enum logic [1:0] {
    DOWN_IDLE  = 2'd0,  // port up
    DOWN_DRAIN = 2'd1,  // queues draining, egress stopping
    DOWN_SWEEP = 2'd2,  // tracker answering its entries
    DOWN_DONE  = 2'd3   // handling finished, port held down
  } down_state_e;

endpackage
