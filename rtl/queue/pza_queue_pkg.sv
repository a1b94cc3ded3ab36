// Ordering queue definitions

package pza_queue_pkg;

  import pza_pkg::*;

  // Lists: one per egress and class
  localparam int unsigned NUM_LISTS = NUM_PORTS * NUM_CLASSES;
  localparam int unsigned LIST_W = 5;

  // Broadcasts waiting for a copy at some egress. The pointers carry a wrap bit.
  localparam int unsigned BROADCAST_DEPTH = 8;
  localparam int unsigned BROADCAST_PTR_W = $clog2(BROADCAST_DEPTH) + 1;
  typedef logic [BROADCAST_PTR_W-1:0] broadcast_ptr_t;

  // Header indices per quad, one per receive header entry, and indices of
  // switch-built entries
  localparam int unsigned HDR_PER_QUAD = RX_HDR_ROWS * RX_HDR_BANKS;
  localparam int unsigned SYNTH_ENTRIES = 16;
  localparam int unsigned SYNTH_W = 4;

  // Width of the queue's count of handed-over bookings
  localparam int unsigned HANDOVER_W = 3;


  // Posted sequence numbers, twice the deepest queue
  localparam int unsigned STAMP_W = 11;
  typedef logic [STAMP_W-1:0] stamp_t;

  // A non-posted or completion head shown this long without a grant yields to
  // the other ready heads, and its class is then passed over for the backoff time
  localparam int unsigned WAIT_LIMIT = 31;
  localparam int unsigned WAIT_W = 5;
  localparam int unsigned BACKOFF = 63;
  localparam int unsigned BACKOFF_W = 6;

  // What each list head keeps in flops, also stored with the link
  typedef struct packed {
    logic [5:0] rows;
    logic [8:0] data_credits;
    intx_op_e   intx_op;
    logic [1:0] intx_pin;
  } request_info_t;

  typedef struct packed {
    stamp_t stamp;  // posted sequence number (P) or posted count ahead of it (NP, CPL)
    logic relaxed_order;
    logic id_based_order;
    logic pass_posted;
    logic [15:0] requester_id;
  } order_info_t;

  typedef struct packed {
    request_info_t request;
    order_info_t   order;
  } entry_info_t;

  typedef struct packed {
    hdr_index_t  index;
    entry_info_t info;
  } link_t;

  // Source shown on an egress request
  typedef enum logic [1:0] {
    SOURCE_POSTED = 2'd0,
    SOURCE_NON_POSTED = 2'd1,
    SOURCE_COMPLETION = 2'd2,
    SOURCE_BROADCAST = 2'd3
  } source_e;

  localparam int unsigned NUM_SOURCES = 4;
  typedef logic [NUM_SOURCES-1:0] source_pick_t;

  function automatic logic [LIST_W-1:0] class_list(int unsigned egress, tlp_class_e tlp_class);
    return LIST_W'(egress * NUM_CLASSES + int'(tlp_class));
  endfunction

  // Data credits of a payload, 4 DWs each, without the digest
  function automatic logic [8:0] payload_credits(logic [10:0] payload_dw, logic digest);
    return 9'((12'(payload_dw) - 12'(digest) + 12'd3) >> 2);
  endfunction

endpackage
