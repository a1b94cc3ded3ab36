// Memory bank pool of the quads

module pza_bank_pool
  import pza_pkg::*;
(
    input logic clk,
    input lane_mode_e strap_lane_mode,

    // Replay buffer banks, [slot][bank of the slot]
    input replay_mem_req_t [NUM_PORTS-1:0][MAX_DW/QUAD_DW-1:0] slot_replay_req,
    output logic [NUM_PORTS-1:0][MAX_DW/QUAD_DW-1:0][REPLAY_ROW_BITS-1:0] slot_replay_rdata,

    // Receive banks
    input  rx_mem_req_t [NUM_PORTS-1:0][MAX_DW/QUAD_DW-1:0] slot_rx_req,
    output rx_mem_rsp_t [NUM_PORTS-1:0][MAX_DW/QUAD_DW-1:0] slot_rx_rsp
);

  localparam int unsigned NUM_MODES = 4;  // strap value 3 maps like x4
  localparam int unsigned SLOT_MAX_QUADS = MAX_DW / QUAD_DW;

  // Place the header tables in register-file macros although each is under the
  // flop limit. In flops the 96 tables came to 1.9 million cells, 87% of the
  // pool, and its timing run ran out of memory.
  localparam int unsigned HEADER_FLOP_BITS = 512;

  replay_mem_req_t [NUM_MODES-1:0][NUM_QUADS-1:0] mode_replay_req;
  rx_mem_req_t [NUM_MODES-1:0][NUM_QUADS-1:0] mode_rx_req;
  logic [NUM_MODES-1:0][NUM_PORTS-1:0][SLOT_MAX_QUADS-1:0][REPLAY_ROW_BITS-1:0] mode_replay_rdata;
  rx_mem_rsp_t [NUM_MODES-1:0][NUM_PORTS-1:0][SLOT_MAX_QUADS-1:0] mode_rx_rsp;
  replay_mem_req_t [NUM_QUADS-1:0] quad_replay_req;
  rx_mem_req_t [NUM_QUADS-1:0] quad_rx_req;
  logic [NUM_QUADS-1:0][REPLAY_ROW_BITS-1:0] quad_replay_rdata;
  rx_mem_rsp_t [NUM_QUADS-1:0] quad_rx_rsp;
  lane_mode_e mode;

  assign mode = lane_mode_normalize(strap_lane_mode);

  // Route banks to slots for every strap
  for (genvar mode_index = 0; mode_index < NUM_MODES; mode_index++) begin : g_mode
    localparam lane_mode_e MODE = lane_mode_e'(mode_index);

    for (genvar quad = 0; quad < NUM_QUADS; quad++) begin : g_quad
      localparam int unsigned OWNER = quad_port(MODE, quad);
      localparam int unsigned INDEX = quad - port_first_quad(MODE, OWNER);

      assign mode_replay_req[mode_index][quad] = slot_replay_req[OWNER][INDEX];
      assign mode_rx_req[mode_index][quad] = slot_rx_req[OWNER][INDEX];
    end

    for (genvar slot = 0; slot < NUM_PORTS; slot++) begin : g_slot
      localparam int unsigned FIRST = port_first_quad(MODE, slot);
      localparam int unsigned USED = port_quads(MODE, slot);

      for (genvar index = 0; index < SLOT_MAX_QUADS; index++) begin : g_index
        if (index < USED && index < slot_quads(slot)) begin : g_used
          assign mode_replay_rdata[mode_index][slot][index] = quad_replay_rdata[FIRST+index];
          assign mode_rx_rsp[mode_index][slot][index] = quad_rx_rsp[FIRST+index];
        end else begin : g_unused
          assign mode_replay_rdata[mode_index][slot][index] = '0;
          assign mode_rx_rsp[mode_index][slot][index] = '0;
        end
      end
    end
  end

  assign quad_replay_req = mode_replay_req[mode];
  assign quad_rx_req = mode_rx_req[mode];
  assign slot_replay_rdata = mode_replay_rdata[mode];
  assign slot_rx_rsp = mode_rx_rsp[mode];

  // Banks of each quad
  for (genvar quad = 0; quad < NUM_QUADS; quad++) begin : g_bank
    pza_ram_1p #(
        .WIDTH(REPLAY_ROW_BITS),
        .DEPTH(REPLAY_ROWS)
    ) u_replay (
        .clk(clk),
        .read_enable(quad_replay_req[quad].enable & ~quad_replay_req[quad].write),
        .write_enable(quad_replay_req[quad].enable & quad_replay_req[quad].write),
        .address(quad_replay_req[quad].addr),
        .write_data(quad_replay_req[quad].data),
        .read_data(quad_replay_rdata[quad])
    );

    for (genvar sub_bank = 0; sub_bank < SUB_BANKS; sub_bank++) begin : g_payload
      rx_payload_mem_req_t request;

      assign request = quad_rx_req[quad].payload[sub_bank];

      pza_ram_2p #(
          .WIDTH(RX_GRANULE_BITS),
          .DEPTH(RX_SUB_ROWS)
      ) u_payload (
          .clk(clk),
          .read_enable(request.read),
          .read_address(request.read_addr),
          .read_data(quad_rx_rsp[quad].payload[sub_bank]),
          .write_enable(request.write),
          .write_address(request.write_addr),
          .write_data(request.write_data)
      );
    end

    pza_ram_2p #(
        .WIDTH(RX_GROUP_BITS),
        .DEPTH(RX_GROUP_ROWS)
    ) u_group (
        .clk(clk),
        .read_enable(quad_rx_req[quad].group.read),
        .read_address(quad_rx_req[quad].group.read_addr),
        .read_data(quad_rx_rsp[quad].group),
        .write_enable(quad_rx_req[quad].group.write),
        .write_address(quad_rx_req[quad].group.write_addr),
        .write_data(quad_rx_req[quad].group.write_data)
    );

    for (genvar hdr_bank = 0; hdr_bank < RX_HDR_BANKS; hdr_bank++) begin : g_hdr
      rx_hdr_mem_req_t request;

      assign request = quad_rx_req[quad].hdr[hdr_bank];

      pza_ram_2p #(
          .WIDTH(RX_HDR_BITS),
          .DEPTH(RX_HDR_ROWS),
          .FLOP_BITS(HEADER_FLOP_BITS)
      ) u_hdr (
          .clk(clk),
          .read_enable(request.read),
          .read_address(request.read_addr),
          .read_data(quad_rx_rsp[quad].hdr[hdr_bank]),
          .write_enable(request.write),
          .write_address(request.write_addr),
          .write_data(request.write_data)
      );
    end
  end

endmodule
