// Link layer testbench

module pza_link_tb
  import pza_pkg::*;
  import pza_link_tb_pkg::*;
#(
    parameter int unsigned SLOT = 1
);

  localparam int unsigned DW = slot_dw(SLOT);
  localparam int unsigned QUADS = slot_quads(SLOT);
  localparam int unsigned BITS = DW * DW_BITS;
  localparam int unsigned DW_INDEX_W = $clog2(DW);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  // Test knobs
  string test_name;
  lane_mode_e lane_mode;
  int lanes;
  longint cycle;
  longint max_cycles = 200000;
  int errors;

  // DUT signals
  logic phy_link_rx_valid;
  logic [BITS-1:0] phy_link_rx_data;
  logic [DW-1:0] phy_link_rx_tlp_start;
  logic [DW-1:0] phy_link_rx_dllp_start;
  logic [DW-1:0] phy_link_rx_end;
  logic [DW-1:0] phy_link_rx_bad_end;
  logic link_phy_tx_valid;
  logic [BITS-1:0] link_phy_tx_data;
  logic [DW-1:0] link_phy_tx_tlp_start;
  logic [DW-1:0] link_phy_tx_dllp_start;
  logic [DW-1:0] link_phy_tx_end;
  logic [DW-1:0] link_phy_tx_bad_end;
  logic phy_link_tx_ready;
  logic phy_link_up;
  link_width_t phy_link_width;
  link_rate_t phy_link_rate;
  logic [2:0] cfg_link_max_payload_size;
  logic link_phy_retrain_req;
  replay_mem_req_t [QUADS-1:0] link_replay_mem_req;
  logic [QUADS-1:0][REPLAY_ROW_BITS-1:0] replay_link_mem_rdata;
  logic link_ingress_valid;
  logic [BITS-1:0] link_ingress_data;
  logic [DW-1:0] link_ingress_dw_valid;
  logic [DW-1:0] link_ingress_start;
  logic [DW-1:0] link_ingress_end;
  logic [DW-1:0] link_ingress_end_good;
  fc_credit_set_t ingress_link_fc_init;
  fc_credit_set_t ingress_link_fc_allocated;
  logic link_ingress_fc_scaled;
  fc_credit_set_t link_egress_fc_limit;
  logic link_egress_fc_valid;
  fc_credit_set_t egress_link_fc_room;
  logic egress_link_pending;
  logic egress_link_valid;
  logic [BITS-1:0] egress_link_data;
  logic egress_link_start;
  logic [DW_INDEX_W-1:0] egress_link_start_dw;
  logic egress_link_end;
  logic [DW_INDEX_W-1:0] egress_link_end_dw;
  logic egress_link_bad_end;
  logic egress_link_close;
  logic egress_link_close_bad;
  logic link_egress_ready;
  logic link_egress_pack;
  logic cfg_link_d3hot;
  dl_state_e link_dl_state;
  logic link_l1_active;
  error_event_t link_error;
  link_error_count_t link_error_count;

  pza_link #(
      .SLOT(SLOT)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .strap_lane_mode(lane_mode),
      .phy_link_rx_valid(phy_link_rx_valid),
      .phy_link_rx_data(phy_link_rx_data),
      .phy_link_rx_tlp_start(phy_link_rx_tlp_start),
      .phy_link_rx_dllp_start(phy_link_rx_dllp_start),
      .phy_link_rx_end(phy_link_rx_end),
      .phy_link_rx_bad_end(phy_link_rx_bad_end),
      .link_phy_tx_valid(link_phy_tx_valid),
      .link_phy_tx_data(link_phy_tx_data),
      .link_phy_tx_tlp_start(link_phy_tx_tlp_start),
      .link_phy_tx_dllp_start(link_phy_tx_dllp_start),
      .link_phy_tx_end(link_phy_tx_end),
      .link_phy_tx_bad_end(link_phy_tx_bad_end),
      .phy_link_tx_ready(phy_link_tx_ready),
      .phy_link_up(phy_link_up),
      .phy_link_width(phy_link_width),
      .phy_link_rate(phy_link_rate),
      .cfg_link_max_payload_size(cfg_link_max_payload_size),
      .link_phy_retrain_req(link_phy_retrain_req),
      .link_replay_mem_req(link_replay_mem_req),
      .replay_link_mem_rdata(replay_link_mem_rdata),
      .link_ingress_valid(link_ingress_valid),
      .link_ingress_data(link_ingress_data),
      .link_ingress_dw_valid(link_ingress_dw_valid),
      .link_ingress_start(link_ingress_start),
      .link_ingress_end(link_ingress_end),
      .link_ingress_end_good(link_ingress_end_good),
      .ingress_link_fc_init(ingress_link_fc_init),
      .ingress_link_fc_allocated(ingress_link_fc_allocated),
      .link_ingress_fc_scaled(link_ingress_fc_scaled),
      .link_egress_fc_limit(link_egress_fc_limit),
      .link_egress_fc_valid(link_egress_fc_valid),
      .egress_link_fc_room(egress_link_fc_room),
      .egress_link_valid(egress_link_valid),
      .egress_link_data(egress_link_data),
      .egress_link_start(egress_link_start),
      .egress_link_start_dw(egress_link_start_dw),
      .egress_link_end(egress_link_end),
      .egress_link_end_dw(egress_link_end_dw),
      .egress_link_bad_end(egress_link_bad_end),
      .egress_link_close(egress_link_close),
      .egress_link_close_bad(egress_link_close_bad),
      .link_egress_ready(link_egress_ready),
      .link_egress_pack(link_egress_pack),
      .egress_link_pending(egress_link_pending),
      .cfg_link_d3hot(cfg_link_d3hot),
      .link_dl_state(link_dl_state),
      .link_l1_active(link_l1_active),
      .link_error(link_error),
      .link_error_count(link_error_count)
  );

  // Receive alignment toward the ingress, as in the switch
  localparam int unsigned LANE_DW_W = $clog2(DW + 1);
  logic align_ingress_valid;
  logic [BITS-1:0] align_ingress_data;
  logic [DW-1:0] align_ingress_dw_valid;
  logic [DW-1:0] align_ingress_start;
  logic [DW-1:0] align_ingress_end;
  logic [DW-1:0] align_ingress_end_good;

  pza_rx_align #(
      .DW(DW)
  ) u_rx_align (
      .clk(clk),
      .rst_n(rst_n),
      .strap_lane_dw(LANE_DW_W'(port_quads(lane_mode, port_t'(SLOT)) * QUAD_DW)),
      .link_align_flush(link_dl_state != DL_ACTIVE),
      .link_align_valid(link_ingress_valid),
      .link_align_data(link_ingress_data),
      .link_align_dw_valid(link_ingress_dw_valid),
      .link_align_start(link_ingress_start),
      .link_align_end(link_ingress_end),
      .link_align_end_good(link_ingress_end_good),
      .align_ingress_valid(align_ingress_valid),
      .align_ingress_data(align_ingress_data),
      .align_ingress_dw_valid(align_ingress_dw_valid),
      .align_ingress_start(align_ingress_start),
      .align_ingress_end(align_ingress_end),
      .align_ingress_end_good(align_ingress_end_good)
  );

  // Replay buffer banks
  for (genvar q = 0; q < QUADS; q++) begin : g_replay
    pza_ram_1p #(
        .WIDTH(REPLAY_ROW_BITS),
        .DEPTH(REPLAY_ROWS)
    ) u_ram (
        .clk(clk),
        .read_enable(link_replay_mem_req[q].enable & !link_replay_mem_req[q].write),
        .write_enable(link_replay_mem_req[q].enable & link_replay_mem_req[q].write),
        .address(link_replay_mem_req[q].addr),
        .write_data(link_replay_mem_req[q].data),
        .read_data(replay_link_mem_rdata[q])
    );
  end

  // Models
  pza_link_partner partner;
  pza_vectors vectors;
  pza_tlp templates[$];

  // Egress side: TLPs the switch sends, and the ones it nullifies
  pza_tlp egress_queue[$];
  bit egress_nullify[$];
  pza_tlp egress_sent[$];
  int egress_nullified;
  dw_q_t egress_current;
  int egress_offset;
  int egress_room;
  bit egress_open;
  bit egress_busy;
  bit egress_bad;
  longint egress_used_hdr[3];
  longint egress_used_data[3];
  bit ignore_egress_credits;
  int nullify_percent;

  // Closed beats: a packed TLP that also ends in its beat, behind a close marker or at DW 1 or 2
  bit egress_close_forms;
  int egress_close_beats;
  int egress_close_bad_beats;
  int egress_late_short_beats;
  int egress_pack_cycles;
  int egress_active_cycles;
  bit egress_same_beat_pack;
  int egress_pack_lost_held;

  // Every TLP handed to the link layer, in order, for the wire model
  typedef struct {
    pza_tlp tlp;
    bit bad;
    bit closed;
  } handed_t;
  handed_t egress_handed[$];

  // Ingress side: TLPs the switch delivers, at the link layer and after alignment
  dw_q_t ingress_current;
  bit ingress_open;
  int delivered;
  int bad_ends;
  dw_q_t aligned_current;
  bit aligned_open;
  int aligned_delivered;
  int aligned_bad_ends;
  int lost_to_link_down;
  bit link_lost_pending;
  int release_delay = 8;
  bit hold_credits;
  typedef struct {
    longint due;
    int fc_class;
    int data;
  } credit_release_t;
  credit_release_t releases[$];

  // PHY model
  bit phy_l1;
  longint phy_l1_since;
  int phy_l1_min_cycles = 100;
  bit phy_l1_retrain;
  bit link_hold_down;
  longint link_down_since;
  int relink_delay = 40;
  int tx_stall_percent = 5;
  int trained_lanes;
  int trained_rate = 5;
  int rate_credit;
  bit rate_slot;
  int corrupt_tx_seq = -1;
  int corrupt_tx_every = 0;
  int corrupted_tx;
  int expected_partner_errors;
  bit tx_in_tlp;
  bit tx_corrupt_this;

  // Event counters
  int replay_timeouts;
  int replay_rollovers;
  int retrain_requests;
  int bad_tlps;
  int bad_dllps;
  int dl_protocol_errors;
  int receiver_errors;
  int fc_protocol_errors;
  int max_ingress_starts;
  int max_rx_tlp_starts;
  int max_rx_dllp_starts;

  function automatic void fail(string text);
    errors++;
    if (errors <= 30) $display("[%0d] ERROR %s", cycle, text);
  endfunction

  function automatic void note(string text);
    $display("[%0d] %s", cycle, text);
  endfunction

  // Lanes times this give a link's share of beat slots
  function automatic int rate_weight(int rate);
    case (rate)
      1: return 5;
      2: return 10;
      3: return 16;
      4: return 32;
      default: return 64;
    endcase
  endfunction

  // Random TLPs from the vector templates
  function automatic pza_tlp random_tlp(int max_dw = 64, bit short_tlp = 0);
    pza_tlp tlp;
    int pick;
    bit [31:0] data[$];
    int dws;
    if (short_tlp)
      return pza_tlp::mem_read(
          64'h1000 + 64'($urandom_range(255)) * 64, 1 + $urandom_range(15), 16'h0100, 10'($urandom)
      );
    pick = $urandom_range(3);
    dws  = 1 + $urandom_range(max_dw - 1);
    for (int i = 0; i < dws; i++) data.push_back($urandom);
    case (pick)
      0: tlp = pza_tlp::mem_write(64'h8000_0000 + 64'($urandom_range(1023)) * 4, data, 16'h0200);
      1: tlp = pza_tlp::mem_write(64'h1_0000_0000 + 64'($urandom_range(1023)) * 4, data, 16'h0201);
      2:
      tlp =
          pza_tlp::mem_read(64'h4000 + 64'($urandom_range(1023)) * 4, dws, 16'h0202, 10'($urandom));
      default: begin
        if (templates.size() > 0) tlp = templates[$urandom_range(templates.size()-1)].copy();
        else tlp = pza_tlp::mem_read(64'h4000, dws, 16'h0202, 10'($urandom));
      end
    endcase
    return tlp;
  endfunction

  // Credit check of the egress, modulo the counter widths
  function automatic bit egress_fits(pza_tlp tlp);
    int c = int'(tlp.fc_class());
    longint hdr_room;
    longint data_room;
    if (ignore_egress_credits) return 1;
    if (!link_egress_fc_valid) return 0;
    hdr_room  = (longint'(link_egress_fc_limit[c].hdr) - egress_used_hdr[c]) & 12'hFFF;
    data_room = (longint'(link_egress_fc_limit[c].data) - egress_used_data[c]) & 16'hFFFF;
    if (!link_egress_fc_limit[c].hdr_infinite && (hdr_room == 0 || hdr_room >= 2048)) return 0;
    if (!link_egress_fc_limit[c].data_infinite && tlp.data_credits() > 0
        && (data_room < tlp.data_credits() || data_room >= 32768))
      return 0;
    return 1;
  endfunction

  // Take the next queued TLP as the one being presented
  function automatic void egress_take_next();
    pza_tlp tlp = egress_queue.pop_front();
    int c = int'(tlp.fc_class());
    egress_bad = egress_nullify.pop_front();
    egress_current = tlp.pack();
    egress_offset = 0;
    egress_open = 1;
    egress_handed.push_back('{tlp: tlp, bad: egress_bad, closed: 0});
    if (egress_bad) begin
      egress_nullified++;
    end else begin
      egress_sent.push_back(tlp);
      egress_used_hdr[c] += 1;
      egress_used_data[c] += tlp.data_credits();
    end
  endfunction

  // Without the closed forms, a packed TLP may start at DW 'at' only if it runs past that beat.
  // With them, a start in the ending beat follows link_egress_pack as the beat is presented,
  // and a start at DW 1 or 2 follows its value as the ending beat was taken.
  function automatic bit egress_can_pack(int at, bit same_beat);
    bit offered = egress_pack_offered;
    if (egress_close_forms && same_beat) offered = link_egress_pack === 1'b1;
    if (!offered || egress_queue.size() == 0 || !egress_fits(egress_queue[0])) return 0;
    return egress_close_forms || at + egress_queue[0].pack().size() > lanes;
  endfunction

  // Present the next egress beat. A TLP starts at DW 0, or packed two free DWs after the one
  // before it while the link layer offers packing, and a beat has one start. With the closed
  // forms the packed TLP may end in the same beat, and where the one before it also ended there
  // the close marker carries that first end. A TLP packed into the next beat is chosen when the
  // ending beat is taken.
  function automatic void drive_egress(bit accepted);
    bit [31:0] data[DW];
    bit start;
    bit stop;
    bit stop_bad;
    bit close;
    bit close_bad;
    bit late;
    bit same_beat;
    int start_dw;
    int end_dw;
    int x;
    if (link_dl_state != DL_ACTIVE) begin
      egress_open = 0;
      egress_busy = 0;
      egress_room = 0;
      egress_link_valid <= 1'b0;
      return;
    end
    egress_active_cycles++;
    egress_pack_cycles += int'(egress_pack_offered);
    if (egress_link_valid && !accepted) begin
      egress_pack_lost_held += int'(egress_same_beat_pack && link_egress_pack !== 1'b1);
      return;
    end
    foreach (data[i]) data[i] = 0;
    start = 0;
    stop = 0;
    stop_bad = 0;
    close = 0;
    close_bad = 0;
    late = 0;
    same_beat = 0;
    start_dw = 0;
    end_dw = 0;
    x = 0;

    // Free DWs owed from a TLP that ended late in the beat just taken
    if (accepted && !egress_open && egress_room > 0 && egress_can_pack(egress_room, 0)) begin
      x = egress_room;
      late = 1;
      egress_take_next();
    end
    egress_room = 0;
    if (!egress_open && egress_queue.size() > 0 && egress_fits(egress_queue[0])) egress_take_next();

    while (egress_open && x < lanes) begin
      if (egress_offset == 0) begin
        start = 1;
        start_dw = x;
      end
      data[x] = egress_current[egress_offset];
      egress_offset++;
      x++;
      if (egress_offset == egress_current.size()) begin
        if (stop) begin
          close = 1;
          close_bad = stop_bad;
          egress_handed[$].closed = 1;
          egress_handed[$-1].closed = 1;
        end
        stop = 1;
        stop_bad = egress_bad;
        end_dw = x - 1;
        egress_open = 0;
        if (end_dw + 3 >= lanes) begin
          egress_room = end_dw + 3 - lanes;
        end else if (!start && egress_can_pack(end_dw + 3, 1)) begin
          x = end_dw + 3;
          same_beat = 1;
          egress_take_next();
        end else begin
          break;
        end
      end
    end

    // Count the closed forms
    if (close) egress_close_beats++;
    if (close_bad) egress_close_bad_beats++;
    if (late && stop) begin
      egress_late_short_beats++;
      egress_handed[$].closed = 1;
    end

    if (trace && (start || stop))
      $display(
          "[%0d] trace: egress beat start %0d at %0d, end %0d at %0d bad %0d, close %0d bad %0d",
          cycle,
          start,
          start_dw,
          stop,
          end_dw,
          stop_bad,
          close,
          close_bad
      );

    egress_same_beat_pack = same_beat;
    egress_busy = egress_open || start || stop || x > 0;
    egress_link_valid <= egress_busy;
    egress_link_start <= start;
    egress_link_start_dw <= DW_INDEX_W'(start_dw);
    egress_link_end <= stop;
    egress_link_end_dw <= DW_INDEX_W'(end_dw);
    egress_link_bad_end <= stop_bad;
    egress_link_close <= close;
    egress_link_close_bad <= close_bad;
    for (int i = 0; i < DW; i++) egress_link_data[32*i+:32] <= data[i];
  endfunction

  // Collect delivered TLPs and match them against the partner's first transmissions
  function automatic void watch_ingress();
    int starts = 0;
    if (link_ingress_valid !== 1'b1) return;
    if (trace)
      $display(
          "[%0d] trace: ingress dw_valid %08x start %08x end %08x good %08x",
          cycle,
          link_ingress_dw_valid,
          link_ingress_start,
          link_ingress_end,
          link_ingress_end_good
      );
    for (int i = 0; i < lanes; i++) begin
      if (link_ingress_start[i]) begin
        starts++;
        if (ingress_open) fail("ingress start inside a TLP");
        ingress_current.delete();
        ingress_open = 1;
      end
      if (link_ingress_dw_valid[i]) begin
        if (!ingress_open) fail($sformatf("ingress DW %0d outside a TLP", i));
        ingress_current.push_back(link_ingress_data[32*i+:32]);
      end
      if (link_ingress_end[i]) begin
        if (!ingress_open) fail($sformatf("ingress end outside a TLP at DW %0d", i));
        if (link_ingress_dw_valid[i]) fail("ingress end on a valid DW");
        if (link_ingress_end_good[i]) check_delivered();
        else bad_ends++;
        ingress_open = 0;
      end else if (link_ingress_end_good[i]) fail("end_good without end");
    end
    if (starts > max_ingress_starts) max_ingress_starts = starts;
  endfunction

  // Follow the aligned stream, where each TLP ends on its last DW
  function automatic void watch_aligned();
    if (align_ingress_valid !== 1'b1) return;
    for (int i = 0; i < lanes; i++) begin
      if (align_ingress_start[i]) begin
        if (aligned_open) fail("aligned start inside a TLP");
        aligned_current.delete();
        aligned_open = 1;
      end
      if (align_ingress_dw_valid[i]) begin
        if (!aligned_open) fail($sformatf("aligned DW %0d outside a TLP", i));
        aligned_current.push_back(align_ingress_data[32*i+:32]);
      end
      if (align_ingress_end[i]) begin
        if (!aligned_open) fail($sformatf("aligned end outside a TLP at DW %0d", i));
        if (!align_ingress_dw_valid[i]) fail("aligned end on a DW without data");
        if (align_ingress_end_good[i]) check_aligned();
        else aligned_bad_ends++;
        aligned_open = 0;
      end else if (align_ingress_end_good[i]) fail("aligned end_good without end");
    end
  endfunction

  function automatic void check_aligned();
    if (aligned_delivered >= partner.sent_log.size()) begin
      fail("aligned TLP that the partner never sent");
      return;
    end
    if (partner.sent_log[aligned_delivered].pack() != aligned_current)
      fail($sformatf(
           "aligned TLP %0d differs: got %0d DWs, expected %s",
           aligned_delivered,
           aligned_current.size(),
           partner.sent_log[aligned_delivered].describe()
           ));
    aligned_delivered++;
  endfunction

  function automatic void check_delivered();
    pza_tlp expected;
    dw_q_t  expected_dws;
    if (delivered >= partner.sent_log.size()) begin
      fail($sformatf("TLP delivered that the partner never sent (%0d DWs)", ingress_current.size()
           ));
      return;
    end
    expected = partner.sent_log[delivered];
    expected_dws = expected.pack();
    if (expected_dws != ingress_current) begin
      fail($sformatf(
           "delivered TLP %0d differs: got %0d DWs, expected %s",
           delivered,
           ingress_current.size(),
           expected.describe()
           ));
    end
    delivered++;
    if (!hold_credits || 1) begin
      credit_release_t item;
      item.due = cycle + release_delay;
      item.fc_class = int'(expected.fc_class());
      item.data = int'(expected.data_credits());
      releases.push_back(item);
    end
  endfunction

  // Return credits the way the ingress would
  function automatic void release_credits();
    if (hold_credits) return;
    while (releases.size() > 0 && releases[0].due <= cycle) begin
      credit_release_t item = releases.pop_front();
      if (!ingress_link_fc_init[item.fc_class].hdr_infinite)
        ingress_link_fc_allocated[item.fc_class].hdr <= ingress_link_fc_allocated[item.fc_class].hdr + 1'b1;
      if (!ingress_link_fc_init[item.fc_class].data_infinite)
        ingress_link_fc_allocated[item.fc_class].data <= ingress_link_fc_allocated[item.fc_class].data
                                                         + 16'(item.data);
      break;
    end
  endfunction

  // Check the partner's view of the switch's transmit side
  int egress_checked;

  function automatic void check_egress_delivery();
    for (int i = egress_checked; i < partner.received.size() && i < egress_sent.size(); i++) begin
      if (partner.received[i].pack() != egress_sent[i].pack())
        fail($sformatf(
             "partner received TLP %0d differs: %s, sent %s",
             i,
             partner.received[i].describe(),
             egress_sent[i].describe()
             ));
      egress_checked = i + 1;
    end
    if (partner.received.size() > egress_sent.size())
      fail("partner received more TLPs than were sent");
  endfunction

  // Wire model of the switch's transmit stream: new TLPs in the order handed over, each with
  // NEXT_TRANSMIT_SEQ and its LCRC, nullified ones without taking the number, and replays that
  // repeat a first transmission exactly
  bit wire_model_check;
  int wire_next_index;
  bit [11:0] wire_next_seq;
  int wire_owner[int];
  bit wire_in_tlp;
  dw_q_t wire_frame;
  int wire_first_sent;
  int wire_nullified;
  int wire_replayed;
  int wire_closed_replayed;
  int wire_two_end_beats;

  function automatic void check_wire_beat(beat_t beat);
    int tlp_starts = 0;
    int tlp_ends = 0;
    int dllp_starts = 0;
    for (int k = 0; k < lanes; k++) begin
      tlp_starts += int'(beat.tlp_start[k]);
      tlp_ends += int'(beat.end_flag[k]);
      dllp_starts += int'(beat.dllp_start[k]);
      if (beat.tlp_start[k]) begin
        wire_frame.delete();
        wire_in_tlp = 1;
      end
      if (wire_in_tlp) wire_frame.push_back(beat.data[k]);
      if (wire_in_tlp && beat.end_flag[k]) begin
        wire_in_tlp = 0;
        check_wire_frame(beat.bad_end[k]);
      end
    end
    if (tlp_ends == 2) wire_two_end_beats++;
    if (tlp_starts > 1 || tlp_ends > 2 || dllp_starts > 2)
      fail($sformatf(
           "transmit beat with %0d TLP starts, %0d TLP ends and %0d DLLP starts",
           tlp_starts,
           tlp_ends,
           dllp_starts
           ));
  endfunction

  function automatic void check_wire_frame(bit bad);
    bit [11:0] seq;
    dw_q_t body;
    bit [31:0] lcrc;
    int index;
    if (wire_frame.size() < 5) begin
      fail($sformatf("transmit frame of %0d DWs", wire_frame.size()));
      return;
    end
    seq  = wire_frame[0][11:0];
    body = wire_frame[1:$-1];
    lcrc = tlp_lcrc(seq, body);
    if (wire_frame[0][31:12] != 0) fail($sformatf("sequence DW %08x", wire_frame[0]));

    // First transmission or nullified TLP
    if (seq == wire_next_seq && wire_next_index < egress_handed.size()) begin
      handed_t item = egress_handed[wire_next_index];
      if (body != item.tlp.pack())
        fail($sformatf(
             "TLP %03x of %0d DWs is not TLP %0d handed over (%s)",
             seq,
             body.size(),
             wire_next_index,
             item.tlp.describe()
             ));
      if (bad != item.bad || wire_frame[$] != (item.bad ? ~lcrc : lcrc))
        fail($sformatf(
             "TLP %03x ends %s with LCRC %08x, expected a %s end with %08x",
             seq,
             bad ? "bad" : "good",
             wire_frame[$],
             item.bad ? "bad" : "good",
             item.bad ? ~lcrc : lcrc
             ));
      if (item.bad) begin
        wire_nullified++;
      end else begin
        wire_owner[int'(seq)] = wire_next_index;
        wire_next_seq++;
        wire_first_sent++;
      end
      wire_next_index++;
      return;
    end

    // Replay of a stored TLP
    if (!wire_owner.exists(
            int'(seq)
        ) || 12'(wire_next_seq - seq) > 12'd2048 || 12'(wire_next_seq - seq) == 12'd0) begin
      fail($sformatf(
           "TLP with sequence number %03x, expected %03x or a replay of a stored one",
           seq,
           wire_next_seq
           ));
      return;
    end
    index = wire_owner[int'(seq)];
    if (body != egress_handed[index].tlp.pack() || bad || wire_frame[$] != lcrc)
      fail($sformatf(
           "replayed TLP %03x differs from its first transmission (%0d DWs, bad end %0d)",
           seq,
           body.size(),
           bad
           ));
    wire_replayed++;
    if (egress_handed[index].closed) wire_closed_replayed++;
  endfunction

  // Count beats the partner packs, for the beat-rule coverage
  function automatic void count_rx_beat(beat_t beat);
    int tlp_starts = 0;
    int dllp_starts = 0;
    for (int k = 0; k < lanes; k++) begin
      tlp_starts += int'(beat.tlp_start[k]);
      dllp_starts += int'(beat.dllp_start[k]);
    end
    if (tlp_starts > max_rx_tlp_starts) max_rx_tlp_starts = tlp_starts;
    if (dllp_starts > max_rx_dllp_starts) max_rx_dllp_starts = dllp_starts;
  endfunction

  // Break the stream rules: a second TLP start inside a TLP
  function automatic void break_rx_beat(ref beat_t beat);
    for (int k = 1; k < lanes; k++) begin
      if (beat.tlp_start[k-1] && !beat.end_flag[k] && !beat.tlp_start[k] && !beat.dllp_start[k]) begin
        beat.tlp_start[k] = 1'b1;
        stream_errors_made++;
        note($sformatf("PHY model puts a TLP start inside a TLP at DW %0d", k));
        return;
      end
    end
  endfunction

  // Corrupt a TLP from the switch on the way to the partner
  function automatic void corrupt_tx(ref beat_t beat);
    for (int k = 0; k < lanes; k++) begin
      if (beat.tlp_start[k]) begin
        tx_in_tlp = 1;
        tx_corrupt_this = (corrupt_tx_seq >= 0 && int'(beat.data[k][11:0]) == corrupt_tx_seq)
                        || (corrupt_tx_every > 0 && $urandom_range(corrupt_tx_every - 1) == 0);
        if (corrupt_tx_seq >= 0 && int'(beat.data[k][11:0]) == corrupt_tx_seq) corrupt_tx_seq = -1;
      end
      if (tx_in_tlp && beat.end_flag[k]) begin
        if (tx_corrupt_this && !beat.bad_end[k]) begin
          beat.data[k] ^= 32'h0000_0100;
          corrupted_tx++;
          expected_partner_errors++;
          note($sformatf("channel corrupts a switch TLP LCRC at DW %0d", k));
        end
        tx_in_tlp = 0;
        tx_corrupt_this = 0;
      end
    end
  endfunction

  bit started;
  bit finished;
  bit egress_accepted;
  bit egress_start_accepted;
  bit egress_pack_offered;
  bit trace;

  beat_t tx_sample;
  bit tx_sample_valid;
  bit tx_sample_ready;

  // Sample the handshakes at the clock edge
  always @(posedge clk) begin
    egress_accepted <= egress_link_valid & link_egress_ready;
    egress_start_accepted <= egress_link_valid & link_egress_ready & egress_link_start;
    egress_pack_offered <= link_egress_pack;
    tx_sample_valid <= link_phy_tx_valid === 1'b1;
    tx_sample_ready <= phy_link_tx_ready;
    tx_sample.valid <= link_phy_tx_valid;
    for (int k = 0; k < 32; k++) tx_sample.data[k] <= (k < DW) ? link_phy_tx_data[32*k+:32] : 32'd0;
    tx_sample.tlp_start <= 32'(link_phy_tx_tlp_start);
    tx_sample.dllp_start <= 32'(link_phy_tx_dllp_start);
    tx_sample.end_flag <= 32'(link_phy_tx_end);
    tx_sample.bad_end <= 32'(link_phy_tx_bad_end);
    if (trace && dut.u_tx.tx_beat_valid)
      $display(
          "[%0d] trace: packer queues beat first %0d at %0d last %0d at %0d bad %0d DW0 %08x",
          cycle,
          dut.u_tx.tx_beat_first,
          dut.u_tx.tx_beat_first_dw,
          dut.u_tx.tx_beat_last,
          dut.u_tx.tx_beat_last_dw,
          dut.u_tx.tx_beat_bad,
          dut.u_tx.tx_beat_data[0]
      );
  end

  `include "pza_link_tests.svh"

  // Cycle loop
  always @(negedge clk) begin
    if (started && !finished) begin
      beat_t beat;
      cycle++;
      if (cycle > max_cycles) begin
        fail($sformatf("watchdog: test still running after %0d cycles", max_cycles));
        finished = 1;
      end
      partner.tick(cycle);
      test_step();

      // Errors reported by the link layer
      replay_timeouts += int'(link_error.replay_timeout);
      replay_rollovers += int'(link_error.replay_rollover);
      retrain_requests += int'(link_phy_retrain_req);
      bad_tlps += int'(link_error_count.bad_tlp);
      bad_dllps += int'(link_error_count.bad_dllp);
      dl_protocol_errors += int'(link_error.dl_protocol);
      receiver_errors += int'(link_error_count.receiver_error);
      fc_protocol_errors += int'(link_error.fc_protocol);
      check_error_counts();

      // Switch transmit beat toward the partner, as sampled at the clock edge
      if (phy_link_up) partner.switch_link_low_cycles = 0;
      else partner.switch_link_low_cycles++;
      beat = tx_sample;
      if (tx_sample_valid && tx_sample_ready) begin
        if (wire_model_check && partner.link_up) check_wire_beat(beat);
        corrupt_tx(beat);
        drop_acks(beat);
        check_packed_beat(beat);
      end
      measure_packing(tx_sample_valid, tx_sample_ready, beat);
      if (replay_num_test) watch_replay_num(tx_sample_valid && tx_sample_ready, beat);
      if (dut.u_tx.tx_beat_valid && dut.u_tx.read_q.valid && dut.u_tx.read_q.first
          && !dut.u_tx.read_q.last)
        multi_row_replays++;
      if (trace && tx_sample_valid)
        $display(
            "[%0d] trace: tx beat ready %0d tlp_start %08x dllp_start %08x end %08x",
            cycle,
            tx_sample_ready,
            beat.tlp_start,
            beat.dllp_start,
            beat.end_flag
        );
      // The PHY drops whatever the switch sends while its link is down
      partner.take_beat(tx_sample_valid, tx_sample_ready && partner.link_up, beat);
      if (tx_sample_valid && tx_sample_ready) watch_tx_dllps(beat);
      if ((ack_latency_test || (first_tlp_test && !first_tlp_bad)) && tx_sample_valid
          && tx_sample_ready)
        ack_latency_tx(beat);

      // Ingress and egress sides
      watch_ingress();
      watch_aligned();
      release_credits();
      drive_egress(egress_accepted);
      egress_link_pending <= egress_busy || egress_queue.size() > 0;
      for (int c = 0; c < 3; c++) begin
        egress_link_fc_room[c].hdr_infinite <= link_egress_fc_limit[c].hdr_infinite;
        egress_link_fc_room[c].data_infinite <= link_egress_fc_limit[c].data_infinite;
        egress_link_fc_room[c].hdr <= 12'(longint'(link_egress_fc_limit[c].hdr) - egress_used_hdr[c]);
        egress_link_fc_room[c].data <= 16'(longint'(link_egress_fc_limit[c].data) - egress_used_data[c]);
      end

      // L1: the partner sends nothing after it has seen PM_Request_Ack, and the link returns to
      // L0 once the switch asks for a retrain and the partner's own minimum stay has passed. The
      // PHY model keeps taking transmit beats, so a TLP sent in L1 reaches the partner.
      if (phy_l1 && link_phy_retrain_req) phy_l1_retrain = 1;
      if (phy_l1 && phy_l1_retrain && cycle - phy_l1_since > phy_l1_min_cycles) begin
        phy_l1 = 0;
        note("PHY model brings the link back to L0");
      end

      // Link drop and return
      if (partner.drop_link_now) begin
        partner.drop_link_now = 0;
        link_hold_down = 1;
        link_down_since = cycle;
        note("PHY model drops the link in the middle of a TLP");
      end
      if (link_hold_down && partner.link_up) begin
        partner.set_link(0);
        link_lost_pending = 1;
      end

      // Count the losses once the switch has left DL_Active, a cycle after phy_link_up falls,
      // because TLPs already in its receive pipeline still reach the ingress in that cycle
      if (link_lost_pending && !phy_link_up && link_dl_state != DL_ACTIVE) begin
        link_lost_pending = 0;
        link_lost();
      end
      if (link_hold_down && cycle - link_down_since > relink_delay) begin
        link_hold_down = 0;
        partner.set_link(1);
        note("PHY model brings the link back");
      end

      // Give a link trained narrower or slower its share of beat slots, spread evenly
      rate_credit += trained_lanes * rate_weight(trained_rate);
      rate_slot = rate_credit >= lanes / 2 * rate_weight(5);
      if (rate_slot) rate_credit -= lanes / 2 * rate_weight(5);

      // Partner beat toward the switch, 12 of 13 cycles
      phy_link_up <= partner.link_up;
      phy_link_tx_ready <= rate_slot && (cycle % 13 != 7) && ($urandom_range(
          99
      ) >= tx_stall_percent);
      if (rate_slot && (cycle % 13 != 12) && partner.link_up && !phy_l1) begin
        partner.make_beat(beat);
        count_rx_beat(beat);
        watch_rx_dllps(beat);
      end else begin
        beat.valid = 0;
        beat.tlp_start = 0;
        beat.dllp_start = 0;
        beat.end_flag = 0;
        beat.bad_end = 0;
        for (int k = 0; k < 32; k++) beat.data[k] = 0;
      end
      if (stream_error_test && phase == 1 && beat.valid && stream_errors_made < 3 && cycle % 50 == 0)
        break_rx_beat(beat);
      if (ack_latency_test || (first_tlp_test && !first_tlp_bad)) ack_latency_rx(beat);
      if (first_tlp_test) watch_first_tlp(beat);
      phy_link_rx_valid <= beat.valid;
      if (trace && beat.valid)
        $display(
            "[%0d] trace: rx beat tlp_start %08x dllp_start %08x end %08x",
            cycle,
            beat.tlp_start,
            beat.dllp_start,
            beat.end_flag
        );
      for (int k = 0; k < DW; k++) phy_link_rx_data[32*k+:32] <= beat.data[k];
      phy_link_rx_tlp_start <= DW'(beat.tlp_start);
      phy_link_rx_dllp_start <= DW'(beat.dllp_start);
      phy_link_rx_end <= DW'(beat.end_flag);
      phy_link_rx_bad_end <= DW'(beat.bad_end);
      if (finished) begin
        test_finish();
        $finish;
      end
    end
  end

  // TLPs lost with the link are those the partner had not had acknowledged
  function automatic void link_lost();
    lost_to_link_down++;
    delivered = partner.sent_log.size();
    aligned_delivered = partner.sent_log.size();
    aligned_open = 0;
    egress_sent.delete();
    partner.received.delete();
    egress_checked = 0;
    egress_queue.delete();
    egress_nullify.delete();
    for (int c = 0; c < 3; c++) begin
      egress_used_hdr[c]  = 0;
      egress_used_data[c] = 0;
      ingress_link_fc_allocated[c] <= ingress_link_fc_init[c];
    end
    releases.delete();
    ingress_open = 0;
    wire_next_index = egress_handed.size();
    wire_next_seq = 0;
    wire_owner.delete();
    wire_in_tlp = 0;
  endfunction

  initial begin
    int mode;
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("lane_mode=%d", mode)) mode = (SLOT <= 2) ? 0 : (SLOT <= 4 ? 1 : 2);
    void'($value$plusargs("max_cycles=%d", max_cycles));
    trace = $test$plusargs("trace");
    lane_mode = lane_mode_e'(mode);
    lanes = int'(port_quads(lane_mode, port_t'(SLOT))) * 8;
    $display(
        "[0] link testbench: slot %0d, %0d-DW datapath, lane mode %0d, %0d lanes of DWs, test %s",
        SLOT, DW, mode, lanes, test_name);
    if (lanes == 0) begin
      $display("FAIL slot %0d is unused in lane mode %0d", SLOT, mode);
      $finish;
    end

    // Check the reference CRCs against the cocotbext-pcie vectors
    vectors = new("dv/tests/cases");
    if (vectors.check_all() != 0) begin
      $display("FAIL reference CRC functions disagree with the vectors");
      $finish;
    end
    foreach (vectors.tlp_by_name[name]) begin
      pza_tlp tlp = new();
      tlp.unpack(vectors.tlp_by_name[name]);
      templates.push_back(tlp);
    end

    partner = new("partner", int'(SLOT), lanes);
    trained_lanes = lanes / 2;
    void'($value$plusargs("trained_lanes=%d", trained_lanes));
    void'($value$plusargs("trained_rate=%d", trained_rate));
    if (trained_lanes != lanes / 2 || trained_rate != 5) begin
      partner.trained_lanes = trained_lanes;
      partner.trained_rate  = trained_rate;
      $display(
          "[0] PHY model trains the link x%0d at rate code %0d, a share of %0d/%0d of the beats",
          trained_lanes, trained_rate, trained_lanes * rate_weight(trained_rate),
          lanes / 2 * rate_weight(5));
    end
    phy_link_width = 5'(trained_lanes);
    phy_link_rate = 3'(trained_rate);
    cfg_link_max_payload_size = 3'd0;
    phy_link_up = 1'b0;
    phy_link_rx_valid = 1'b0;
    phy_link_tx_ready = 1'b0;
    egress_link_valid = 1'b0;
    egress_link_pending = 1'b0;
    egress_link_fc_room = '0;
    cfg_link_d3hot = 1'b0;
    for (int c = 0; c < 3; c++) begin
      ingress_link_fc_init[c] = '0;
    end
    ingress_link_fc_init[CLASS_P].hdr = 12'd64;
    ingress_link_fc_init[CLASS_P].data = 16'd1024;
    ingress_link_fc_init[CLASS_NP].hdr = 12'd32;
    ingress_link_fc_init[CLASS_NP].data = 16'd32;
    ingress_link_fc_init[CLASS_CPL].hdr = 12'd64;
    ingress_link_fc_init[CLASS_CPL].data = 16'd1024;
    test_setup();
    ingress_link_fc_allocated = ingress_link_fc_init;
    if (link_up_at_reset) begin
      partner.set_link(1);
      phy_link_up = 1'b1;
      $display(
          "[0] PHY model raises the link before reset ends, and no Data Link Feature DLLP follows");
    end
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
    partner.set_link(1);
    started = 1;
  end

endmodule
