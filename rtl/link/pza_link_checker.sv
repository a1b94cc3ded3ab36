// Link layer checker

module pza_link_checker
  import pza_pkg::*;
#(
    parameter int unsigned DW = 32,
    localparam int unsigned DW_INDEX_W = $clog2(DW)
) (
    input logic clk,
    input logic rst_n,
    input logic link_up_q,
    input logic dl_active,

    // Transmit stream
    input logic link_phy_tx_valid,
    input logic [DW*DW_BITS-1:0] link_phy_tx_data,
    input logic [DW-1:0] link_phy_tx_tlp_start,
    input logic [DW-1:0] link_phy_tx_dllp_start,
    input logic [DW-1:0] link_phy_tx_end,
    input logic [DW-1:0] link_phy_tx_bad_end,
    input logic phy_link_tx_ready,
    input logic pack_underrun,
    input logic pack_boundary,

    // Egress handshake
    input logic egress_link_valid,
    input logic egress_link_start,
    input logic [DW_INDEX_W-1:0] egress_link_start_dw,
    input logic egress_link_end,
    input logic [DW_INDEX_W-1:0] egress_link_end_dw,
    input logic egress_link_close,
    input logic egress_link_close_bad,
    input logic link_egress_ready,

    // Framing state and beats toward the packer
    input logic spill,
    input logic [DW_INDEX_W-1:0] spill_dw,
    input logic tx_beat_valid,
    input logic tx_beat_first,
    input logic [DW_INDEX_W-1:0] tx_beat_first_dw,
    input logic tx_beat_last,
    input logic [DW_INDEX_W-1:0] tx_beat_last_dw,
    input logic tx_beat_close,
    input logic [DW_INDEX_W-1:0] tx_beat_close_dw,

    // Replay buffer and tables
    input logic write_new,
    input logic write_valid,
    input logic read_now,
    input seq_t next_transmit_seq,
    input seq_t acked_seq,
    input logic [REPLAY_ADDR_W:0] rows_free,
    input logic [1:0] replay_state,
    input logic pipeline_empty,

    // Ingress stream
    input logic link_ingress_valid,
    input logic [DW-1:0] link_ingress_dw_valid,
    input logic [DW-1:0] link_ingress_start,
    input logic [DW-1:0] link_ingress_end,
    input logic [DW-1:0] link_ingress_end_good,

    // DLLP choice
    input logic [1:0] dllp_valid,
    input logic [1:0] dllp_sent
);

  seq_t outstanding;
  assign outstanding = next_transmit_seq - acked_seq - 1'b1;

  // Follow the TLP open at the ingress across the beat
  logic ingress_open_q;
  logic ingress_open_d;
  logic [DW-1:0] ingress_start_inside;
  logic [DW-1:0] ingress_end_outside;
  logic [DW-1:0] ingress_data_outside;

  always_comb begin
    logic open;
    open = ingress_open_q;
    for (int i = 0; i < DW; i++) begin
      ingress_start_inside[i] = link_ingress_start[i] & open;
      ingress_end_outside[i] = link_ingress_end[i] & !open;
      ingress_data_outside[i] = link_ingress_dw_valid[i] & !link_ingress_start[i] & !open;
      open = (open | link_ingress_start[i]) & !link_ingress_end[i];
    end
    ingress_open_d = open;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingress_open_q <= 1'b0;
    end else if (!dl_active) begin
      ingress_open_q <= 1'b0;
    end else if (link_ingress_valid) begin
      ingress_open_q <= ingress_open_d;
    end
  end

  // Split the wire ends at the TLP start
  logic [DW-1:0] tx_before_start;
  logic [DW-1:0] tx_ends_before;
  logic [DW-1:0] tx_ends_after;

  assign tx_before_start = link_phy_tx_tlp_start - 1'b1;
  assign tx_ends_before  = link_phy_tx_end & tx_before_start;
  assign tx_ends_after   = link_phy_tx_end & ~tx_before_start;

  // Transmit beat rules
  a_one_tlp_start :
  assert property (@(posedge clk) disable iff (!rst_n) link_phy_tx_valid |-> $countones(
      link_phy_tx_tlp_start
  ) <= 1);

  a_two_dllp_starts :
  assert property (@(posedge clk) disable iff (!rst_n) link_phy_tx_valid |-> $countones(
      link_phy_tx_dllp_start
  ) <= 2);

  // Two ends only around a start, one on each side
  a_tlp_end_before_start :
  assert property (@(posedge clk) disable iff (!rst_n) link_phy_tx_valid |-> $countones(
      tx_ends_before
  ) <= 1);

  a_tlp_end_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) link_phy_tx_valid |-> $countones(
      tx_ends_after
  ) <= 1);

  a_bad_end_with_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      (link_phy_tx_bad_end & ~link_phy_tx_end) == '0);

  a_tx_holds_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      (link_phy_tx_valid && !phy_link_tx_ready && link_up_q) ##1 link_up_q |->
      link_phy_tx_valid && $stable(
      link_phy_tx_data
  ) && $stable(
      link_phy_tx_tlp_start
  ) && $stable(
      link_phy_tx_dllp_start
  ) && $stable(
      link_phy_tx_end
  ));

  a_no_gap_in_tlp :
  assert property (@(posedge clk) disable iff (!rst_n) !pack_underrun);

  a_quiet_while_down :
  assert property (@(posedge clk) disable iff (!rst_n) !link_up_q |-> !link_phy_tx_valid);

  // Egress beats only in DL_Active
  a_egress_ready_active :
  assert property (@(posedge clk) disable iff (!rst_n) link_egress_ready |-> dl_active);

  // A TLP packed behind another starts two free DWs after its end
  logic egress_accept;
  logic egress_packed_behind;

  assign egress_accept = egress_link_valid & link_egress_ready;
  assign egress_packed_behind = egress_link_start
                              & (egress_link_close
                                 | egress_link_end & (egress_link_start_dw > egress_link_end_dw));

  a_egress_packed_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_link_valid && egress_link_start && egress_link_end
      && egress_link_start_dw > egress_link_end_dw
      |-> 7'(egress_link_start_dw) == 7'(egress_link_end_dw) + 7'd3);

  // The close comes with a start three DWs behind it and the end of the new TLP
  a_egress_close_start_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_link_valid && egress_link_close
      |-> egress_link_start && egress_link_end && egress_link_end_dw > egress_link_start_dw
          && egress_link_start_dw >= DW_INDEX_W'(3));

  a_egress_close_bad_with_close :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_link_valid && egress_link_close_bad |-> egress_link_close);

  // Any other start past DW 0 joins the LCRC slot spilled from the beat before
  a_egress_start_behind_spill :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_accept && egress_link_start && egress_link_start_dw != '0 && !egress_packed_behind
      |-> spill && egress_link_start_dw == spill_dw + 1'b1);

  // A close in the framed beat lies just before the start and ahead of the last end
  a_beat_close_before_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_beat_valid && tx_beat_close
      |-> tx_beat_first && tx_beat_last && tx_beat_close_dw + 1'b1 == tx_beat_first_dw
          && tx_beat_last_dw > tx_beat_first_dw);

  a_active_needs_link :
  assert property (@(posedge clk) disable iff (!rst_n) dl_active |-> link_up_q);

  // One-port replay RAM: a replay never meets a write of a new TLP
  a_replay_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(write_new && read_now));

  a_replay_port_registered :
  assert property (@(posedge clk) disable iff (!rst_n) !(write_valid && read_now));

  a_replay_read_drained :
  assert property (@(posedge clk) disable iff (!rst_n) read_now |-> pipeline_empty);

  a_replay_state_known :
  assert property (@(posedge clk) disable iff (!rst_n) replay_state != 2'd3);

  // Purge table and window bounds
  a_outstanding_in_table :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= seq_t'(REPLAY_ROWS));

  a_rows_in_bounds :
  assert property (@(posedge clk) disable iff (!rst_n) rows_free <= (REPLAY_ADDR_W + 1)'(REPLAY_ROWS));

  a_rows_back_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      (outstanding == '0 && pipeline_empty && replay_state == 2'd0) [* 2]
      |-> rows_free == (REPLAY_ADDR_W + 1)'(REPLAY_ROWS));

  // Ingress markers
  a_ingress_end_no_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_ingress_valid |-> (link_ingress_end & link_ingress_dw_valid) == '0);

  a_ingress_start_on_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_ingress_valid |-> (link_ingress_start & ~link_ingress_dw_valid) == '0);

  // Every TLP the ingress sees starts once and ends once, also when a start cuts it
  a_ingress_start_outside :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_ingress_valid && dl_active |-> ingress_start_inside == '0);

  a_ingress_end_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_ingress_valid && dl_active |-> ingress_end_outside == '0);

  a_ingress_data_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_ingress_valid && dl_active |-> ingress_data_outside == '0);

  a_ingress_good_with_end :
  assert property (@(posedge clk) disable iff (!rst_n) (link_ingress_end_good & ~link_ingress_end) == '0);

  // The last beat of a TLP cut by a link drop still leaves stage 4 and is dropped by the ingress
  a_ingress_in_dl_active :
  assert property (@(posedge clk) disable iff (!rst_n) link_ingress_valid && link_up_q |-> dl_active);

  a_ingress_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !link_ingress_valid |-> link_ingress_dw_valid == '0 && link_ingress_end == '0);

  // DLLPs are sent in priority order
  a_dllp_sent_offered :
  assert property (@(posedge clk) disable iff (!rst_n) (dllp_sent & ~dllp_valid) == '0);

  a_dllp_sent_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) dllp_sent[1] |-> dllp_sent[0]);

  // Covers
  c_replay :
  cover property (@(posedge clk) disable iff (!rst_n) read_now);
  c_pack_boundary :
  cover property (@(posedge clk) disable iff (!rst_n) pack_boundary);
  c_two_dllps :
  cover property (@(posedge clk) disable iff (!rst_n) dllp_sent == 2'b11);
  c_egress_accept :
  cover property (@(posedge clk) disable iff (!rst_n) egress_link_valid && link_egress_ready);
  c_egress_close :
  cover property (@(posedge clk) disable iff (!rst_n) egress_accept && egress_link_close);
  c_beat_two_ends :
  cover property (@(posedge clk) disable iff (!rst_n) tx_beat_valid && tx_beat_close);

endmodule

bind pza_link pza_link_checker #(
    .DW(DW)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .link_up_q(link_up_copy_q[COPY_FC]),
    .dl_active(dl_active),
    .link_phy_tx_valid(link_phy_tx_valid),
    .link_phy_tx_data(link_phy_tx_data),
    .link_phy_tx_tlp_start(link_phy_tx_tlp_start),
    .link_phy_tx_dllp_start(link_phy_tx_dllp_start),
    .link_phy_tx_end(link_phy_tx_end),
    .link_phy_tx_bad_end(link_phy_tx_bad_end),
    .phy_link_tx_ready(phy_link_tx_ready),
    .pack_underrun(pack_underrun),
    .pack_boundary(pack_boundary),
    .egress_link_valid(egress_link_valid),
    .egress_link_start(egress_link_start),
    .egress_link_start_dw(egress_link_start_dw),
    .egress_link_end(egress_link_end),
    .egress_link_end_dw(egress_link_end_dw),
    .egress_link_close(egress_link_close),
    .egress_link_close_bad(egress_link_close_bad),
    .link_egress_ready(link_egress_ready),
    .spill(u_tx.spill_q),
    .spill_dw(u_tx.spill_dw),
    .tx_beat_valid(tx_beat_valid),
    .tx_beat_first(tx_beat_first),
    .tx_beat_first_dw(tx_beat_first_dw),
    .tx_beat_last(tx_beat_last),
    .tx_beat_last_dw(tx_beat_last_dw),
    .tx_beat_close(tx_beat_close),
    .tx_beat_close_dw(tx_beat_close_dw),
    .write_new(u_tx.write_new),
    .write_valid(u_tx.write_valid_q),
    .read_now(u_tx.read_now),
    .next_transmit_seq(u_tx.next_transmit_seq_q),
    .acked_seq(u_tx.acked_seq_q),
    .rows_free(u_tx.rows_free_q),
    .replay_state(u_tx.replay_state_q),
    .pipeline_empty(u_tx.pipeline_empty),
    .link_ingress_valid(link_ingress_valid),
    .link_ingress_dw_valid(link_ingress_dw_valid),
    .link_ingress_start(link_ingress_start),
    .link_ingress_end(link_ingress_end),
    .link_ingress_end_good(link_ingress_end_good),
    .dllp_valid(dllp_valid),
    .dllp_sent(dllp_sent)
);
