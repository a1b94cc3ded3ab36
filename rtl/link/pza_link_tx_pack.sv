// Link transmit packer

module pza_link_tx_pack
  import pza_pkg::*;
  import pza_link_crc_pkg::*;
#(
    parameter int unsigned DW = 32,
    localparam int unsigned BITS = DW * DW_BITS,
    localparam int unsigned DW_INDEX_W = $clog2(DW),
    localparam int unsigned POS_W = 7
) (
    input logic clk,
    input logic rst_n,
    input logic [5:0] lane_dw,
    input logic link_up,
    input logic dl_active,

    // TLP beats, each TLP from DW 0
    input logic tx_beat_valid,
    input logic [DW-1:0][31:0] tx_beat_data,
    input logic tx_beat_first,
    input logic tx_beat_last,
    input logic [DW_INDEX_W-1:0] tx_beat_end,
    input logic tx_beat_bad,
    output logic pack_take,

    // DLLPs in priority order
    input logic [1:0] dllp_valid,
    input logic [1:0][31:0] dllp_body,
    output logic [1:0] dllp_sent,

    // PHY transmit stream
    output logic link_phy_tx_valid,
    output logic [BITS-1:0] link_phy_tx_data,
    output logic [DW-1:0] link_phy_tx_tlp_start,
    output logic [DW-1:0] link_phy_tx_dllp_start,
    output logic [DW-1:0] link_phy_tx_end,
    output logic [DW-1:0] link_phy_tx_bad_end,
    input logic phy_link_tx_ready,
    output logic pack_underrun
);

  logic out_valid_q;
  logic out_advance;
  assign out_advance = !out_valid_q | phy_link_tx_ready;

  // TLP state carried between beats
  logic tlp_active_q;
  logic carry_pending_q;
  logic carry_end_q;
  logic carry_bad_q;
  logic [DW_INDEX_W-1:0] carry_end_pos_q;
  logic [DW_INDEX_W-1:0] offset_q;
  logic [DW-1:0][31:0] carry_q;

  // Beat rotated left by an offset within the active lanes
  function automatic logic [DW-1:0][31:0] rotate(logic [DW-1:0][31:0] beat,
                                                 logic [DW_INDEX_W-1:0] offset, logic [5:0] lanes);
    logic [DW-1:0][31:0] result;
    int source;
    for (int x = 0; x < DW; x++) begin
      source = x - int'(offset);
      if (source < 0) source = source + int'(lanes);
      result[x] = (x < int'(lanes) && source >= 0 && source < DW) ? beat[source] : 32'd0;
    end
    return result;
  endfunction

  logic [DW-1:0][31:0] wire_data;
  logic [DW-1:0] wire_tlp_start;
  logic [DW-1:0] wire_dllp_start;
  logic [DW-1:0] wire_end;
  logic [DW-1:0] wire_bad_end;
  logic take;
  logic [1:0] sent;
  logic tlp_active_d;
  logic carry_pending_d;
  logic carry_end_d;
  logic carry_bad_d;
  logic [DW_INDEX_W-1:0] carry_end_pos_d;
  logic [DW_INDEX_W-1:0] offset_d;
  logic [DW-1:0][31:0] carry_d;
  logic underrun;

  always_comb begin
    logic [POS_W-1:0] free;
    logic [POS_W-1:0] end_pos;
    logic [POS_W-1:0] lanes;
    logic [DW-1:0][31:0] rotated;
    logic [DW_INDEX_W-1:0] offset;

    lanes = POS_W'(lane_dw);
    end_pos = '0;
    offset = '0;
    wire_data = '0;
    wire_tlp_start = '0;
    wire_dllp_start = '0;
    wire_end = '0;
    wire_bad_end = '0;
    take = 1'b0;
    sent = '0;
    underrun = 1'b0;
    tlp_active_d = 1'b0;
    carry_pending_d = 1'b0;
    carry_end_d = 1'b0;
    carry_bad_d = 1'b0;
    carry_end_pos_d = carry_end_pos_q;
    offset_d = offset_q;
    carry_d = carry_q;
    free = '0;

    // Tail of the TLP left over from the last beat
    if (carry_pending_q && dl_active) begin
      for (int x = 0; x < DW; x++) begin
        if (x < int'(offset_q)) wire_data[x] = carry_q[x];
      end
      if (carry_end_q) begin
        wire_end[carry_end_pos_q] = 1'b1;
        wire_bad_end[carry_end_pos_q] = carry_bad_q;
        free = POS_W'(carry_end_pos_q) + 1'b1;
      end else begin
        free = POS_W'(offset_q);
      end
    end

    // Next beat of the TLP in flight
    rotated = rotate(tx_beat_data, tlp_active_q ? offset_q : DW_INDEX_W'(free), lane_dw);
    if (tlp_active_q && dl_active) begin
      if (!tx_beat_valid) begin
        underrun = 1'b1;
        free = lanes;
      end else begin
        take = 1'b1;
        for (int x = 0; x < DW; x++) begin
          if (x >= int'(offset_q)) wire_data[x] = rotated[x];
        end
        carry_d = rotated;
        if (tx_beat_last) begin
          end_pos = POS_W'(tx_beat_end) + POS_W'(offset_q);
          if (end_pos < lanes) begin
            wire_end[end_pos[DW_INDEX_W-1:0]] = 1'b1;
            wire_bad_end[end_pos[DW_INDEX_W-1:0]] = tx_beat_bad;
            free = end_pos + 1'b1;
          end else begin
            carry_pending_d = 1'b1;
            carry_end_d = 1'b1;
            carry_bad_d = tx_beat_bad;
            carry_end_pos_d = DW_INDEX_W'(end_pos - lanes);
            free = lanes;
          end
        end else begin
          tlp_active_d = 1'b1;
          carry_pending_d = (offset_q != '0);
          free = lanes;
        end
      end
    end

    // DLLPs in the free DWs, two DWs each, never across beats
    for (int d = 0; d < 2; d++) begin
      if (dllp_valid[d] && (d == 0 || sent[0]) && free + 2 <= lanes) begin
        sent[d] = 1'b1;
        wire_dllp_start[free[DW_INDEX_W-1:0]] = 1'b1;
        wire_data[free[DW_INDEX_W-1:0]] = dllp_body[d];
        wire_data[free[DW_INDEX_W-1:0]+1'b1] = {dllp_crc(dllp_body[d]), 16'd0};
        free = free + POS_W'(2);
      end
    end

    // A new TLP starts after them, one start per beat
    if (!tlp_active_q && !take && tx_beat_valid && tx_beat_first && dl_active && free < lanes) begin
      offset = DW_INDEX_W'(free);
      rotated = rotate(tx_beat_data, offset, lane_dw);
      take = 1'b1;
      offset_d = offset;
      carry_d = rotated;
      wire_tlp_start[offset] = 1'b1;
      for (int x = 0; x < DW; x++) begin
        if (x >= int'(offset)) wire_data[x] = rotated[x];
      end
      if (tx_beat_last) begin
        end_pos = POS_W'(tx_beat_end) + POS_W'(offset);
        if (end_pos < lanes) begin
          wire_end[end_pos[DW_INDEX_W-1:0]] = 1'b1;
          wire_bad_end[end_pos[DW_INDEX_W-1:0]] = tx_beat_bad;
        end else begin
          carry_pending_d = 1'b1;
          carry_end_d = 1'b1;
          carry_bad_d = tx_beat_bad;
          carry_end_pos_d = DW_INDEX_W'(end_pos - lanes);
        end
      end else begin
        tlp_active_d = 1'b1;
        carry_pending_d = (offset != '0);
      end
    end
  end

  // Zero every DW outside a packet, as idle DWs must be on transmit
  logic [DW-1:0] keep;
  always_comb begin
    logic in_packet;
    logic dllp_second;
    in_packet = (carry_pending_q | tlp_active_q) & dl_active;
    dllp_second = 1'b0;
    for (int x = 0; x < DW; x++) begin
      if (wire_tlp_start[x]) in_packet = 1'b1;
      keep[x] = in_packet | wire_dllp_start[x] | dllp_second;
      dllp_second = wire_dllp_start[x];
      if (wire_end[x]) in_packet = 1'b0;
    end
  end

  assign pack_take = out_advance & take & link_up;
  assign dllp_sent = (out_advance & link_up) ? sent : 2'b00;
  assign pack_underrun = out_advance & underrun & link_up;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      link_phy_tx_tlp_start <= '0;
      link_phy_tx_dllp_start <= '0;
      link_phy_tx_end <= '0;
      link_phy_tx_bad_end <= '0;
      tlp_active_q <= 1'b0;
      carry_pending_q <= 1'b0;
      carry_end_q <= 1'b0;
      carry_bad_q <= 1'b0;
      carry_end_pos_q <= '0;
      offset_q <= '0;
    end else if (!link_up) begin
      out_valid_q <= 1'b0;
      link_phy_tx_tlp_start <= '0;
      link_phy_tx_dllp_start <= '0;
      link_phy_tx_end <= '0;
      link_phy_tx_bad_end <= '0;
      tlp_active_q <= 1'b0;
      carry_pending_q <= 1'b0;
      carry_end_q <= 1'b0;
      offset_q <= '0;
    end else if (out_advance) begin
      out_valid_q <= (|wire_tlp_start) | (|wire_dllp_start) | carry_pending_q | tlp_active_q;
      link_phy_tx_tlp_start <= wire_tlp_start;
      link_phy_tx_dllp_start <= wire_dllp_start;
      link_phy_tx_end <= wire_end;
      link_phy_tx_bad_end <= wire_bad_end;
      // The rest of a TLP is dropped when the link leaves DL_Active.
      tlp_active_q <= tlp_active_d & dl_active;
      carry_pending_q <= carry_pending_d & dl_active;
      carry_end_q <= carry_end_d;
      carry_bad_q <= carry_bad_d;
      carry_end_pos_q <= carry_end_pos_d;
      offset_q <= offset_d;
    end
  end

  always_ff @(posedge clk) begin
    if (out_advance) begin
      for (int x = 0; x < DW; x++) link_phy_tx_data[32*x+:32] <= keep[x] ? wire_data[x] : '0;
      carry_q <= carry_d;
    end
  end

  assign link_phy_tx_valid = out_valid_q & link_up;

endmodule
