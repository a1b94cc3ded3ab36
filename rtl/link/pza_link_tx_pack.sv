// Link transmit packer

module pza_link_tx_pack
  import pza_pkg::*;
  import pza_link_crc_pkg::*;
#(
    parameter int unsigned DW = 32,
    localparam int unsigned BITS = DW * DW_BITS,
    localparam int unsigned DW_INDEX_W = $clog2(DW),
    localparam int unsigned POS_W = 7,
    localparam int unsigned QUEUE_DEPTH = 3
) (
    input logic clk,
    input logic rst_n,
    input logic [5:0] lane_dw,
    input logic link_up,
    input logic dl_active_q,
    input logic trained_slow,

    // Wire-image TLP beats
    input logic tx_beat_valid,
    input logic [DW-1:0][31:0] tx_beat_data,
    input logic tx_beat_first,
    input logic [DW_INDEX_W-1:0] tx_beat_first_dw,
    input logic tx_beat_last,
    input logic [DW_INDEX_W-1:0] tx_beat_last_dw,
    input logic tx_beat_bad,
    input logic tx_beat_close,
    input logic [DW_INDEX_W-1:0] tx_beat_close_dw,
    input logic tx_beat_close_bad,
    output logic pack_ready,
    output logic pack_empty,

    // DLLPs in priority order
    input logic [1:0] dllp_valid,
    input logic [1:0][31:0] dllp_body,
    output logic [1:0] dllp_sent,
    output logic dllp_starved,

    // PHY transmit stream
    output logic link_phy_tx_valid,
    output logic [BITS-1:0] link_phy_tx_data,
    output logic [DW-1:0] link_phy_tx_tlp_start,
    output logic [DW-1:0] link_phy_tx_dllp_start,
    output logic [DW-1:0] link_phy_tx_end,
    output logic [DW-1:0] link_phy_tx_bad_end,
    input logic phy_link_tx_ready,
    output logic pack_underrun,
    output logic pack_boundary
);

  typedef struct packed {
    logic [DW-1:0][31:0] data;
    logic first;
    logic [DW_INDEX_W-1:0] first_dw;
    logic last;
    logic [DW_INDEX_W-1:0] last_dw;
    logic bad;
    logic close;
    logic [DW_INDEX_W-1:0] close_dw;
    logic close_bad;
  } queue_entry_t;

  typedef logic [1:0] queue_count_t;

  // A DLLP that waits this many cycles holds off new TLP starts until it is sent
  localparam int unsigned STARVE_CYCLES = 7;

  logic dl_active;

  assign dl_active = dl_active_q & link_up;

  logic out_valid_q;
  logic out_advance;
  assign out_advance = !out_valid_q | phy_link_tx_ready;

  // Beat queue, head in entry 0
  queue_entry_t [QUEUE_DEPTH-1:0] queue_q;
  queue_count_t queue_count_q;
  queue_entry_t head;
  logic head_valid;

  assign head = queue_q[0];
  assign head_valid = (queue_count_q != '0);

  // The transmit pipeline moves on registered room alone, so no PHY handshake reaches it.
  assign pack_ready = (queue_count_q < queue_count_t'(QUEUE_DEPTH));
  assign pack_empty = (queue_count_q == '0);

  logic tlp_active_q;
  logic [DW-1:0] wire_tlp_start;
  logic [DW-1:0] wire_dllp_start;
  logic [DW-1:0] wire_end;
  logic [DW-1:0] wire_bad_end;
  logic [DW-1:0][31:0] wire_data;
  logic [1:0] sent;
  logic [1:0][DW_INDEX_W-1:0] dllp_dw;
  logic take;
  logic underrun;
  logic tlp_active_d;
  logic boundary;
  logic hold_start;
  logic acknak_waiting;
  logic end_queued;
  logic hold_for_slow_phy;

  // Find the end of the head TLP among the queued beats
  assign end_queued = (queue_q[0].last && queue_count_q != '0)
                    | (queue_q[1].last && queue_count_q >= queue_count_t'(2))
                    | (queue_q[2].last && queue_count_q == queue_count_t'(3));

  // Hold a TLP that would start at DW 0 on a link trained below the strap's lanes or top rate
  // until the queue is full or holds its end. A cut-through TLP from an ingress of the same rate can arrive a beat time late after
  // its start, and only beats already queued cover that gap, because the PHY takes the next
  // beat one beat time after the last.
  assign hold_for_slow_phy = trained_slow && head.first && (head.first_dw == '0) && !tlp_active_q
                           && !end_queued && (queue_count_q != queue_count_t'(QUEUE_DEPTH));

  assign acknak_waiting = dllp_valid[0]
                        & ((dllp_body[0][31:24] == DLLP_ACK)
                           | (dllp_body[0][31:24] == DLLP_NAK));

  // Head beat as it stands, DLLPs after the last packet in it
  always_comb begin
    logic [POS_W-1:0] free;
    logic [POS_W-1:0] lanes;
    lanes = POS_W'(lane_dw);
    free = '0;
    take = 1'b0;
    underrun = 1'b0;
    boundary = 1'b0;
    sent = '0;
    dllp_dw = '0;
    wire_tlp_start = '0;
    wire_dllp_start = '0;
    wire_end = '0;
    wire_bad_end = '0;
    tlp_active_d = tlp_active_q;

    // Hold a TLP that would start at DW 0 while an Ack or Nak waits, and send the DLLP alone.
    // Otherwise the Ack, which missed the end of the TLP before, would wait for this whole TLP
    // as well and could pass the AckNak latency limit.
    hold_start = dl_active && head_valid && head.first && (head.first_dw == '0) && !tlp_active_q
               && (acknak_waiting || hold_for_slow_phy);

    if (dl_active && head_valid && !hold_start) begin
      take = 1'b1;
      if (head.first) wire_tlp_start[head.first_dw] = 1'b1;
      if (head.close) begin
        wire_end[head.close_dw] = 1'b1;
        wire_bad_end[head.close_dw] = head.close_bad;
      end
      if (head.last) begin
        wire_end[head.last_dw] = 1'b1;
        wire_bad_end[head.last_dw] = head.bad;
      end
      boundary = head.first & (head.close | head.last & (head.last_dw < head.first_dw));
      if (head.first && !(head.last && head.last_dw > head.first_dw)) begin
        tlp_active_d = 1'b1;
        free = lanes;
      end else if (head.last) begin
        tlp_active_d = 1'b0;
        free = POS_W'(head.last_dw) + 1'b1;
      end else begin
        free = lanes;
      end
    end else if (tlp_active_q && dl_active) begin
      underrun = 1'b1;
      free = lanes;
    end

    // DLLPs in the free DWs, two DWs each, never across beats
    for (int d = 0; d < 2; d++) begin
      if (dllp_valid[d] && (d == 0 || sent[0]) && free + 2 <= lanes) begin
        sent[d] = 1'b1;
        dllp_dw[d] = free[DW_INDEX_W-1:0];
        wire_dllp_start[free[DW_INDEX_W-1:0]] = 1'b1;
        free = free + POS_W'(2);
      end
    end
  end

  always_comb begin
    wire_data = take ? head.data : '0;
    for (int d = 0; d < 2; d++) begin
      if (sent[d]) begin
        wire_data[dllp_dw[d]] = dllp_body[d];
        wire_data[dllp_dw[d]+1'b1] = {dllp_crc(dllp_body[d]), 16'd0};
      end
    end
  end

  // Zero every DW outside a packet, as idle DWs must be on transmit
  logic [DW-1:0] keep;
  always_comb begin
    logic in_packet;
    logic dllp_second;
    in_packet   = tlp_active_q & dl_active;
    dllp_second = 1'b0;
    for (int x = 0; x < DW; x++) begin
      if (wire_tlp_start[x]) in_packet = 1'b1;
      keep[x] = in_packet | wire_dllp_start[x] | dllp_second;
      dllp_second = wire_dllp_start[x];
      if (wire_end[x]) in_packet = 1'b0;
    end
  end

  logic moving;
  logic pop;
  assign moving = out_advance & link_up;
  assign pop = moving & take;
  assign dllp_sent = moving ? sent : 2'b00;
  assign pack_underrun = moving & underrun;
  assign pack_boundary = moving & boundary;

  // Queue: shift out the beat sent, append the new one
  queue_entry_t push_entry;
  logic push;

  assign push = tx_beat_valid & dl_active;
  assign push_entry = '{
          data: tx_beat_data,
          first: tx_beat_first,
          first_dw: tx_beat_first_dw,
          last: tx_beat_last,
          last_dw: tx_beat_last_dw,
          bad: tx_beat_bad,
          close: tx_beat_close,
          close_dw: tx_beat_close_dw,
          close_bad: tx_beat_close_bad
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count_q <= '0;
    end else if (!dl_active) begin
      queue_count_q <= '0;
    end else begin
      queue_count_q <= queue_count_q - queue_count_t'(pop) + queue_count_t'(push);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (push && int'(queue_count_q) - int'(pop) == i) begin
        queue_q[i] <= push_entry;
      end else if (pop && i + 1 < QUEUE_DEPTH) begin
        queue_q[i] <= queue_q[i+1];
      end
    end
  end

  // Count how long the first DLLP has waited
  logic [2:0] dllp_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dllp_wait_q <= '0;
    end else if (!dllp_valid[0] || dllp_sent[0]) begin
      dllp_wait_q <= '0;
    end else if (dllp_wait_q != 3'(STARVE_CYCLES)) begin
      dllp_wait_q <= dllp_wait_q + 1'b1;
    end
  end

  assign dllp_starved = (dllp_wait_q == 3'(STARVE_CYCLES));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      link_phy_tx_tlp_start <= '0;
      link_phy_tx_dllp_start <= '0;
      link_phy_tx_end <= '0;
      link_phy_tx_bad_end <= '0;
      tlp_active_q <= 1'b0;
    end else if (!link_up) begin
      out_valid_q <= 1'b0;
      link_phy_tx_tlp_start <= '0;
      link_phy_tx_dllp_start <= '0;
      link_phy_tx_end <= '0;
      link_phy_tx_bad_end <= '0;
      tlp_active_q <= 1'b0;
    end else if (out_advance) begin
      out_valid_q <= take | (|wire_dllp_start);
      link_phy_tx_tlp_start <= wire_tlp_start;
      link_phy_tx_dllp_start <= wire_dllp_start;
      link_phy_tx_end <= wire_end;
      link_phy_tx_bad_end <= wire_bad_end;
      // The rest of a TLP is dropped when the link leaves DL_Active.
      tlp_active_q <= tlp_active_d & dl_active;
    end
  end

  always_ff @(posedge clk) begin
    if (out_advance) begin
      for (int x = 0; x < DW; x++) link_phy_tx_data[32*x+:32] <= keep[x] ? wire_data[x] : '0;
    end
  end

  assign link_phy_tx_valid = out_valid_q & link_up;

endmodule
