// Reference model of the switch

typedef enum int {
  ACC_RO,
  ACC_RW,
  ACC_RW1C,
  ACC_HW,  // set by hardware or an input, not predicted
  ACC_RW_DOWN,
  ACC_RW1C_DOWN,
  ACC_PULSE_DOWN
} access_e;

// Configuration space of one virtual bridge
class pza_bridge_cfg;
  int port;
  bit upstream;
  bit [31:0] value[1024];
  bit [31:0] writable[1024];
  bit [31:0] clear_on_one[1024];
  bit [31:0] unknown[1024];

  function new(int bridge_port, int width, int vendor_id, int device_id, int revision_id);
    port = bridge_port;
    upstream = bridge_port == 0;
    define_fields(width, vendor_id, device_id, revision_id);
  endfunction

  function void field(bit [11:0] offset, int msb, int lsb, access_e access, int up, int down);
    int dw = offset / 4;
    int base = 8 * (offset % 4);
    bit [31:0] mask = 0;
    bit [31:0] reset = upstream ? up : down;
    for (int b = lsb; b <= msb; b++) mask[base+b] = 1;
    value[dw] = (value[dw] & ~mask) | ((reset << (base + lsb)) & mask);
    case (access)
      ACC_RW: writable[dw] |= mask;
      ACC_RW1C: clear_on_one[dw] |= mask;
      ACC_HW: unknown[dw] |= mask;
      ACC_RW_DOWN: if (!upstream) writable[dw] |= mask;
      ACC_RW1C_DOWN: if (!upstream) clear_on_one[dw] |= mask;
      default: ;
    endcase
    // Status bits that traffic sets are not predicted
    if (access == ACC_RW1C || access == ACC_RW1C_DOWN) unknown[dw] |= mask;
  endfunction

  function void define_fields(int width, int VENDOR_ID, int DEVICE_ID, int REVISION_ID);
    int p = port;
    foreach (value[i]) begin
      value[i] = 0;
      writable[i] = 0;
      clear_on_one[i] = 0;
      unknown[i] = 0;
    end
    field(12'h000, 15, 0, ACC_RO, VENDOR_ID, VENDOR_ID);  // Vendor ID
    field(12'h002, 15, 0, ACC_RO, DEVICE_ID, DEVICE_ID);  // Device ID
    field(12'h004, 0, 0, ACC_RW, 0, 0);  // Command: I/O Space Enable
    field(12'h004, 1, 1, ACC_RW, 0, 0);  // Command: Memory Space Enable
    field(12'h004, 2, 2, ACC_RW, 0, 0);  // Command: Bus Master Enable
    field(12'h004, 6, 6, ACC_RW, 0, 0);  // Command: Parity Error Response
    field(12'h004, 8, 8, ACC_RW, 0, 0);  // Command: SERR# Enable
    field(12'h004, 10, 10, ACC_RW, 0, 0);  // Command: Interrupt Disable
    field(12'h006, 3, 3, ACC_HW, 0, 0);  // Status: Interrupt Status
    field(12'h006, 4, 4, ACC_RO, 1, 1);  // Status: Capabilities List
    field(12'h006, 8, 8, ACC_RW1C, 0, 0);  // Status: Master Data Parity Error
    field(12'h006, 11, 11, ACC_RW1C, 0, 0);  // Status: Signaled Target Abort
    field(12'h006, 12, 12, ACC_RW1C, 0, 0);  // Status: Received Target Abort
    field(12'h006, 13, 13, ACC_RW1C, 0, 0);  // Status: Received Master Abort
    field(12'h006, 14, 14, ACC_RW1C, 0, 0);  // Status: Signaled System Error
    field(12'h006, 15, 15, ACC_RW1C, 0, 0);  // Status: Detected Parity Error
    field(12'h008, 7, 0, ACC_RO, REVISION_ID, REVISION_ID);  // Revision ID
    field(12'h009, 23, 0, ACC_RO, 'h060400, 'h060400);  // Class Code
    field(12'h00c, 7, 0, ACC_RW, 0, 0);  // Cache Line Size
    field(12'h00d, 7, 0, ACC_RO, 0, 0);  // Primary Latency Timer
    field(12'h00e, 7, 0, ACC_RO, 'h01, 'h01);  // Header Type
    field(12'h00f, 7, 0, ACC_RO, 0, 0);  // BIST
    field(12'h010, 31, 0, ACC_RO, 0, 0);  // Base Address Register 0
    field(12'h014, 31, 0, ACC_RO, 0, 0);  // Base Address Register 1
    field(12'h018, 7, 0, ACC_RW, 0, 0);  // Primary Bus Number
    field(12'h019, 7, 0, ACC_RW, 0, 0);  // Secondary Bus Number
    field(12'h01a, 7, 0, ACC_RW, 0, 0);  // Subordinate Bus Number
    field(12'h01b, 7, 0, ACC_RO, 0, 0);  // Secondary Latency Timer
    field(12'h01c, 3, 0, ACC_RO, 'h1, 'h1);  // I/O Base: capability
    field(12'h01c, 7, 4, ACC_RW, 0, 0);  // I/O Base: address 15:12
    field(12'h01d, 3, 0, ACC_RO, 'h1, 'h1);  // I/O Limit: capability
    field(12'h01d, 7, 4, ACC_RW, 0, 0);  // I/O Limit: address 15:12
    field(12'h01e, 8, 8, ACC_RW1C, 0, 0);  // Secondary Status: Master Data Parity Error
    field(12'h01e, 11, 11, ACC_RW1C, 0, 0);  // Secondary Status: Signaled Target Abort
    field(12'h01e, 12, 12, ACC_RW1C, 0, 0);  // Secondary Status: Received Target Abort
    field(12'h01e, 13, 13, ACC_RW1C, 0, 0);  // Secondary Status: Received Master Abort
    field(12'h01e, 14, 14, ACC_RW1C, 0, 0);  // Secondary Status: Received System Error
    field(12'h01e, 15, 15, ACC_RW1C, 0, 0);  // Secondary Status: Detected Parity Error
    field(12'h020, 3, 0, ACC_RO, 0, 0);  // Memory Base
    field(12'h020, 15, 4, ACC_RW, 0, 0);  // Memory Base: address 31:20
    field(12'h022, 3, 0, ACC_RO, 0, 0);  // Memory Limit
    field(12'h022, 15, 4, ACC_RW, 0, 0);  // Memory Limit: address 31:20
    field(12'h024, 3, 0, ACC_RO, 'h1, 'h1);  // Prefetchable Memory Base: capability
    field(12'h024, 15, 4, ACC_RW, 0, 0);  // Prefetchable Memory Base: address 31:20
    field(12'h026, 3, 0, ACC_RO, 'h1, 'h1);  // Prefetchable Memory Limit: capability
    field(12'h026, 15, 4, ACC_RW, 0, 0);  // Prefetchable Memory Limit: address 31:20
    field(12'h028, 31, 0, ACC_RW, 0, 0);  // Prefetchable Base Upper 32 Bits
    field(12'h02c, 31, 0, ACC_RW, 0, 0);  // Prefetchable Limit Upper 32 Bits
    field(12'h030, 15, 0, ACC_RW, 0, 0);  // I/O Base Upper 16 Bits
    field(12'h032, 15, 0, ACC_RW, 0, 0);  // I/O Limit Upper 16 Bits
    field(12'h034, 7, 0, ACC_RO, 'h40, 'h40);  // Capabilities Pointer
    field(12'h038, 31, 0, ACC_RO, 0, 0);  // Expansion ROM Base Address
    field(12'h03c, 7, 0, ACC_RW, 0, 0);  // Interrupt Line
    field(12'h03d, 7, 0, ACC_RO, 'h00, 'h01);  // Interrupt Pin
    field(12'h03e, 0, 0, ACC_RW, 0, 0);  // Bridge Control: Parity Error Response Enable
    field(12'h03e, 1, 1, ACC_RW, 0, 0);  // Bridge Control: SERR# Enable
    field(12'h03e, 2, 2, ACC_RO, 0, 0);  // Bridge Control: ISA Enable
    field(12'h03e, 3, 3, ACC_RO, 0, 0);  // Bridge Control: VGA Enable
    field(12'h03e, 4, 4, ACC_RO, 0, 0);  // Bridge Control: VGA 16-bit Decode
    field(12'h03e, 6, 6, ACC_RW, 0, 0);  // Bridge Control: Secondary Bus Reset
    field(12'h040, 7, 0, ACC_RO, 'h01, 'h01);  // Capability ID
    field(12'h041, 7, 0, ACC_RO, 'h48, 'h48);  // Next Capability Pointer
    field(12'h042, 2, 0, ACC_RO, 3, 3);  // PMC: Version
    field(12'h042, 15, 3, ACC_RO, 0,
          0);  // PMC: PME Clock, Immediate Readiness, DSI, Aux Current, D1, D2, PME Support
    field(12'h044, 1, 0, ACC_RW, 0, 0);  // PMCSR: PowerState
    field(12'h044, 3, 3, ACC_RO, 1, 1);  // PMCSR: No_Soft_Reset
    field(12'h044, 15, 4, ACC_RO, 0, 0);  // PMCSR: PME_En, Data_Select, Data_Scale, PME_Status
    field(12'h046, 7, 0, ACC_RO, 0, 0);  // PMCSR_BSE
    field(12'h047, 7, 0, ACC_RO, 0, 0);  // Data
    field(12'h048, 7, 0, ACC_RO, 'h10, 'h10);  // Capability ID
    field(12'h049, 7, 0, ACC_RO, 'h84, 'h84);  // Next Capability Pointer
    field(12'h04a, 3, 0, ACC_RO, 2, 2);  // PCIe Capabilities: Version
    field(12'h04a, 7, 4, ACC_RO, 5, 6);  // PCIe Capabilities: Device/Port Type
    field(12'h04a, 8, 8, ACC_RO, 0, 1);  // PCIe Capabilities: Slot Implemented
    field(12'h04a, 13, 9, ACC_RO, 0, 0);  // PCIe Capabilities: Interrupt Message Number
    field(12'h04c, 2, 0, ACC_RO, 2, 2);  // Device Capabilities: Max_Payload_Size Supported
    field(12'h04c, 5, 5, ACC_RO, 1, 1);  // Device Capabilities: Extended Tag Field Supported
    field(12'h04c, 15, 15, ACC_RO, 1, 1);  // Device Capabilities: Role-Based Error Reporting
    field(12'h04c, 25, 18, ACC_HW, 0, 0);  // Device Capabilities: Captured Slot Power Limit Value
    field(12'h04c, 27, 26, ACC_HW, 0, 0);  // Device Capabilities: Captured Slot Power Limit Scale
    field(12'h050, 0, 0, ACC_RW, 0, 0);  // Device Control: Correctable Error Reporting Enable
    field(12'h050, 1, 1, ACC_RW, 0, 0);  // Device Control: Non-Fatal Error Reporting Enable
    field(12'h050, 2, 2, ACC_RW, 0, 0);  // Device Control: Fatal Error Reporting Enable
    field(12'h050, 3, 3, ACC_RW, 0, 0);  // Device Control: Unsupported Request Reporting Enable
    field(12'h050, 4, 4, ACC_RW, 1, 1);  // Device Control: Enable Relaxed Ordering
    field(12'h050, 7, 5, ACC_RW, 0, 0);  // Device Control: Max_Payload_Size
    field(12'h050, 8, 8, ACC_RW, 0, 0);  // Device Control: Extended Tag Field Enable
    field(12'h050, 11, 11, ACC_RW, 1, 1);  // Device Control: Enable No Snoop
    field(12'h050, 14, 12, ACC_RW, 2, 2);  // Device Control: Max_Read_Request_Size
    field(12'h052, 0, 0, ACC_RW1C, 0, 0);  // Device Status: Correctable Error Detected
    field(12'h052, 1, 1, ACC_RW1C, 0, 0);  // Device Status: Non-Fatal Error Detected
    field(12'h052, 2, 2, ACC_RW1C, 0, 0);  // Device Status: Fatal Error Detected
    field(12'h052, 3, 3, ACC_RW1C, 0, 0);  // Device Status: Unsupported Request Detected
    field(12'h054, 3, 0, ACC_RO, 5, 5);  // Link Capabilities: Max Link Speed
    field(12'h054, 9, 4, ACC_RO, 16, width);  // Link Capabilities: Maximum Link Width
    field(12'h054, 17, 10, ACC_RO, 0,
          0);  // Link Capabilities: ASPM Support, L0s and L1 Exit Latency
    field(12'h054, 19, 19, ACC_RO, 0,
          1);  // Link Capabilities: Surprise Down Error Reporting Capable
    field(12'h054, 20, 20, ACC_HW, 0,
          1);  // Link Capabilities: Data Link Layer Link Active Reporting Capable
    field(12'h054, 22, 22, ACC_RO, 1, 1);  // Link Capabilities: ASPM Optionality Compliance
    field(12'h054, 31, 24, ACC_RO, 0, p);  // Link Capabilities: Port Number
    field(12'h058, 1, 0, ACC_RW, 0, 0);  // Link Control: ASPM Control
    field(12'h058, 4, 4, ACC_RW_DOWN, 0, 0);  // Link Control: Link Disable
    field(12'h058, 5, 5, ACC_PULSE_DOWN, 0, 0);  // Link Control: Retrain Link
    field(12'h058, 6, 6, ACC_RW, 0, 0);  // Link Control: Common Clock Configuration
    field(12'h058, 7, 7, ACC_RW, 0, 0);  // Link Control: Extended Synch
    field(12'h05a, 3, 0, ACC_HW, 0, 0);  // Link Status: Current Link Speed
    field(12'h05a, 9, 4, ACC_HW, 0, 0);  // Link Status: Negotiated Link Width
    field(12'h05a, 13, 13, ACC_HW, 0, 0);  // Link Status: Data Link Layer Link Active
    field(12'h05c, 0, 0, ACC_RO, 0, 1);  // Slot Capabilities: Attention Button Present
    field(12'h05c, 1, 1, ACC_RO, 0, 1);  // Slot Capabilities: Power Controller Present
    field(12'h05c, 3, 3, ACC_RO, 0, 1);  // Slot Capabilities: Attention Indicator Present
    field(12'h05c, 4, 4, ACC_RO, 0, 1);  // Slot Capabilities: Power Indicator Present
    field(12'h05c, 6, 6, ACC_RO, 0, 1);  // Slot Capabilities: Hot-Plug Capable
    field(12'h05c, 14, 7, ACC_RO, 0, 75);  // Slot Capabilities: Slot Power Limit Value
    field(12'h05c, 16, 15, ACC_RO, 0, 0);  // Slot Capabilities: Slot Power Limit Scale
    field(12'h05c, 18, 18, ACC_RO, 0, 1);  // Slot Capabilities: No Command Completed Support
    field(12'h05c, 31, 19, ACC_RO, 0, p);  // Slot Capabilities: Physical Slot Number
    field(12'h060, 0, 0, ACC_RW_DOWN, 0, 0);  // Slot Control: Attention Button Pressed Enable
    field(12'h060, 1, 1, ACC_RW_DOWN, 0, 0);  // Slot Control: Power Fault Detected Enable
    field(12'h060, 3, 3, ACC_RW_DOWN, 0, 0);  // Slot Control: Presence Detect Changed Enable
    field(12'h060, 5, 5, ACC_RW_DOWN, 0, 0);  // Slot Control: Hot-Plug Interrupt Enable
    field(12'h060, 7, 6, ACC_RW_DOWN, 3, 3);  // Slot Control: Attention Indicator Control
    field(12'h060, 9, 8, ACC_RW_DOWN, 3, 3);  // Slot Control: Power Indicator Control
    field(12'h060, 10, 10, ACC_RW_DOWN, 0, 0);  // Slot Control: Power Controller Control
    field(12'h060, 12, 12, ACC_RW_DOWN, 0,
          0);  // Slot Control: Data Link Layer State Changed Enable
    field(12'h062, 0, 0, ACC_RW1C_DOWN, 0, 0);  // Slot Status: Attention Button Pressed
    field(12'h062, 1, 1, ACC_RW1C_DOWN, 0, 0);  // Slot Status: Power Fault Detected
    field(12'h062, 3, 3, ACC_RW1C_DOWN, 0, 0);  // Slot Status: Presence Detect Changed
    field(12'h062, 6, 6, ACC_HW, 0, 0);  // Slot Status: Presence Detect State
    field(12'h062, 8, 8, ACC_RW1C_DOWN, 0, 0);  // Slot Status: Data Link Layer State Changed
    field(12'h064, 31, 0, ACC_RO, 0, 0);  // Root Control, Root Capabilities
    field(12'h068, 31, 0, ACC_RO, 0, 0);  // Root Status
    field(12'h06c, 4, 0, ACC_RO, 0,
          0);  // Device Capabilities 2: Completion Timeout Ranges and Disable
    field(12'h06c, 5, 5, ACC_RO, 0, 1);  // Device Capabilities 2: ARI Forwarding Supported
    field(12'h06c, 6, 6, ACC_RO, 0, 0);  // Device Capabilities 2: AtomicOp Routing Supported
    field(12'h06c, 16, 16, ACC_RO, 1, 1);  // Device Capabilities 2: 10-Bit Tag Completer Supported
    field(12'h06c, 20, 20, ACC_RO, 1, 1);  // Device Capabilities 2: Extended Fmt Field Supported
    field(12'h070, 5, 5, ACC_RW_DOWN, 0, 0);  // Device Control 2: ARI Forwarding Enable
    field(12'h072, 15, 0, ACC_RO, 0, 0);  // Device Status 2
    field(12'h074, 7, 1, ACC_RO, 'h1F, 'h1F);  // Link Capabilities 2: Supported Link Speeds Vector
    field(12'h078, 3, 0, ACC_RW, 5, 5);  // Link Control 2: Target Link Speed
    field(12'h078, 4, 4, ACC_RW, 0, 0);  // Link Control 2: Enter Compliance
    field(12'h078, 5, 5, ACC_RW, 0, 0);  // Link Control 2: Hardware Autonomous Speed Disable
    field(12'h07a, 15, 0, ACC_RO, 0, 0);  // Link Status 2
    field(12'h07c, 31, 0, ACC_RO, 0, 0);  // Slot Capabilities 2
    field(12'h080, 15, 0, ACC_RO, 0, 0);  // Slot Control 2
    field(12'h082, 15, 0, ACC_RO, 0, 0);  // Slot Status 2
    field(12'h084, 7, 0, ACC_RO, 'h05, 'h05);  // Capability ID
    field(12'h085, 7, 0, ACC_RO, 'h00, 'h00);  // Next Capability Pointer
    field(12'h086, 0, 0, ACC_RW, 0, 0);  // Message Control: MSI Enable
    field(12'h086, 3, 1, ACC_RO, 0, 0);  // Message Control: Multiple Message Capable
    field(12'h086, 6, 4, ACC_RW, 0, 0);  // Message Control: Multiple Message Enable
    field(12'h086, 7, 7, ACC_RO, 1, 1);  // Message Control: 64-bit Address Capable
    field(12'h086, 8, 8, ACC_RO, 0, 0);  // Message Control: Per-Vector Masking Capable
    field(12'h088, 1, 0, ACC_RO, 0, 0);  // Message Address
    field(12'h088, 31, 2, ACC_RW, 0, 0);  // Message Address
    field(12'h08c, 31, 0, ACC_RW, 0, 0);  // Message Upper Address
    field(12'h090, 15, 0, ACC_RW, 0, 0);  // Message Data
    field(12'h092, 15, 0, ACC_RO, 0, 0);  // Extended Message Data
    field(12'h100, 15, 0, ACC_RO, 'h0001, 'h0001);  // Extended Capability ID
    field(12'h100, 19, 16, ACC_RO, 2, 2);  // Capability Version
    field(12'h100, 31, 20, ACC_RO, 'h000, 'h000);  // Next Capability Offset
    field(12'h104, 4, 4, ACC_RW1C, 0, 0);  // Uncorrectable Error Status: Data Link Protocol Error
    field(12'h104, 5, 5, ACC_RW1C_DOWN, 0, 0);  // Uncorrectable Error Status: Surprise Down Error
    field(12'h104, 12, 12, ACC_RW1C, 0, 0);  // Uncorrectable Error Status: Poisoned TLP Received
    field(12'h104, 13, 13, ACC_RW1C, 0,
          0);  // Uncorrectable Error Status: Flow Control Protocol Error
    field(12'h104, 15, 15, ACC_RW1C, 0, 0);  // Uncorrectable Error Status: Completer Abort
    field(12'h104, 16, 16, ACC_RW1C, 0, 0);  // Uncorrectable Error Status: Unexpected Completion
    field(12'h104, 17, 17, ACC_RW1C, 0, 0);  // Uncorrectable Error Status: Receiver Overflow
    field(12'h104, 18, 18, ACC_RW1C, 0, 0);  // Uncorrectable Error Status: Malformed TLP
    field(12'h104, 20, 20, ACC_RW1C, 0,
          0);  // Uncorrectable Error Status: Unsupported Request Error
    field(12'h108, 4, 4, ACC_RW, 0, 0);  // Uncorrectable Error Mask
    field(12'h108, 5, 5, ACC_RW, 0, 0);  // Uncorrectable Error Mask
    field(12'h108, 12, 12, ACC_RW, 0, 0);  // Uncorrectable Error Mask
    field(12'h108, 13, 13, ACC_RW, 0, 0);  // Uncorrectable Error Mask
    field(12'h108, 15, 15, ACC_RW, 0, 0);  // Uncorrectable Error Mask
    field(12'h108, 16, 16, ACC_RW, 0, 0);  // Uncorrectable Error Mask
    field(12'h108, 17, 17, ACC_RW, 0, 0);  // Uncorrectable Error Mask
    field(12'h108, 18, 18, ACC_RW, 0, 0);  // Uncorrectable Error Mask
    field(12'h108, 20, 20, ACC_RW, 0, 0);  // Uncorrectable Error Mask
    field(12'h108, 22, 22, ACC_RW, 1, 1);  // Uncorrectable Error Mask
    field(12'h108, 26, 26, ACC_RW, 1, 1);  // Uncorrectable Error Mask
    field(12'h10c, 4, 4, ACC_RW, 1, 1);  // Uncorrectable Error Severity
    field(12'h10c, 5, 5, ACC_RW, 1, 1);  // Uncorrectable Error Severity
    field(12'h10c, 12, 12, ACC_RW, 0, 0);  // Uncorrectable Error Severity
    field(12'h10c, 13, 13, ACC_RW, 1, 1);  // Uncorrectable Error Severity
    field(12'h10c, 15, 15, ACC_RW, 0, 0);  // Uncorrectable Error Severity
    field(12'h10c, 16, 16, ACC_RW, 0, 0);  // Uncorrectable Error Severity
    field(12'h10c, 17, 17, ACC_RW, 1, 1);  // Uncorrectable Error Severity
    field(12'h10c, 18, 18, ACC_RW, 1, 1);  // Uncorrectable Error Severity
    field(12'h10c, 20, 20, ACC_RW, 0, 0);  // Uncorrectable Error Severity
    field(12'h10c, 22, 22, ACC_RW, 1, 1);  // Uncorrectable Error Severity
    field(12'h10c, 26, 26, ACC_RW, 0, 0);  // Uncorrectable Error Severity
    field(12'h110, 0, 0, ACC_RW1C, 0, 0);  // Correctable Error Status: Receiver Error
    field(12'h110, 6, 6, ACC_RW1C, 0, 0);  // Correctable Error Status: Bad TLP
    field(12'h110, 7, 7, ACC_RW1C, 0, 0);  // Correctable Error Status: Bad DLLP
    field(12'h110, 8, 8, ACC_RW1C, 0, 0);  // Correctable Error Status: REPLAY_NUM Rollover
    field(12'h110, 12, 12, ACC_RW1C, 0, 0);  // Correctable Error Status: Replay Timer Timeout
    field(12'h110, 13, 13, ACC_RW1C, 0, 0);  // Correctable Error Status: Advisory Non-Fatal Error
    field(12'h114, 0, 0, ACC_RW, 0, 0);  // Correctable Error Mask
    field(12'h114, 6, 6, ACC_RW, 0, 0);  // Correctable Error Mask
    field(12'h114, 7, 7, ACC_RW, 0, 0);  // Correctable Error Mask
    field(12'h114, 8, 8, ACC_RW, 0, 0);  // Correctable Error Mask
    field(12'h114, 12, 12, ACC_RW, 0, 0);  // Correctable Error Mask
    field(12'h114, 13, 13, ACC_RW, 1, 1);  // Correctable Error Mask
    field(12'h114, 14, 14, ACC_RW, 1, 1);  // Correctable Error Mask
    field(12'h114, 15, 15, ACC_RW, 1, 1);  // Correctable Error Mask
    field(12'h118, 4, 0, ACC_HW, 0,
          0);  // Advanced Error Capabilities and Control: First Error Pointer
    // Header Log
    for (int i = 0; i < 16; i += 4) field(12'h11c + i, 31, 0, ACC_HW, 0, 0);
    // The upstream bridge has no slot, and its Surprise Down bits read zero
    if (upstream) begin
      foreach (value[i])
      if (i == 'h5C / 4 || i == 'h60 / 4 || i == 'h7C / 4 || i == 'h80 / 4) begin
        value[i] = 0;
        writable[i] = 0;
        clear_on_one[i] = 0;
        unknown[i] = 0;
      end
      for (int i = 'h104 / 4; i <= 'h10C / 4; i++) begin
        value[i][5] = 0;
        writable[i][5] = 0;
        clear_on_one[i][5] = 0;
        unknown[i][5] = 0;
      end
    end
  endfunction

  function bit [31:0] read(int dw);
    return value[dw];
  endfunction

  function void write(int dw, bit [31:0] data, bit [3:0] byte_enable);
    bit [31:0] bytes = {
      {8{byte_enable[3]}}, {8{byte_enable[2]}}, {8{byte_enable[1]}}, {8{byte_enable[0]}}
    };
    bit [1:0] old_state = value['h44/4][1:0];
    value[dw] = (value[dw] & ~(writable[dw] & bytes)) | (data & writable[dw] & bytes);
    value[dw] &= ~(data & clear_on_one[dw] & bytes);
    // Retrain Link and PowerState values 1 and 2 do not stick
    if (dw == 'h58 / 4) value[dw][5] = 0;
    if (dw == 'h44 / 4 && (data[1:0] == 1 || data[1:0] == 2) && byte_enable[0])
      value[dw][1:0] = old_state;
  endfunction

  // Routing fields
  function bit [7:0] primary_bus();
    return value[6][7:0];
  endfunction

  function bit [7:0] secondary_bus();
    return value[6][15:8];
  endfunction

  function bit [7:0] subordinate_bus();
    return value[6][23:16];
  endfunction

  function bit d3hot();
    return value['h44/4][1:0] == 2'd3;
  endfunction

  function bit io_enable();
    return value[1][0] && !d3hot();
  endfunction

  function bit memory_enable();
    return value[1][1] && !d3hot();
  endfunction

  function bit bus_master_enable();
    return value[1][2] && !d3hot();
  endfunction

  function bit ari_forwarding();
    return value['h70/4][5];
  endfunction

  function bit secondary_bus_reset();
    return value[15][22];
  endfunction

  function bit link_disable();
    return value['h58/4][4];
  endfunction

  // Received System Error of Secondary Status
  function bit received_system_error();
    return value['h1C/4][30];
  endfunction

  function void receive_system_error();
    value['h1C/4][30] = 1;
  endfunction

  function int max_payload_bytes();
    int code = value['h50/4][7:5];
    if (code > 2) code = 2;
    return 128 << code;
  endfunction

  function bit in_memory_window(bit [63:0] address);
    bit [63:0] base = {32'd0, value[8][15:4], 20'h00000};
    bit [63:0] limit = {32'd0, value[8][31:20], 20'hFFFFF};
    bit [63:0] prefetch_base = {value[10], value[9][15:4], 20'h00000};
    bit [63:0] prefetch_limit = {value[11], value[9][31:20], 20'hFFFFF};
    if (base <= limit && address >= base && address <= limit) return 1;
    if (prefetch_base <= prefetch_limit && address >= prefetch_base && address <= prefetch_limit)
      return 1;
    return 0;
  endfunction

  function bit in_io_window(bit [63:0] address);
    bit [63:0] base = {32'd0, value[12][15:0], value[7][7:4], 12'h000};
    bit [63:0] limit = {32'd0, value[12][31:16], value[7][15:12], 12'hFFF};
    return base <= limit && address >= base && address <= limit;
  endfunction

  function bit claims_bus(bit [7:0] bus);
    return bus >= secondary_bus() && bus <= subordinate_bus() && secondary_bus() != 0;
  endfunction
endclass
