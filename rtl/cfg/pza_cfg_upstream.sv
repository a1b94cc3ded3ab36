// Switch TLPs toward the root

module pza_cfg_upstream
  import pza_pkg::*;
  import pza_cfg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic config_reset,

    // Configuration completion
    input logic request_upstream_valid,
    input local_tlp_t request_upstream_tlp,
    output logic upstream_request_ready,

    // Bridge identities and upstream bridge enables
    input logic [NUM_PORTS-1:0][15:0] bridge_upstream_id,
    input logic bridge_upstream_serr_forward,

    // Error signaling, MSI events and INTx levels of the bridges
    input err_signal_t [NUM_PORTS-1:0] bridge_upstream_err_signal,
    input port_mask_t bridge_upstream_msi_event,
    input logic [NUM_PORTS-1:0][63:0] bridge_upstream_msi_address,
    input logic [NUM_PORTS-1:0][15:0] bridge_upstream_msi_data,
    input port_mask_t bridge_upstream_intx,

    // PME_TO_Ack of the gather
    input logic message_upstream_pme_ack,

    // Upstream egress
    output logic cfg_egress_valid,
    output local_tlp_t cfg_egress_tlp,
    input logic egress_cfg_ready
);

  typedef enum logic [2:0] {
    SOURCE_COMPLETION = 3'd0,
    SOURCE_PME_ACK = 3'd1,
    SOURCE_ERROR = 3'd2,
    SOURCE_MSI = 3'd3,
    SOURCE_INTX = 3'd4
  } source_e;

  localparam int unsigned NUM_SOURCES = 5;
  localparam int unsigned NUM_PINS = 4;

  logic out_valid_q;
  local_tlp_t out_tlp_q;
  logic load;
  logic [NUM_SOURCES-1:0] source_request;
  logic [NUM_SOURCES-1:0] source_grant;
  logic pme_ack_pending_q;
  err_signal_t [NUM_PORTS-1:0] err_pending_q;
  err_signal_t [NUM_PORTS-1:0] err_arrive;
  port_mask_t err_request;
  port_mask_t err_grant;
  err_signal_t err_pending_picked;
  logic [15:0] err_id;
  err_signal_t err_pick;
  port_mask_t msi_pending_q;
  port_mask_t msi_grant;
  logic [15:0] msi_id;
  logic [15:0] msi_data;
  logic [NUM_PINS-1:0] intx_wire;
  logic [NUM_PINS-1:0] intx_sent_q;
  logic [NUM_PINS-1:0] intx_change;
  logic [1:0] intx_pin;
  local_tlp_t source_tlp;
  local_tlp_t msi_tlp;
  local_tlp_t pme_ack_tlp;
  local_tlp_t err_tlp;
  local_tlp_t intx_tlp;
  logic msi_wide;
  logic [7:0] intx_code;
  logic err_send;
  err_signal_t [NUM_PORTS-1:0] err_pending_next;
  logic [NUM_PINS-1:0] intx_sent_next;
  logic [63:0] msi_address;
  logic [7:0] err_code;

  assign load = !out_valid_q || egress_cfg_ready;

  // Collect error signals
  // A downstream bridge signals on the internal bus, so its message passes
  // the upstream bridge only with that bridge's SERR# Enable in Bridge Control.
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      err_arrive[port] = (port == UPSTREAM_PORT || bridge_upstream_serr_forward) ?
          bridge_upstream_err_signal[port] : '0;
    end
  end

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      err_request[port] = err_pending_q[port] != '0;
    end
  end

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      err_pending_next[port] = config_reset ? '0 :
          (err_pending_q[port] & ~((err_send && err_grant[port]) ? err_pick : '0)) |
          err_arrive[port];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_pending_q <= '0;
    end else if (config_reset || err_arrive != '0 || err_send) begin
      err_pending_q <= err_pending_next;
    end
  end

  pza_rr_arb #(
      .N(NUM_PORTS)
  ) u_err_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(err_request),
      .advance(load && source_grant[SOURCE_ERROR]),
      .grant  (err_grant)
  );

  // Send the most severe pending message of the picked bridge first
  always_comb begin
    err_pending_picked = '0;
    err_id = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      err_pending_picked = err_pending_picked | (err_grant[port] ? err_pending_q[port] : '0);
      err_id = err_id | (err_grant[port] ? bridge_upstream_id[port] : '0);
    end
  end

  assign err_pick.fatal = err_pending_picked.fatal;
  assign err_pick.nonfatal = !err_pending_picked.fatal && err_pending_picked.nonfatal;
  assign err_pick.correctable = !err_pending_picked.fatal && !err_pending_picked.nonfatal;
  assign err_code = err_pick.fatal ? MSG_ERR_FATAL :
      err_pick.nonfatal ? MSG_ERR_NONFATAL : MSG_ERR_COR;
  assign err_send = load && source_grant[SOURCE_ERROR];

  // Hold MSI events until sent
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msi_pending_q <= '0;
    end else if (config_reset || bridge_upstream_msi_event != '0 ||
                 (load && source_grant[SOURCE_MSI])) begin
      msi_pending_q <= config_reset ? '0 :
          (msi_pending_q & ~((load && source_grant[SOURCE_MSI]) ? msi_grant : '0)) |
          bridge_upstream_msi_event;
    end
  end

  pza_rr_arb #(
      .N(NUM_PORTS)
  ) u_msi_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(msi_pending_q),
      .advance(load && source_grant[SOURCE_MSI]),
      .grant  (msi_grant)
  );

  always_comb begin
    msi_address = '0;
    msi_id = '0;
    msi_data = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      msi_address = msi_address | (msi_grant[port] ? bridge_upstream_msi_address[port] : '0);
      msi_id = msi_id | (msi_grant[port] ? bridge_upstream_id[port] : '0);
      msi_data = msi_data | (msi_grant[port] ? bridge_upstream_msi_data[port] : '0);
    end
  end

  // Track the INTx wires of the bridges
  // Bridge p is device p-1 on the internal bus, so its INTA appears on
  // upstream pin (p-1) mod 4. An upstream reset drops the wires silently.
  always_comb begin
    for (int pin = 0; pin < NUM_PINS; pin++) begin
      intx_wire[pin] = 1'b0;
      for (int port = 1; port < NUM_PORTS; port++) begin
        intx_wire[pin] = intx_wire[pin] | (((port - 1) % NUM_PINS == pin) && bridge_upstream_intx[port]);
      end
    end
  end

  assign intx_change = intx_wire ^ intx_sent_q;

  assign intx_pin = intx_change[0] ? 2'd0 : intx_change[1] ? 2'd1 : intx_change[2] ? 2'd2 : 2'd3;

  always_comb begin
    for (int pin = 0; pin < NUM_PINS; pin++) begin
      intx_sent_next[pin] = !config_reset &&
          ((intx_pin == 2'(pin)) ? intx_wire[pin] : intx_sent_q[pin]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intx_sent_q <= '0;
    end else if (config_reset || (load && source_grant[SOURCE_INTX])) begin
      intx_sent_q <= intx_sent_next;
    end
  end

  // Hold the PME_TO_Ack until sent
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pme_ack_pending_q <= 1'b0;
    end else if (config_reset || message_upstream_pme_ack ||
                 (load && source_grant[SOURCE_PME_ACK])) begin
      pme_ack_pending_q <= !config_reset && message_upstream_pme_ack;
    end
  end

  // Pick a source in turn
  assign source_request[SOURCE_COMPLETION] = request_upstream_valid;
  assign source_request[SOURCE_PME_ACK] = pme_ack_pending_q;
  assign source_request[SOURCE_ERROR] = err_request != '0;
  assign source_request[SOURCE_MSI] = msi_pending_q != '0;
  assign source_request[SOURCE_INTX] = intx_change != '0;

  pza_rr_arb #(
      .N(NUM_SOURCES)
  ) u_source_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(source_request),
      .advance(load),
      .grant  (source_grant)
  );

  assign upstream_request_ready = load && source_grant[SOURCE_COMPLETION];

  // Build the granted TLP
  assign msi_wide = msi_address[63:32] != '0;
  assign intx_code = (intx_wire[intx_pin] ? MSG_ASSERT_INTA : MSG_DEASSERT_INTA) + 8'(intx_pin);

  always_comb begin
    msi_tlp = '0;
    msi_tlp.hdr[0][31:29] = msi_wide ? FMT_4DW_DATA : FMT_3DW_DATA;
    msi_tlp.hdr[0][28:24] = TYPE_MEM;
    msi_tlp.hdr[0][9:0] = 10'd1;
    msi_tlp.hdr[1][31:16] = msi_id;
    msi_tlp.hdr[1][3:0] = 4'hF;
    msi_tlp.hdr[2] = msi_wide ? msi_address[63:32] : msi_address[31:0];
    msi_tlp.hdr[3] = msi_wide ? msi_address[31:0] : 32'h0;
    msi_tlp.data = swap_bytes({16'h0000, msi_data});
  end

  assign pme_ack_tlp = '{
          hdr:
          message_hdr
          (
              bridge_upstream_id[UPSTREAM_PORT], MSG_ROUTE_GATHER, MSG_PME_TO_ACK, 1'b0
          ),
          data: '0
      };
  assign err_tlp = '{hdr: message_hdr(err_id, MSG_ROUTE_ROOT, err_code, 1'b0), data: '0};
  assign intx_tlp = '{
          hdr: message_hdr(bridge_upstream_id[UPSTREAM_PORT], MSG_ROUTE_LOCAL, intx_code, 1'b0),
          data: '0
      };

  assign source_tlp = source_grant[SOURCE_PME_ACK] ? pme_ack_tlp :
      source_grant[SOURCE_ERROR] ? err_tlp :
      source_grant[SOURCE_MSI] ? msi_tlp :
      source_grant[SOURCE_INTX] ? intx_tlp : request_upstream_tlp;

  // Register the output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (load) begin
      out_valid_q <= source_request != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (load && source_request != '0) begin
      out_tlp_q <= source_tlp;
    end
  end

  assign cfg_egress_valid = out_valid_q;
  assign cfg_egress_tlp   = out_tlp_q;

endmodule
