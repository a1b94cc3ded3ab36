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
    input logic dl_active,

    // TLP beats, each TLP from DW 0
    input logic tx_beat_valid,
    input logic [DW-1:0][31:0] tx_beat_data,
    input logic tx_beat_first,
    input logic tx_beat_last,
    input logic [DW_INDEX_W-1:0] tx_beat_end,
    input logic tx_beat_bad,
    output logic pack_ready,
    output logic pack_empty,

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
    output logic pack_underrun,
    output logic pack_boundary
);

  typedef struct packed {
    logic [DW-1:0][31:0] data;
    logic first;
    logic last;
    logic [DW_INDEX_W-1:0] end_pos;
    logic bad;
  } queue_entry_t;

  typedef logic [1:0] queue_count_t;

  logic out_valid_q;
  logic out_advance;
  assign out_advance = !out_valid_q | phy_link_tx_ready;

  // Beat queue, head in entry 0. The packer takes up to two beats a cycle, the last of one TLP and
  // the first of the next, so beats that wait behind a PHY stall are packed when it ends.
  queue_entry_t [QUEUE_DEPTH-1:0] queue_q;
  queue_count_t queue_count_q;
  queue_entry_t head;
  queue_entry_t next;
  logic head_valid;
  logic next_valid;

  assign head = queue_q[0];
  assign next = queue_q[1];
  assign head_valid = (queue_count_q != '0);
  assign next_valid = (queue_count_q >= queue_count_t'(2));

  // The transmit pipeline moves on registered room alone, so no PHY handshake reaches it.
  assign pack_ready = (queue_count_q < queue_count_t'(QUEUE_DEPTH));
  assign pack_empty = (queue_count_q == '0);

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
  logic [1:0] pops;
  logic [1:0] sent;
  logic started;
  logic continued;
  logic tlp_active_d;
  logic carry_pending_d;
  logic carry_end_d;
  logic carry_bad_d;
  logic [DW_INDEX_W-1:0] carry_end_pos_d;
  logic [DW_INDEX_W-1:0] offset_d;
  logic [DW-1:0][31:0] carry_d;
  logic underrun;
  logic [DW-1:0][31:0] continue_rotated;
  logic [DW-1:0][31:0] start_rotated;
  queue_entry_t candidate;
  logic [DW_INDEX_W-1:0] start_pos;
  logic [1:0][DW_INDEX_W-1:0] dllp_pos;

  assign continue_rotated = rotate(head.data, offset_q, lane_dw);

  always_comb begin
    logic [POS_W-1:0] free;
    logic [POS_W-1:0] end_pos;
    logic [POS_W-1:0] lanes;
    logic candidate_valid;

    lanes = POS_W'(lane_dw);
    free = '0;
    end_pos = '0;
    start_pos = '0;
    pops = '0;
    sent = '0;
    dllp_pos = '0;
    started = 1'b0;
    continued = 1'b0;
    underrun = 1'b0;
    wire_tlp_start = '0;
    wire_dllp_start = '0;
    wire_end = '0;
    wire_bad_end = '0;
    tlp_active_d = 1'b0;
    carry_pending_d = 1'b0;
    carry_end_d = 1'b0;
    carry_bad_d = 1'b0;
    carry_end_pos_d = carry_end_pos_q;
    offset_d = offset_q;

    // Tail of the TLP left over from the last beat
    if (carry_pending_q && dl_active) begin
      if (carry_end_q) begin
        wire_end[carry_end_pos_q] = 1'b1;
        wire_bad_end[carry_end_pos_q] = carry_bad_q;
        free = POS_W'(carry_end_pos_q) + 1'b1;
      end else begin
        free = POS_W'(offset_q);
      end
    end

    // Next beat of the TLP in flight
    if (tlp_active_q && dl_active) begin
      free = lanes;
      if (!head_valid) begin
        underrun = 1'b1;
      end else begin
        pops = 2'd1;
        continued = 1'b1;
        if (head.last) begin
          end_pos = POS_W'(head.end_pos) + POS_W'(offset_q);
          if (end_pos < lanes) begin
            wire_end[end_pos[DW_INDEX_W-1:0]] = 1'b1;
            wire_bad_end[end_pos[DW_INDEX_W-1:0]] = head.bad;
            free = end_pos + 1'b1;
          end else begin
            carry_pending_d = 1'b1;
            carry_end_d = 1'b1;
            carry_bad_d = head.bad;
            carry_end_pos_d = DW_INDEX_W'(end_pos - lanes);
          end
        end else begin
          tlp_active_d = 1'b1;
          carry_pending_d = (offset_q != '0);
        end
      end
    end

    // DLLPs in the free DWs, two DWs each, never across beats
    for (int d = 0; d < 2; d++) begin
      if (dllp_valid[d] && (d == 0 || sent[0]) && free + 2 <= lanes) begin
        sent[d] = 1'b1;
        dllp_pos[d] = free[DW_INDEX_W-1:0];
        wire_dllp_start[free[DW_INDEX_W-1:0]] = 1'b1;
        free = free + POS_W'(2);
      end
    end

    // The next TLP starts right after them, one start per beat
    candidate = pops[0] ? next : head;
    candidate_valid = pops[0] ? next_valid : head_valid;
    if (candidate_valid && candidate.first && dl_active && free < lanes) begin
      start_pos = DW_INDEX_W'(free);
      started = 1'b1;
      pops = pops + 2'd1;
      offset_d = start_pos;
      wire_tlp_start[start_pos] = 1'b1;
      if (candidate.last) begin
        end_pos = POS_W'(candidate.end_pos) + POS_W'(start_pos);
        if (end_pos < lanes) begin
          wire_end[end_pos[DW_INDEX_W-1:0]] = 1'b1;
          wire_bad_end[end_pos[DW_INDEX_W-1:0]] = candidate.bad;
        end else begin
          carry_pending_d = 1'b1;
          carry_end_d = 1'b1;
          carry_bad_d = candidate.bad;
          carry_end_pos_d = DW_INDEX_W'(end_pos - lanes);
        end
      end else begin
        tlp_active_d = 1'b1;
        carry_pending_d = (start_pos != '0);
      end
    end
  end

  assign start_rotated = rotate(candidate.data, start_pos, lane_dw);

  // Merge the carried tail, the TLP in flight, the DLLPs and the new TLP
  always_comb begin
    wire_data = '0;
    for (int x = 0; x < DW; x++) begin
      if (carry_pending_q && x < int'(offset_q)) wire_data[x] = carry_q[x];
      if (continued && x >= int'(offset_q)) wire_data[x] = continue_rotated[x];
      if (started && x >= int'(start_pos)) wire_data[x] = start_rotated[x];
    end
    for (int d = 0; d < 2; d++) begin
      if (sent[d]) begin
        wire_data[dllp_pos[d]] = dllp_body[d];
        wire_data[dllp_pos[d]+1'b1] = {dllp_crc(dllp_body[d]), 16'd0};
      end
    end
  end

  // Zero every DW outside a packet, as idle DWs must be on transmit
  logic [DW-1:0] keep;
  always_comb begin
    logic in_packet;
    logic dllp_second;
    in_packet   = (carry_pending_q | tlp_active_q) & dl_active;
    dllp_second = 1'b0;
    for (int x = 0; x < DW; x++) begin
      if (wire_tlp_start[x]) in_packet = 1'b1;
      keep[x] = in_packet | wire_dllp_start[x] | dllp_second;
      dllp_second = wire_dllp_start[x];
      if (wire_end[x]) in_packet = 1'b0;
    end
  end

  always_comb begin
    carry_d = carry_q;
    if (started) carry_d = start_rotated;
    else if (continued) carry_d = continue_rotated;
  end

  logic moving;
  logic [1:0] pops_taken;
  assign moving = out_advance & link_up;
  assign pops_taken = moving ? pops : 2'd0;
  assign dllp_sent = moving ? sent : 2'b00;
  assign pack_underrun = moving & underrun;
  assign pack_boundary = moving & started & continued;

  // Queue: shift out what the packer took, append the new beat
  queue_entry_t push_entry;
  queue_entry_t [QUEUE_DEPTH-1:0] queue_d;
  logic [QUEUE_DEPTH-1:0] queue_load;
  queue_count_t queue_count_d;
  logic push;

  assign push = tx_beat_valid & dl_active;

  always_comb begin
    int source;
    int remaining;
    push_entry.data = tx_beat_data;
    push_entry.first = tx_beat_first;
    push_entry.last = tx_beat_last;
    push_entry.end_pos = tx_beat_end;
    push_entry.bad = tx_beat_bad;
    remaining = int'(queue_count_q) - int'(pops_taken);
    queue_count_d = queue_count_t'(remaining + int'(push));
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      source = i + int'(pops_taken);
      queue_d[i] = push_entry;
      queue_load[i] = push && i == remaining;
      if (source < QUEUE_DEPTH && source < int'(queue_count_q)) begin
        queue_d[i] = queue_q[source];
        queue_load[i] = (pops_taken != '0);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count_q <= '0;
    end else if (!dl_active) begin
      queue_count_q <= '0;
    end else begin
      queue_count_q <= queue_count_d;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (queue_load[i]) queue_q[i] <= queue_d[i];
    end
  end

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
