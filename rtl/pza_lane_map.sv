// Lane map between PHY quads and port slots

module pza_lane_map
  import pza_pkg::*;
(
    input lane_mode_e strap_lane_mode,

    // PHY side, per quad
    input logic [NUM_QUADS-1:0] phy_rx_valid,
    input logic [NUM_QUADS-1:0][QUAD_BITS-1:0] phy_rx_data,
    input logic [NUM_QUADS-1:0][QUAD_DW-1:0] phy_rx_tlp_start,
    input logic [NUM_QUADS-1:0][QUAD_DW-1:0] phy_rx_dllp_start,
    input logic [NUM_QUADS-1:0][QUAD_DW-1:0] phy_rx_end,
    input logic [NUM_QUADS-1:0][QUAD_DW-1:0] phy_rx_bad_end,
    output logic [NUM_QUADS-1:0] phy_tx_valid,
    output logic [NUM_QUADS-1:0][QUAD_BITS-1:0] phy_tx_data,
    output logic [NUM_QUADS-1:0][QUAD_DW-1:0] phy_tx_tlp_start,
    output logic [NUM_QUADS-1:0][QUAD_DW-1:0] phy_tx_dllp_start,
    output logic [NUM_QUADS-1:0][QUAD_DW-1:0] phy_tx_end,
    output logic [NUM_QUADS-1:0][QUAD_DW-1:0] phy_tx_bad_end,
    input logic [NUM_QUADS-1:0] phy_tx_ready,
    input logic [NUM_QUADS-1:0] phy_link_up,
    input link_width_t [NUM_QUADS-1:0] phy_link_width,
    input link_rate_t [NUM_QUADS-1:0] phy_link_rate,
    input logic [NUM_QUADS-1:0] phy_hot_reset,
    output logic [NUM_QUADS-1:0] phy_retrain_req,
    output logic [NUM_QUADS-1:0] phy_link_disable_req,
    output logic [NUM_QUADS-1:0] phy_hot_reset_req,

    // Slot side, a slot narrower than x16 uses the low DWs
    output port_mask_t slot_rx_valid,
    output logic [NUM_PORTS-1:0][MAX_BITS-1:0] slot_rx_data,
    output logic [NUM_PORTS-1:0][MAX_DW-1:0] slot_rx_tlp_start,
    output logic [NUM_PORTS-1:0][MAX_DW-1:0] slot_rx_dllp_start,
    output logic [NUM_PORTS-1:0][MAX_DW-1:0] slot_rx_end,
    output logic [NUM_PORTS-1:0][MAX_DW-1:0] slot_rx_bad_end,
    input port_mask_t slot_tx_valid,
    input logic [NUM_PORTS-1:0][MAX_BITS-1:0] slot_tx_data,
    input logic [NUM_PORTS-1:0][MAX_DW-1:0] slot_tx_tlp_start,
    input logic [NUM_PORTS-1:0][MAX_DW-1:0] slot_tx_dllp_start,
    input logic [NUM_PORTS-1:0][MAX_DW-1:0] slot_tx_end,
    input logic [NUM_PORTS-1:0][MAX_DW-1:0] slot_tx_bad_end,
    output port_mask_t slot_tx_ready,
    output port_mask_t slot_link_up,
    output link_width_t [NUM_PORTS-1:0] slot_link_width,
    output link_rate_t [NUM_PORTS-1:0] slot_link_rate,
    output port_mask_t slot_hot_reset,
    input port_mask_t slot_retrain_req,
    input port_mask_t slot_link_disable_req,
    input port_mask_t slot_hot_reset_req
);

  localparam int unsigned NUM_MODES = 4;  // strap value 3 maps like x4
  localparam int unsigned SLOT_MAX_QUADS = MAX_DW / QUAD_DW;

  // Per-quad marker bundle
  typedef struct packed {
    logic [QUAD_BITS-1:0] data;
    logic [QUAD_DW-1:0]   tlp_start;
    logic [QUAD_DW-1:0]   dllp_start;
    logic [QUAD_DW-1:0]   end_marker;
    logic [QUAD_DW-1:0]   bad_end;
  } quad_beat_t;

  // Control signals of a port's first quad
  typedef struct packed {
    logic valid;
    logic tx_ready;
    logic link_up;
    link_width_t width;
    link_rate_t rate;
    logic hot_reset;
  } port_status_t;

  quad_beat_t [NUM_QUADS-1:0] quad_rx;
  quad_beat_t [NUM_PORTS-1:0][SLOT_MAX_QUADS-1:0] slot_tx;
  quad_beat_t [NUM_MODES-1:0][NUM_PORTS-1:0][SLOT_MAX_QUADS-1:0] mode_slot_rx;
  port_status_t [NUM_MODES-1:0][NUM_PORTS-1:0] mode_slot_status;
  quad_beat_t [NUM_MODES-1:0][NUM_QUADS-1:0] mode_quad_tx;
  logic [NUM_MODES-1:0][NUM_QUADS-1:0] mode_quad_valid;
  logic [NUM_MODES-1:0][NUM_QUADS-1:0][2:0] mode_quad_request;
  lane_mode_e mode;

  assign mode = lane_mode_normalize(strap_lane_mode);

  // Bundle the quads
  for (genvar quad = 0; quad < NUM_QUADS; quad++) begin : g_quad_rx
    assign quad_rx[quad] = '{
            data: phy_rx_data[quad],
            tlp_start: phy_rx_tlp_start[quad],
            dllp_start: phy_rx_dllp_start[quad],
            end_marker: phy_rx_end[quad],
            bad_end: phy_rx_bad_end[quad]
        };
  end

  for (genvar slot = 0; slot < NUM_PORTS; slot++) begin : g_slot_tx
    for (genvar index = 0; index < SLOT_MAX_QUADS; index++) begin : g_index
      assign slot_tx[slot][index] = '{
              data: slot_tx_data[slot][index*QUAD_BITS+:QUAD_BITS],
              tlp_start: slot_tx_tlp_start[slot][index*QUAD_DW+:QUAD_DW],
              dllp_start: slot_tx_dllp_start[slot][index*QUAD_DW+:QUAD_DW],
              end_marker: slot_tx_end[slot][index*QUAD_DW+:QUAD_DW],
              bad_end: slot_tx_bad_end[slot][index*QUAD_DW+:QUAD_DW]
          };
    end
  end

  // Build every strap's map, the strap picks one
  for (genvar mode_index = 0; mode_index < NUM_MODES; mode_index++) begin : g_mode
    localparam lane_mode_e MODE = lane_mode_e'(mode_index);

    for (genvar slot = 0; slot < NUM_PORTS; slot++) begin : g_slot
      localparam int unsigned FIRST = port_first_quad(MODE, slot);
      localparam int unsigned USED = port_quads(MODE, slot);

      for (genvar index = 0; index < SLOT_MAX_QUADS; index++) begin : g_index
        if (index < USED && index < slot_quads(slot)) begin : g_used
          assign mode_slot_rx[mode_index][slot][index] = quad_rx[FIRST+index];
        end else begin : g_unused
          assign mode_slot_rx[mode_index][slot][index] = '0;
        end
      end

      if (USED != 0) begin : g_status
        assign mode_slot_status[mode_index][slot] = '{
                valid: phy_rx_valid[FIRST],
                tx_ready: phy_tx_ready[FIRST],
                link_up: phy_link_up[FIRST],
                width: phy_link_width[FIRST],
                rate: phy_link_rate[FIRST],
                hot_reset: phy_hot_reset[FIRST]
            };
      end else begin : g_no_status
        assign mode_slot_status[mode_index][slot] = '0;
      end
    end

    for (genvar quad = 0; quad < NUM_QUADS; quad++) begin : g_quad
      localparam int unsigned OWNER = quad_port(MODE, quad);
      localparam int unsigned INDEX = quad - port_first_quad(MODE, OWNER);

      assign mode_quad_tx[mode_index][quad] = slot_tx[OWNER][INDEX];
      assign mode_quad_valid[mode_index][quad] = slot_tx_valid[OWNER];

      // Drive port requests on the first quad only
      if (INDEX == 0) begin : g_first
        assign mode_quad_request[mode_index][quad] = {
          slot_retrain_req[OWNER], slot_link_disable_req[OWNER], slot_hot_reset_req[OWNER]
        };
      end else begin : g_other
        assign mode_quad_request[mode_index][quad] = '0;
      end
    end
  end

  // Select the strapped map
  for (genvar slot = 0; slot < NUM_PORTS; slot++) begin : g_slot_out
    quad_beat_t [SLOT_MAX_QUADS-1:0] rx;
    port_status_t status;

    assign rx = mode_slot_rx[mode][slot];
    assign status = mode_slot_status[mode][slot];

    for (genvar index = 0; index < SLOT_MAX_QUADS; index++) begin : g_index
      assign slot_rx_data[slot][index*QUAD_BITS+:QUAD_BITS] = rx[index].data;
      assign slot_rx_tlp_start[slot][index*QUAD_DW+:QUAD_DW] = rx[index].tlp_start;
      assign slot_rx_dllp_start[slot][index*QUAD_DW+:QUAD_DW] = rx[index].dllp_start;
      assign slot_rx_end[slot][index*QUAD_DW+:QUAD_DW] = rx[index].end_marker;
      assign slot_rx_bad_end[slot][index*QUAD_DW+:QUAD_DW] = rx[index].bad_end;
    end

    assign slot_rx_valid[slot] = status.valid;
    assign slot_tx_ready[slot] = status.tx_ready;
    assign slot_link_up[slot] = status.link_up;
    assign slot_link_width[slot] = status.width;
    assign slot_link_rate[slot] = status.rate;
    assign slot_hot_reset[slot] = status.hot_reset;
  end

  for (genvar quad = 0; quad < NUM_QUADS; quad++) begin : g_quad_out
    quad_beat_t tx;

    assign tx = mode_quad_tx[mode][quad];
    assign phy_tx_valid[quad] = mode_quad_valid[mode][quad];
    assign phy_tx_data[quad] = tx.data;
    assign phy_tx_tlp_start[quad] = tx.tlp_start;
    assign phy_tx_dllp_start[quad] = tx.dllp_start;
    assign phy_tx_end[quad] = tx.end_marker;
    assign phy_tx_bad_end[quad] = tx.bad_end;
    assign {phy_retrain_req[quad], phy_link_disable_req[quad], phy_hot_reset_req[quad]} =
        mode_quad_request[mode][quad];
  end

endmodule
