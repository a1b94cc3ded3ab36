// Link partner data link layer

typedef class pza_ref_model;
typedef class pza_cover;

localparam int unsigned BEAT_DW = 32;

typedef struct {
  bit valid;
  bit [31:0] data[BEAT_DW];
  bit [BEAT_DW-1:0] tlp_start;
  bit [BEAT_DW-1:0] dllp_start;
  bit [BEAT_DW-1:0] end_flag;
  bit [BEAT_DW-1:0] bad_end;
} beat_t;

// One DW queued for the wire
typedef struct {
  bit [31:0] data;
  bit tlp_start;
  bit dllp_start;
  bit end_flag;
  bit bad_end;
  int owner;  // index into the partner's owner table, -1 for none
} wire_dw_t;

typedef struct {
  bit [11:0] seq;
  dw_q_t frame;  // sequence DW, TLP, LCRC
  pza_tlp tlp;
} replay_entry_t;

typedef struct {
  longint due;
  fc_class_e fc_class;
  int unsigned hdr;
  int unsigned data;
} release_t;

class pza_link_partner;
  string name;
  int port;
  int width_dw = 32;
  longint cycle;
  int errors;

  // Knobs
  int unsigned adv_hdr[3] = '{8, 8, 0};  // advertised credits, 0 is infinite
  int unsigned adv_data[3] = '{64, 8, 0};
  int unsigned ack_delay_min = 2;
  int unsigned ack_delay_max = 20;
  int unsigned release_delay_min = 4;
  int unsigned release_delay_max = 40;
  int unsigned idle_percent = 0;  // chance of an idle DW ahead of a packet
  int unsigned replay_timeout = 3000;
  int unsigned fc_resend_period = 1500;
  int unsigned init_resend_period = 40;
  bit check_switch_rules = 1;  // the peer is the switch: one TLP and two DLLP starts per beat
  int unsigned corrupt_next_lcrc = 0;
  int unsigned nullify_next = 0;
  int unsigned drop_next_dllps = 0;
  bit ignore_credits = 0;  // fault: send without credit
  bit hold_acks = 0;  // withhold Acks, so the peer's replay timer runs out
  bit hold_release[3] = '{0, 0, 0};  // withhold credit returns of a class
  int corrupt_seq = -1;  // corrupt the first transmission of this sequence number
  longint lose_acks_until = -1;  // Acks received before this cycle are lost on the wire
  int queued_at_active;  // TLPs waiting when the link last reached DL_Active
  bit pass_blocked = 0;
  int switch_link_low_cycles;
  bit trace;  // print every packet in both directions
  int unsigned dllp_burst;  // queue this many repeated UpdateFC or Ack DLLPs at once, to fill a beat
  int max_tlp_starts_sent;  // densest beats sent, for the report
  int max_dllp_starts_sent;
  int drop_link_after_dws = -1;  // fault: lose the link once a TLP has sent this many DWs
  bit drop_link_now;  // set when that happens, for the PHY model
  longint link_drop_cycle = -1;
  int current_class = -1;  // class of the TLP on the wire, -1 for a DLLP or a replay
  int current_tlp_dws;  // cycles the switch has seen phy_link_up low, kept by the testbench top  // a TLP without credit lets later TLPs pass where the ordering rules allow
  int unsigned fc_apply_delay = 0;
  bit tlp_open;  // cycles before a received UpdateFC takes effect, for a long link
  int unsigned max_tlp_starts = 0;  // per beat, 0 is unlimited
  int unsigned max_dllp_starts = 0;
  bit dllp_in_beat;  // keep every DLLP within one beat, as the switch must

  // Fault: cut the next TLP on the wire with a NOP DLLP (1) or the next TLP's start (2), at its
  // stream DW cut_at_dw (0 is the sequence DW) or at DW 0 of a beat for -1. The rest of the cut
  // TLP is never sent, and only a replay sends it again whole.
  int unsigned cut_next_tlp = 0;
  int cut_at_dw = -1;
  bit cut_open;  // the TLP on the wire is the one to cut
  bit [11:0] open_seq;
  int cut_seq = -1;  // sequence number cut and not yet sent again
  int cuts;
  int cut_followers;  // new TLPs sent behind a cut TLP before it went out again

  // First transmissions that the peer cannot have accepted because of a cut, by sequence
  // number. Each goes to the scoreboard when it is sent again.
  pza_tlp held_tlps[$];
  bit [11:0] held_seqs[$];

  // Trained width as the PHY model reports it, for the receive bound
  int trained_lanes;  // 0 trains at the strap width
  int trained_rate;  // 0 trains at 32 GT/s, else the rate code of phy_link_rate

  // Receive gaps inside a TLP: the PHY's rate-matching slots as learned, and what was sent
  longint last_slot_cycle = -1;
  longint phy_gap_cycle = -1;
  longint phy_gap_period;
  longint last_beat_cycle = -1;
  longint last_tlp_gap_cycle = -1000;
  int align_gap_beats = -1;  // start the next TLP this many beats before a PHY gap
  int tlp_gaps;
  longint tlp_start_cycle;
  longint bad_start_cycle = -1;  // last TLP sent with a bad end
  longint bad_end_cycle = -1;
  int bad_gaps;

  // Link and flow control initialization
  bit link_up;
  int dl_state;  // 0 inactive, 4 DL_Feature, 1 FC_INIT1, 2 FC_INIT2, 3 active
  bit offer_scaled_fc;  // take part in the Data Link Feature exchange offering Scaled Flow Control
  bit scaled;  // both sides support Scaled Flow Control
  bit remote_feature_valid;
  bit [22:0] remote_features;
  int unsigned tx_hdr_factor[3] = '{1, 1, 1};  // scale of the peer's credits
  int unsigned tx_data_factor[3] = '{1, 1, 1};
  bit fi1[3];
  bit fi2;
  bit init2_sent;  // the InitFC2 set goes out at least once before DL_Active
  longint next_init_send;

  // Credits granted by the peer, cumulative
  bit tx_inf_hdr[3];
  bit tx_inf_data[3];
  longint tx_limit_hdr[3];
  longint tx_limit_data[3];
  longint tx_used_hdr[3];
  longint tx_used_data[3];
  int unsigned peer_init_hdr[3];  // what the peer's InitFC advertised
  int unsigned peer_init_data[3];
  longint last_update[3];
  int unsigned update_period_limit = 16500;  // 30 microseconds at 533 MHz, with margin

  // Credits this partner grants, cumulative
  longint rx_alloc_hdr[3];
  longint rx_alloc_data[3];
  longint rx_sent_hdr[3];
  longint rx_sent_data[3];
  longint rx_used_hdr[3];
  longint rx_used_data[3];
  bit update_due[3];
  longint next_fc_resend;
  release_t releases[$];

  // Transmit data link layer
  bit [11:0] next_tx_seq;
  bit [11:0] acked_seq = 12'hFFF;
  replay_entry_t replay_buffer[$];
  int replay_index = -1;  // next entry to resend, -1 when no replay runs
  longint replay_timer_start = -1;
  int replay_count;
  int replays;
  int replay_num;

  // Replays of the peer seen on the wire, and its retrain requests. A replay starts with a
  // duplicate that does not follow the TLP received before it.
  int peer_replays;
  int peer_replays_in_row;  // since the last Ack or Nak that acknowledged a new TLP
  longint peer_replay_cycle[$];
  bit [11:0] last_rx_seq;
  bit last_rx_seq_valid;
  bit [11:0] last_ack_sent = 12'hFFF;
  bit retrain_level;
  int retrain_requests;
  longint retrain_cycle[$];
  int retrain_replays_in_row[$];  // peer_replays_in_row when each request rose
  longint active_cycle = -1;  // last cycle the link reached DL_Active

  // Receive data link layer
  bit [11:0] next_rx_seq;
  bit ack_pending;
  longint ack_due;
  bit nak_scheduled;
  bit nak_pending;

  // Wire queue toward the peer
  wire_dw_t wire_queue[$];
  pza_tlp owners[int];
  int next_owner;
  pza_tlp last_owner;

  // Receive parser
  bit in_tlp;
  bit in_dllp;
  dw_q_t rx_frame;
  bit rx_frame_bad_end;
  longint rx_frame_start;
  longint offered_start = -1;  // first cycle a TLP start was offered with valid high

  // Transaction layer queues
  pza_tlp tx_queue[$];
  pza_tlp sent_log[$];  // first transmissions, for the scoreboard
  pza_tlp received[$];  // good new TLPs from the peer
  longint received_cycle[$];  // cycle of each one's first beat

  // Egress utilization while measuring: PHY beat slots and beats carrying TLP DWs
  bit measuring;
  longint beat_slots;
  longint tlp_beats;

  // Last transmit beat of the peer: a beat slot, and whether it carried TLP DWs
  bit slot_ready;
  bit slot_data;

  // Longest run of own TLPs sent with no idle DW between them
  bit wire_gap = 1;
  int back_to_back;
  int max_back_to_back;

  // Credits of each class held here, received and not yet released, and their peak
  longint held_hdr[3];
  longint held_data[3];
  longint max_held_hdr[3];
  longint max_held_data[3];

  // Own transmit utilization while measuring: beat slots and TLP DWs sent, per class
  bit tx_measuring;
  longint tx_beat_slots;
  longint tx_tlp_dws[3];

  // Credit round trip: cycles from sending a TLP to the peer's limit covering it again
  longint delayed_updates_due[$];
  bit [31:0] delayed_updates[$];
  longint credit_marks_threshold[3][$];
  longint credit_marks_cycle[3][$];
  longint round_trip_sum[3];
  longint round_trip_count[3];
  longint round_trip_max[3];

  // Statistics
  int tlps_sent;
  int tlps_received;
  int dllps_received;
  longint pm_enter_l1_cycles[$];
  int naks_sent;
  int naks_received;
  int duplicates;
  int nullified_received;
  longint nullified_start_cycle = -1;  // first beat of the last nullified TLP received
  int bad_lcrc_received;
  int credits_used_up[3];  // TLPs from the peer that used the last advertised credit of a class

  function new(string partner_name, int partner_port, int width);
    name = partner_name;
    port = partner_port;
    width_dw = width;
  endfunction

  function void fail(string text);
    errors++;
    // Print the first errors only, so a broken stream cannot flood the log
    if (errors <= 40) $display("[%0d] %s ERROR %s", cycle, name, text);
    else if (errors == 41)
      $display("[%0d] further errors of this checker are counted, not printed", cycle);
  endfunction

  function void note(string text);
    $display("[%0d] %s %s", cycle, name, text);
  endfunction

  function int unsigned random_range(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + $urandom_range(high - low);
  endfunction

  // Bring the link up or down
  function void set_link(bit up);
    if (up && !link_up) begin
      reset_state();
      link_up = 1;
      next_init_send = cycle;
      if (offer_scaled_fc) begin
        dl_state = 4;
        note("link up, DL_Feature");
      end else begin
        note("link up");
        leave_feature_state();
      end
    end else if (!up && link_up) begin
      link_up  = 0;
      dl_state = 0;
      note($sformatf("link down, %0d TLPs unacknowledged", replay_buffer.size()));
      reset_state();
    end
  endfunction

  function void reset_state();
    fi2 = 0;
    init2_sent = 0;
    scaled = 0;
    remote_feature_valid = 0;
    remote_features = 0;
    tx_hdr_factor = '{1, 1, 1};
    tx_data_factor = '{1, 1, 1};
    for (int c = 0; c < 3; c++) begin
      fi1[c] = 0;
      tx_inf_hdr[c] = 0;
      tx_inf_data[c] = 0;
      tx_limit_hdr[c] = 0;
      tx_limit_data[c] = 0;
      tx_used_hdr[c] = 0;
      tx_used_data[c] = 0;
      rx_alloc_hdr[c] = adv_hdr[c];
      rx_alloc_data[c] = adv_data[c];
      rx_sent_hdr[c] = 0;
      rx_sent_data[c] = 0;
      rx_used_hdr[c] = 0;
      rx_used_data[c] = 0;
      held_hdr[c] = 0;
      held_data[c] = 0;
      update_due[c] = 0;
    end
    releases.delete();
    delayed_updates.delete();
    delayed_updates_due.delete();
    for (int c = 0; c < 3; c++) begin
      credit_marks_threshold[c].delete();
      credit_marks_cycle[c].delete();
    end
    next_tx_seq = 0;
    acked_seq   = 12'hFFF;
    replay_buffer.delete();
    replay_index = -1;
    replay_timer_start = -1;
    replay_num = 0;
    next_rx_seq = 0;
    last_rx_seq_valid = 0;
    last_ack_sent = 12'hFFF;
    set_replays_in_row(0);
    ack_pending   = 0;
    nak_scheduled = 0;
    nak_pending   = 0;
    wire_queue.delete();
    cut_open = 0;
    cut_seq  = -1;
    held_tlps.delete();
    held_seqs.delete();
    tlp_open = 0;
    last_beat_cycle = -1;
    in_tlp = 0;
    in_dllp = 0;
    rx_frame.delete();
  endfunction

  // TLPs sent and not yet acknowledged, which the peer may not have accepted
  function void unacknowledged(ref pza_tlp list[$]);
    foreach (replay_buffer[i]) list.push_back(replay_buffer[i].tlp);
  endfunction

  function int link_lanes();
    return trained_lanes == 0 ? width_dw / 2 : trained_lanes;
  endfunction

  // Beat slots of the strap per slot of the trained link, rounded up
  function int slot_period();
    int strap_share = (width_dw / 2) * 64;
    int trained_share = link_lanes() * rate_weight(trained_rate);
    return (strap_share + trained_share - 1) / trained_share;
  endfunction

  function int rate_weight(int rate);
    case (rate)
      1: return 5;
      2: return 10;
      3: return 16;
      4: return 32;
      default: return 64;
    endcase
  endfunction

  function bit trained_narrower();
    return link_lanes() < width_dw / 2 || rate_weight(trained_rate) < 64;
  endfunction

  // Is the PHY's next rate-matching gap exactly align_gap_beats slots away
  function bit gap_aligned();
    longint next_gap;
    if (trained_narrower()) return 1;
    if (phy_gap_period <= 0) return 0;
    next_gap = phy_gap_cycle;
    while (next_gap <= cycle) next_gap += phy_gap_period;
    return next_gap - cycle == align_gap_beats;
  endfunction

  function bit active();
    return link_up && dl_state == 3;
  endfunction

  function void send(pza_tlp tlp);
    tx_queue.push_back(tlp);
  endfunction

  function bit idle();
    return tx_queue.size() == 0 && replay_buffer.size() == 0 && wire_queue.size() == 0 && !ack_pending &&
        releases.size() == 0;
  endfunction

  // Queue a DLLP for the wire
  function void push_dllp(bit [31:0] body);
    wire_dw_t item;
    if (trace) note($sformatf("sends DLLP %08x", body));
    if (drop_next_dllps > 0) begin
      drop_next_dllps--;
      note($sformatf("drops DLLP %08x", body));
      return;
    end
    if (body[31:24] == 8'h00 || body[31:24] == 8'h10) ack_sent(body[11:0]);
    item = '{data: body, tlp_start: 0, dllp_start: 1, end_flag: 0, bad_end: 0, owner: -1};
    wire_queue.push_back(item);
    item = '{
        data: dllp_crc_dw(body),
        tlp_start: 0,
        dllp_start: 0,
        end_flag: 0,
        bad_end: 0,
        owner: -1
    };
    wire_queue.push_back(item);
  endfunction

  // Queue a framed TLP for the wire
  function void push_frame(dw_q_t frame, pza_tlp tlp, bit first);
    wire_dw_t item;
    bit bad = 0;
    int owner = -1;
    if (trace)
      note($sformatf(
           "sends TLP seq %03x, %0d DWs%s", frame[0][11:0], frame.size(), first ? "" : ", replay"));
    if (first && tlp != null) begin
      owner = next_owner++;
      owners[owner] = tlp;
    end
    if (first && nullify_next > 0) begin
      nullify_next--;
      bad = 1;
    end
    foreach (frame[i]) begin
      item = '{
          data: frame[i],
          tlp_start: i == 0,
          dllp_start: 0,
          end_flag: i == frame.size() - 1,
          bad_end: 0,
          owner: i == 0 ? owner : -1
      };
      if (i == frame.size() - 1 && bad) begin
        item.data = ~item.data;
        item.bad_end = 1;
      end else if (i == frame.size() - 1 && first && (corrupt_next_lcrc > 0 || corrupt_seq == int'(frame[0][11:0])))
      begin
        if (corrupt_seq == int'(frame[0][11:0])) corrupt_seq = -1;
        else corrupt_next_lcrc--;
        item.data ^= 32'h0000_0100;
        note($sformatf("corrupts LCRC of seq %03x", frame[0][11:0]));
      end
      wire_queue.push_back(item);
    end
  endfunction

  // Credits of a class that the peer has advertised and no sent or queued TLP has claimed
  function void credits_left(fc_class_e fc_class, output longint hdr, output longint data);
    hdr  = tx_limit_hdr[fc_class] - tx_used_hdr[fc_class];
    data = tx_limit_data[fc_class] - tx_used_data[fc_class];
    foreach (tx_queue[i])
    if (tx_queue[i].fc_class() == fc_class) begin
      hdr -= 1;
      data -= tx_queue[i].data_credits();
    end
  endfunction

  function bit class_fits(fc_class_e fc_class, int unsigned hdr, int unsigned data);
    if (ignore_credits) return 1;
    if (!tx_inf_hdr[fc_class] && tx_limit_hdr[fc_class] - tx_used_hdr[fc_class] < hdr) return 0;
    if (!tx_inf_data[fc_class] && tx_limit_data[fc_class] - tx_used_data[fc_class] < data) return 0;
    return 1;
  endfunction

  // Advertise a class; with Scaled Flow Control the limits go in units of 4, rounded down
  function void fc_dllp(bit [3:0] kind_base, int c, bit infinite_ok);
    int unsigned factor = scaled ? 4 : 1;
    longint hdr_limit = rx_alloc_hdr[c] / factor * factor;
    longint data_limit = rx_alloc_data[c] / factor * factor;
    bit [7:0] hdr_field = (adv_hdr[c] == 0) ? 8'd0 : 8'(hdr_limit / factor);
    bit [11:0] data_field = (adv_data[c] == 0) ? 12'd0 : 12'(data_limit / factor);
    push_dllp(dllp_fc(
              kind_base + 4'(c), hdr_field, data_field, scaled ? 2'd2 : 2'd0, scaled ? 2'd2 : 2'd0
              ));
    rx_sent_hdr[c]  = hdr_limit;
    rx_sent_data[c] = data_limit;
  endfunction

  function int unsigned scale_factor(bit [1:0] code);
    return code == 2'd3 ? 16 : code == 2'd2 ? 4 : 1;
  endfunction

  // Data Link Feature DLLP of the peer
  function void handle_dlf(bit [31:0] body);
    remote_features = body[22:0];
    remote_feature_valid = 1;
    if (dl_state == 4 && body[23]) leave_feature_state();
  endfunction

  function void leave_feature_state();
    scaled = offer_scaled_fc && remote_feature_valid && remote_features[0];
    // A finite advertisement below 4 would read as infinite once scaled, so round it up
    if (scaled)
      for (int c = 0; c < 3; c++) begin
        if (adv_hdr[c] != 0 && adv_hdr[c] % 4 != 0) adv_hdr[c] += 4 - adv_hdr[c] % 4;
        if (adv_data[c] != 0 && adv_data[c] % 4 != 0) adv_data[c] += 4 - adv_data[c] % 4;
        rx_alloc_hdr[c]  = adv_hdr[c];
        rx_alloc_data[c] = adv_data[c];
      end
    // Cap each class at the unscaled field limits, also when no feature exchange took place
    if (!scaled)
      for (int c = 0; c < 3; c++) begin
        if (rx_alloc_hdr[c] > 127) rx_alloc_hdr[c] = 127;
        if (rx_alloc_data[c] > 2047) rx_alloc_data[c] = 2047;
      end
    dl_state = 1;
    next_init_send = cycle;
    note(scaled ? "Scaled Flow Control in use, FC_INIT1" : "no Scaled Flow Control, FC_INIT1");
  endfunction

  // Oldest queued TLP that has credit and may pass every TLP ahead of it
  function int next_sendable();
    bit [15:0] posted_ids[$];
    for (int i = 0; i < tx_queue.size() && i < 64; i++) begin
      bit allowed = 1;
      if (i > 0 && !pass_blocked) return -1;
      if (class_fits(tx_queue[i].fc_class(), 1, tx_queue[i].data_credits())) begin
        for (int j = 0; j < i; j++)
        if (!pza_ref_model::may_pass(tx_queue[i], tx_queue[j], posted_ids)) allowed = 0;
        if (allowed) return i;
      end
      if (tx_queue[i].is_posted()) posted_ids.push_back(tx_queue[i].requester_id);
    end
    return -1;
  endfunction

  // Fill the wire queue in priority order
  function void schedule();
    if (!link_up) return;

    // Offer Scaled Flow Control until the peer acknowledges or starts InitFC1
    if (dl_state == 4) begin
      if (cycle >= next_init_send) begin
        push_dllp(dllp_dlf(23'h000001, remote_feature_valid));
        next_init_send = cycle + init_resend_period;
      end
      return;
    end

    // Send InitFC while initializing
    if (dl_state == 1 || dl_state == 2) begin
      if (cycle >= next_init_send) begin
        for (int c = 0; c < 3; c++) fc_dllp(dl_state == 1 ? 4'h4 : 4'hC, c, 1);
        next_init_send = cycle + init_resend_period;
        if (dl_state == 2) init2_sent = 1;
      end
      if (dl_state == 2 && init2_sent && fi2) begin
        dl_state = 3;
        active_cycle = cycle;
        queued_at_active = tx_queue.size();
        note("DL_Active");
      end
      if (dl_state != 3) return;
    end

    // Send Nak or a due Ack
    if (nak_pending) begin
      push_dllp(dllp_nak(next_rx_seq - 1));
      nak_pending = 0;
      ack_pending = 0;
      naks_sent++;
    end else if (ack_pending && cycle >= ack_due && !hold_acks) begin
      push_dllp(dllp_ack(next_rx_seq - 1));
      ack_pending = 0;
    end

    // Send UpdateFC for released credits and on the resend timer
    if (cycle >= next_fc_resend) begin
      for (int c = 0; c < 3; c++) if (adv_hdr[c] != 0 || adv_data[c] != 0) update_due[c] = 1;
      next_fc_resend = cycle + fc_resend_period;
    end
    for (int c = 0; c < 3; c++)
    if (update_due[c]) begin
      fc_dllp(4'h8, c, 0);
      update_due[c] = 0;
    end

    // Repeat the last advertisement or Ack, which is legal, to pack a beat with DLLPs
    while (dllp_burst > 0) begin
      if (adv_hdr[0] != 0) fc_dllp(4'h8, 0, 0);
      else push_dllp(dllp_ack(next_rx_seq - 1));
      dllp_burst--;
    end

    // Resend the replay buffer, then new TLPs
    while (wire_queue.size() < 2 * width_dw) begin
      if (replay_index >= 0) begin
        if (replay_index < replay_buffer.size()) begin
          push_frame(replay_buffer[replay_index].frame, replay_buffer[replay_index].tlp, 0);
          replay_index++;
        end
        if (replay_index >= replay_buffer.size()) replay_index = -1;
        continue;
      end
      if (tx_queue.size() == 0 || replay_buffer.size() >= 1024) break;
      begin
        int pick = next_sendable();
        pza_tlp tlp;
        fc_class_e fc_class;
        replay_entry_t entry;
        dw_q_t body;
        if (pick < 0) break;
        tlp = tx_queue[pick];
        fc_class = tlp.fc_class();
        tx_queue.delete(pick);
        tx_used_hdr[fc_class] += 1;
        tx_used_data[fc_class] += tlp.data_credits();
        if (!tx_inf_data[fc_class] && tlp.data_credits() > 0) begin
          credit_marks_threshold[fc_class].push_back(
              tx_used_data[fc_class] + peer_init_data[fc_class]);
          credit_marks_cycle[fc_class].push_back(cycle);
        end
        body = tlp.pack();
        entry.seq = next_tx_seq;
        entry.tlp = tlp;
        entry.frame.push_back({20'd0, next_tx_seq});
        foreach (body[i]) entry.frame.push_back(body[i]);
        entry.frame.push_back(tlp_lcrc(next_tx_seq, body));
        next_tx_seq++;
        if (nullify_next > 0) begin
          // A nullified TLP gives back its sequence number and credits
          push_frame(entry.frame, null, 1);
          next_tx_seq--;
          tx_used_hdr[fc_class] -= 1;
          tx_used_data[fc_class] -= tlp.data_credits();
          tx_queue.insert(pick, tlp);
          continue;
        end
        if ((!tx_inf_hdr[fc_class] && tx_used_hdr[fc_class] > tx_limit_hdr[fc_class]) ||
            (!tx_inf_data[fc_class] && tx_used_data[fc_class] > tx_limit_data[fc_class]))
          fail($sformatf(
               "exceeds the switch's %s credits: %0d headers and %0d data credits used, %0d and %0d advertised",
               fc_name(
                   fc_class
               ),
               tx_used_hdr[fc_class],
               tx_used_data[fc_class],
               tx_limit_hdr[fc_class],
               tx_limit_data[fc_class]
               ));
        replay_buffer.push_back(entry);
        if (replay_timer_start < 0) replay_timer_start = cycle;
        push_frame(entry.frame, tlp, 1);
        tlps_sent++;
      end
    end
  endfunction

  // Build the next beat toward the peer; called only on cycles the PHY delivers
  function void make_beat(output beat_t beat);
    int tlp_starts = 0;
    int dllp_starts = 0;
    int filled = 0;
    beat.valid = 1;
    beat.tlp_start = 0;
    beat.dllp_start = 0;
    beat.end_flag = 0;
    beat.bad_end = 0;
    for (int k = 0; k < BEAT_DW; k++) beat.data[k] = 0;

    // Learn the PHY's gaps from the slots it skips
    if (!trained_narrower() && last_slot_cycle >= 0 && cycle - last_slot_cycle == 2) begin
      if (phy_gap_cycle >= 0) phy_gap_period = cycle - 1 - phy_gap_cycle;
      phy_gap_cycle = cycle - 1;
    end
    last_slot_cycle = cycle;

    // Count gaps inside a TLP and check them against the receive bound. A link trained narrower
    // skips the slots its share leaves out, and a rate-matching slot may take one of its own.
    if (tlp_open && last_beat_cycle >= 0 && cycle - last_beat_cycle > 1) begin
      int slots = slot_period();
      int longest = trained_narrower() ? 2 * slots : 1;
      tlp_gaps++;
      if (last_owner != null) last_owner.stream_gaps++;
      if (check_switch_rules && cycle - last_beat_cycle - 1 > longest)
        fail($sformatf("sent a gap of %0d cycles inside a TLP", cycle - last_beat_cycle - 1));
      else if (check_switch_rules && !trained_narrower() && cycle - 1 - last_tlp_gap_cycle < 13)
        fail($sformatf("sent gaps %0d cycles apart inside TLPs", cycle - 1 - last_tlp_gap_cycle));
      last_tlp_gap_cycle = cycle - 1;
    end
    last_beat_cycle = cycle;

    schedule();
    if (tx_measuring) tx_beat_slots++;
    for (int k = 0; k < width_dw; k++) begin
      wire_dw_t item;
      if (wire_queue.size() == 0) break;
      if (cut_open && !wire_queue[0].tlp_start && (cut_at_dw < 0 ? k == 0 : current_tlp_dws == cut_at_dw))
        cut_tlp();
      if (max_tlp_starts > 0 && wire_queue[0].tlp_start && tlp_starts >= int'(max_tlp_starts))
        break;
      if (max_dllp_starts > 0 && wire_queue[0].dllp_start && dllp_starts >= int'(max_dllp_starts))
        break;
      if (dllp_in_beat && wire_queue[0].dllp_start && k == width_dw - 1) break;
      if (wire_queue[0].tlp_start && align_gap_beats >= 0) begin
        if (!gap_aligned()) break;
        align_gap_beats = -1;
      end
      if ((wire_queue[0].tlp_start || wire_queue[0].dllp_start) && idle_percent > 0 && $urandom_range(
              99
          ) < idle_percent) begin
        wire_gap = 1;
        continue;
      end
      item = wire_queue.pop_front();
      filled++;

      // Count TLPs that follow the previous packet with no idle DW
      if (item.tlp_start) begin
        back_to_back = wire_gap ? 1 : back_to_back + 1;
        if (back_to_back > max_back_to_back) max_back_to_back = back_to_back;
        wire_gap = 0;
      end
      if (item.tlp_start) begin
        current_tlp_dws = 0;
        tlp_gaps = 0;
        tlp_start_cycle = cycle;
      end
      if (item.end_flag && item.bad_end) begin
        bad_start_cycle = tlp_start_cycle;
        bad_end_cycle = cycle;
        bad_gaps = tlp_gaps;
      end
      if (item.tlp_start) tlp_open = 1;
      if (item.end_flag) tlp_open = 0;
      if (item.tlp_start && cut_next_tlp != 0) begin
        cut_open = 1;
        open_seq = item.data[11:0];
      end
      current_tlp_dws++;
      if (drop_link_after_dws >= 0 && !item.end_flag && current_tlp_dws >= drop_link_after_dws && !item.dllp_start &&
          item.owner < 0 && last_owner != null) begin
        drop_link_after_dws = -1;
        drop_link_now = 1;
        link_drop_cycle = cycle;
      end
      tlp_starts += int'(item.tlp_start);
      dllp_starts += int'(item.dllp_start);
      if (item.tlp_start)
        current_class = item.owner >= 0 ? int'(owners[item.owner].fc_class()) : -1;
      if (item.dllp_start) current_class = -1;
      if (tx_measuring && current_class >= 0 && !item.dllp_start) tx_tlp_dws[current_class]++;
      beat.data[k] = item.data;
      beat.tlp_start[k] = item.tlp_start;
      beat.dllp_start[k] = item.dllp_start;
      beat.end_flag[k] = item.end_flag;
      beat.bad_end[k] = item.bad_end;
      if (item.end_flag && last_owner != null) begin
        last_owner.last_cycle = cycle;
        last_owner = null;
      end
      if (item.owner >= 0) begin
        owners[item.owner].first_cycle = cycle;
        last_owner = owners[item.owner];
        if (item.end_flag) last_owner.last_cycle = cycle;
        log_sent(item.data[11:0], owners[item.owner]);
        owners.delete(item.owner);
      end else if (item.tlp_start) log_resent(item.data[11:0]);

      // A TLP that was to be cut went whole
      if (item.end_flag && cut_open) begin
        cut_open = 0;
        if (cut_seq < 0) while (held_tlps.size() > 0) log_resent(held_seqs[0]);
      end
      if (wire_queue.size() == 0) schedule();
    end
    if (filled < width_dw) wire_gap = 1;
    if (tlp_starts > max_tlp_starts_sent) max_tlp_starts_sent = tlp_starts;
    if (dllp_starts > max_dllp_starts_sent) max_dllp_starts_sent = dllp_starts;
  endfunction

  // Drop the rest of the TLP on the wire and start a NOP DLLP or the next TLP in its place
  function void cut_tlp();
    wire_dw_t item;
    wire_dw_t frame[$];
    int first = -1;
    bit with_tlp = cut_next_tlp == 2;
    while (wire_queue.size() > 0) begin
      item = wire_queue.pop_front();
      if (item.end_flag) break;
    end

    // Bring the next TLP to the front, behind no DLLP
    if (with_tlp) begin
      foreach (wire_queue[i])
      if (wire_queue[i].tlp_start) begin
        first = i;
        break;
      end
      if (first < 0) schedule();
      if (first < 0)
        foreach (wire_queue[i])
        if (wire_queue[i].tlp_start) begin
          first = i;
          break;
        end
      if (first < 0) begin
        fail("has no TLP to start inside the TLP it cuts, starts a NOP DLLP instead");
        with_tlp = 0;
      end
    end
    if (with_tlp) begin
      while (first < wire_queue.size()) begin
        item = wire_queue[first];
        wire_queue.delete(first);
        frame.push_back(item);
        if (item.end_flag) break;
      end
      for (int i = frame.size() - 1; i >= 0; i--) wire_queue.push_front(frame[i]);
    end else begin
      item = '{
          data: dllp_crc_dw(32'h3100_0000),
          tlp_start: 0,
          dllp_start: 0,
          end_flag: 0,
          bad_end: 0,
          owner: -1
      };
      wire_queue.push_front(item);
      item = '{
          data: 32'h3100_0000,
          tlp_start: 0,
          dllp_start: 1,
          end_flag: 0,
          bad_end: 0,
          owner: -1
      };
      wire_queue.push_front(item);
    end
    note($sformatf(
         "cuts TLP seq %03x after %0d DWs with a %s start",
         open_seq,
         current_tlp_dws,
         with_tlp ? "TLP" : "DLLP"
         ));
    cut_seq = int'(open_seq);
    cut_open = 0;
    cut_next_tlp = 0;
    cuts++;
    tlp_open   = 0;
    last_owner = null;
  endfunction

  // Hand a first transmission to the scoreboard, or hold it while a cut keeps the peer from
  // accepting it
  function void log_sent(bit [11:0] seq, pza_tlp tlp);
    if (cut_seq >= 0) cut_followers++;
    if (cut_seq < 0 && !cut_open) begin
      sent_log.push_back(tlp);
      return;
    end
    held_tlps.push_back(tlp);
    held_seqs.push_back(seq);
  endfunction

  // A TLP sent again ends the cut of its sequence number and releases what was held for it
  function void log_resent(bit [11:0] seq);
    if (int'(seq) == cut_seq) cut_seq = -1;
    if (held_seqs.size() > 0 && held_seqs[0] == seq) begin
      sent_log.push_back(held_tlps.pop_front());
      void'(held_seqs.pop_front());
    end
  endfunction

  // Advance timers once per cycle
  function void tick(longint now);
    cycle = now;
    if (!link_up) return;

    // Release credits the transaction layer has consumed, skipping held classes
    for (int i = 0; i < releases.size(); i++) begin
      release_t item = releases[i];
      if (item.due > cycle) break;
      if (hold_release[item.fc_class]) continue;
      releases.delete(i);
      i--;
      held_hdr[item.fc_class] -= item.hdr;
      held_data[item.fc_class] -= item.data;
      if (adv_hdr[item.fc_class] != 0) rx_alloc_hdr[item.fc_class] += item.hdr;
      if (adv_data[item.fc_class] != 0) rx_alloc_data[item.fc_class] += item.data;
      if (adv_hdr[item.fc_class] != 0 || adv_data[item.fc_class] != 0)
        update_due[item.fc_class] = 1;
    end

    // Apply UpdateFCs whose link delay has passed
    while (delayed_updates_due.size() > 0 && delayed_updates_due[0] <= cycle) begin
      void'(delayed_updates_due.pop_front());
      apply_update_fc(delayed_updates.pop_front());
    end

    // Require an UpdateFC of every class within 30 microseconds
    if (check_switch_rules && dl_state == 3)
      for (int c = 0; c < 3; c++)
      if (cycle - last_update[c] > update_period_limit) begin
        fail($sformatf(
             "no UpdateFC for %s in %0d cycles", fc_name(fc_class_e'(c)), cycle - last_update[c]));
        last_update[c] = cycle;
      end

    // Replay on timer expiry
    if (replay_buffer.size() > 0 && replay_index < 0 && replay_timer_start >= 0 &&
        cycle - replay_timer_start > replay_timeout) begin
      note($sformatf(
           "replay timer expired, resends %0d TLPs from seq %03x",
           replay_buffer.size(),
           replay_buffer[0].seq
           ));
      start_replay();
    end
  endfunction

  function void start_replay();
    replay_index = 0;
    replay_timer_start = cycle;
    replays++;
    replay_num++;
  endfunction

  // Take one transmit beat of the peer
  function void take_beat(bit valid, bit ready, beat_t beat);
    int tlp_starts = 0;
    int tlp_ends = 0;
    int dllp_starts = 0;
    bit previous_idle = 0;
    if (check_switch_rules && ready && !valid && in_tlp)
      fail("transmit stream idles inside a TLP while ready is high");
    if (valid && beat.tlp_start != 0 && offered_start < 0) offered_start = cycle;
    if (check_switch_rules && valid && switch_link_low_cycles > 2)
      fail("transmit valid while the link is down");
    slot_ready = ready;
    slot_data  = valid && ready && (in_tlp || beat.tlp_start != 0);
    if (measuring && ready) beat_slots++;
    if (measuring && slot_data) tlp_beats++;
    if (!(valid && ready)) return;
    for (int k = 0; k < width_dw; k++) begin
      bit [31:0] data = beat.data[k];
      bit idle = !in_tlp && !in_dllp && !beat.tlp_start[k] && !beat.dllp_start[k];
      // A TLP that starts after DW 0 must follow a packet in the same beat, never idle DWs
      if (check_switch_rules && k > 0 && beat.tlp_start[k] && previous_idle)
        fail($sformatf("TLP start at DW %0d follows idle DWs in its beat", k));
      previous_idle = idle;
      tlp_starts += int'(beat.tlp_start[k]);
      tlp_ends += int'(beat.end_flag[k]);
      dllp_starts += int'(beat.dllp_start[k]);
      if (in_tlp) begin
        if (beat.tlp_start[k] || beat.dllp_start[k])
          fail($sformatf("start marker inside a TLP at DW %0d", k));
        rx_frame.push_back(data);
        if (beat.end_flag[k]) begin
          in_tlp = 0;
          finish_tlp(beat.bad_end[k]);
        end else if (beat.bad_end[k]) fail("bad end without end");
      end else if (in_dllp) begin
        if (beat.tlp_start[k] || beat.dllp_start[k] || beat.end_flag[k])
          fail("marker inside a DLLP");
        rx_frame.push_back(data);
        in_dllp = 0;
        finish_dllp();
      end else if (beat.tlp_start[k]) begin
        if (beat.dllp_start[k] || beat.end_flag[k])
          fail($sformatf("conflicting markers at DW %0d", k));
        if (trace) note($sformatf("TLP start at DW %0d", k));
        rx_frame.delete();
        rx_frame.push_back(data);
        rx_frame_start = offered_start >= 0 ? offered_start : cycle;
        offered_start = -1;
        in_tlp = 1;
      end else if (beat.dllp_start[k]) begin
        if (beat.end_flag[k]) fail("end marker on a DLLP");
        rx_frame.delete();
        rx_frame.push_back(data);
        in_dllp = 1;
      end else if (beat.end_flag[k] || beat.bad_end[k])
        fail($sformatf("end marker outside a packet at DW %0d", k));
      else if (check_switch_rules && data != 0)
        fail($sformatf("idle DW %0d is %08x, not zero", k, data));
    end
    if (check_switch_rules && tlp_starts > 1)
      fail($sformatf("%0d TLP starts in one transmit beat", tlp_starts));
    if (check_switch_rules && tlp_ends > 2)
      fail($sformatf("%0d TLP ends in one transmit beat", tlp_ends));
    if (check_switch_rules && dllp_starts > 2)
      fail($sformatf("%0d DLLP starts in one transmit beat", dllp_starts));
    if (check_switch_rules && in_dllp) fail("DLLP continues into the next transmit beat");
  endfunction

  function void finish_dllp();
    bit [31:0] body = rx_frame[0];
    bit [ 7:0] dllp_type = body[31:24];
    dllps_received++;
    if (trace) note($sformatf("received DLLP %08x %08x", body, rx_frame[1]));
    if (dllp_crc_dw(body) != rx_frame[1]) begin
      fail($sformatf("DLLP %08x with CRC %08x, expected %08x", body, rx_frame[1], dllp_crc_dw(body)
           ));
      return;
    end
    if (!link_up) return;
    if (dllp_type == 8'h02) begin
      handle_dlf(body);
      return;
    end
    if (dl_state == 4 && dllp_type[7:4] == 4'h4) leave_feature_state();
    if (dllp_type == 8'h20) pm_enter_l1_cycles.push_back(cycle);
    if (dllp_type == 8'h00 && cycle < lose_acks_until) begin
      note($sformatf("loses Ack %03x", body[11:0]));
      return;
    end
    case (dllp_type[7:4])
      4'h0, 4'h1:
      if (dllp_type == 8'h00 || dllp_type == 8'h10) handle_acknak(dllp_type == 8'h10, body[11:0]);
      4'h4, 4'h5, 4'h6, 4'hC, 4'hD, 4'hE: handle_init_fc(body);
      4'h8, 4'h9, 4'hA: handle_update_fc(body);
      default: ;
    endcase
  endfunction

  function void handle_init_fc(bit [31:0] body);
    int c = int'(body[29:28]) - 0;
    bit [7:0] hdr = body[21:14];
    bit [11:0] data = body[11:0];
    if (body[26:24] != 0) return;
    if (c > 2) begin
      fail($sformatf("InitFC with bad class %08x", body));
      return;
    end
    if (dl_state == 1 || dl_state == 2) begin
      if (!fi1[c]) begin
        tx_hdr_factor[c]  = scale_factor(body[23:22]);
        tx_data_factor[c] = scale_factor(body[13:12]);
        if (check_switch_rules && scaled && (body[23:22] != 2'd2 || body[13:12] != 2'd2))
          fail($sformatf("InitFC %08x does not use the scale of 4 with Scaled Flow Control", body));
        if (check_switch_rules && !scaled && (body[23:22] != 2'd0 || body[13:12] != 2'd0))
          fail($sformatf("InitFC %08x is scaled without Scaled Flow Control", body));
        peer_init_hdr[c] = hdr * tx_hdr_factor[c];
        peer_init_data[c] = data * tx_data_factor[c];
        last_update[c] = cycle;
        tx_inf_hdr[c] = hdr == 0;
        tx_inf_data[c] = data == 0;
        tx_limit_hdr[c] = hdr * tx_hdr_factor[c];
        tx_limit_data[c] = data * tx_data_factor[c];
        fi1[c] = 1;
        note($sformatf(
             "peer advertises %s %0d headers, %0d data credits",
             fc_name(
                 fc_class_e'(c)
             ),
             tx_limit_hdr[c],
             tx_limit_data[c]
             ));
      end
      if (dl_state == 1 && fi1[0] && fi1[1] && fi1[2]) begin
        dl_state = 2;
        next_init_send = cycle;
      end
      if (dl_state == 2 && body[31]) fi2 = 1;
    end
  endfunction

  function void handle_update_fc(bit [31:0] body);
    if (dl_state == 2) fi2 = 1;
    if (dl_state < 2 || int'(body[29:28]) > 2) return;
    if (fc_apply_delay > 0 && dl_state == 3) begin
      delayed_updates.push_back(body);
      delayed_updates_due.push_back(cycle + fc_apply_delay);
    end else apply_update_fc(body);
  endfunction

  function void apply_update_fc(bit [31:0] body);
    int c = int'(body[29:28]);
    bit [7:0] hdr = body[21:14];
    bit [11:0] data = body[11:0];
    // Counters are 8 and 12 bits wide, 10 and 14 with a scale of 4
    if (!tx_inf_hdr[c]) begin
      longint range = 256 * tx_hdr_factor[c];
      longint target = longint'(hdr) * tx_hdr_factor[c];
      tx_limit_hdr[c] += ((target - tx_limit_hdr[c]) % range + range) % range;
    end else if (hdr != 0)
      fail($sformatf("UpdateFC %08x gives headers to an infinite class", body));
    if (!tx_inf_data[c]) begin
      longint range = 4096 * tx_data_factor[c];
      longint target = longint'(data) * tx_data_factor[c];
      tx_limit_data[c] += ((target - tx_limit_data[c]) % range + range) % range;
    end else if (data != 0) fail($sformatf("UpdateFC %08x gives data to an infinite class", body));
    last_update[c] = cycle;

    // Time the credits that came back
    while (credit_marks_threshold[c].size() > 0 && credit_marks_threshold[c][0] <= tx_limit_data[c]) begin
      longint round_trip = cycle - credit_marks_cycle[c].pop_front();
      void'(credit_marks_threshold[c].pop_front());
      if (tx_measuring) begin
        round_trip_sum[c] += round_trip;
        round_trip_count[c]++;
        if (round_trip > round_trip_max[c]) round_trip_max[c] = round_trip;
      end
    end
    if (check_switch_rules && !tx_inf_hdr[c] && tx_limit_hdr[c] - tx_used_hdr[c] > 128 * tx_hdr_factor[c] - 1)
      fail($sformatf(
           "switch has %0d %s header credits outstanding, above half the counter",
           tx_limit_hdr[c] - tx_used_hdr[c],
           fc_name(
               fc_class_e'(c)
           )
           ));
    if (check_switch_rules && !tx_inf_data[c] && tx_limit_data[c] - tx_used_data[c] > 2048 * tx_data_factor[c] - 1)
      fail($sformatf(
           "switch has %0d %s data credits outstanding, above half the counter",
           tx_limit_data[c] - tx_used_data[c],
           fc_name(
               fc_class_e'(c)
           )
           ));
    if (check_switch_rules && !scaled && (tx_limit_hdr[c] - tx_used_hdr[c] > 127 || tx_limit_data[c] - tx_used_data[c] > 2047))
      fail($sformatf(
           "switch has more than 127 header or 2,047 data %s credits outstanding without scaling",
           fc_name(
               fc_class_e'(c)
           )
           ));
  endfunction

  // An Ack or Nak that acknowledges a new TLP clears the peer's REPLAY_NUM
  function void ack_sent(bit [11:0] seq);
    if (seq != last_ack_sent) set_replays_in_row(0);
    last_ack_sent = seq;
  endfunction

  // Publish the count to the cover monitor, which judges retrain requests by it
  function void set_replays_in_row(int count);
    pza_cover points;
    peer_replays_in_row = count;
    if (!check_switch_rules) return;
    points = pza_cover::get();
    points.replays_in_row[port] = count;
  endfunction

  // Take phy_retrain_req of the peer once per cycle; a request is a one-cycle pulse
  function void take_retrain(bit level);
    if (level && retrain_level) fail("phy_retrain_req is high for more than one cycle");
    if (level && !retrain_level) begin
      retrain_requests++;
      retrain_cycle.push_back(cycle);
      retrain_replays_in_row.push_back(peer_replays_in_row);
      note($sformatf(
           "peer requests retraining, after %0d replays since the last new Ack", peer_replays_in_row
           ));
    end
    retrain_level = level;
  endfunction

  function void handle_acknak(bit nak, bit [11:0] seq);
    bit [11:0] outstanding = next_tx_seq - 12'd1 - acked_seq;
    bit [11:0] advance = seq - acked_seq;
    if (nak) naks_received++;
    if (advance > outstanding) begin
      if (12'(acked_seq - seq) >= 12'd2048)
        fail($sformatf(
             "%s for seq %03x beyond last sent %03x", nak ? "Nak" : "Ack", seq, next_tx_seq - 12'd1
             ));
      return;
    end
    for (int i = 0; i < int'(advance); i++) begin
      if (replay_buffer.size() == 0) break;
      if (int'(replay_buffer[0].seq) == cut_seq)
        fail($sformatf(
             "%s %03x covers seq %03x, which was cut and not sent again",
             nak ? "Nak" : "Ack",
             seq,
             cut_seq
             ));
      log_resent(replay_buffer[0].seq);
      void'(replay_buffer.pop_front());
      if (replay_index > 0) replay_index--;
    end
    acked_seq = seq;
    if (advance != 0) begin
      replay_num = 0;
      replay_timer_start = replay_buffer.size() > 0 ? cycle : -1;
    end
    if (nak && replay_buffer.size() > 0) begin
      note($sformatf("Nak %03x, replays %0d TLPs", seq, replay_buffer.size()));
      start_replay();
    end
  endfunction

  function void finish_tlp(bit bad_end);
    dw_q_t body;
    bit [11:0] seq;
    bit [31:0] lcrc;
    if (rx_frame.size() < 5) begin
      fail($sformatf("TLP frame of %0d DWs", rx_frame.size()));
      return;
    end
    seq = rx_frame[0][11:0];
    if (trace)
      note($sformatf(
           "received TLP seq %03x, %0d DWs%s", seq, rx_frame.size(), bad_end ? ", bad end" : ""));
    if (rx_frame[0][31:12] != 0)
      fail($sformatf("sequence DW %08x has upper bits set", rx_frame[0]));
    body = rx_frame[1:$-1];
    lcrc = tlp_lcrc(seq, body);
    if (bad_end) begin
      nullified_received++;
      nullified_start_cycle = rx_frame_start;
      if (rx_frame[$] != ~lcrc)
        fail($sformatf("nullified TLP seq %03x without inverted LCRC", seq));
      return;
    end
    if (rx_frame[$] != lcrc) begin
      bad_lcrc_received++;
      if (check_switch_rules)
        fail($sformatf("TLP seq %03x LCRC %08x, expected %08x", seq, rx_frame[$], lcrc));
      if (!nak_scheduled) begin
        nak_scheduled = 1;
        nak_pending   = 1;
      end
      return;
    end
    if (!link_up || dl_state < 2) return;
    if (dl_state == 2) fi2 = 1;

    // Count a replay of the peer where a duplicate breaks the run of sequence numbers
    if (last_rx_seq_valid && seq != 12'(last_rx_seq + 1) && seq != next_rx_seq &&
        12'(next_rx_seq - seq) <= 12'd2048) begin
      peer_replays++;
      peer_replay_cycle.push_back(rx_frame_start);
      set_replays_in_row(peer_replays_in_row + 1);
      note($sformatf(
           "peer replays from seq %03x, replay %0d since the last new Ack", seq, peer_replays_in_row
           ));
    end
    last_rx_seq = seq;
    last_rx_seq_valid = 1;

    if (seq == next_rx_seq) begin
      pza_tlp tlp = new();
      fc_class_e fc_class;
      tlp.unpack(body);
      if (tlp.size_dw() != body.size() || (tlp.has_data() && tlp.payload.size() != (tlp.length == 0 ? 1024 :
                                                                                     int'(tlp.length))))
        fail($sformatf("malformed TLP from the switch: %s", tlp.describe()));
      next_rx_seq++;
      nak_scheduled = 0;
      if (!ack_pending) begin
        ack_pending = 1;
        ack_due = cycle + random_range(ack_delay_min, ack_delay_max);
      end
      fc_class = tlp.fc_class();
      rx_used_hdr[fc_class] += 1;
      rx_used_data[fc_class] += tlp.data_credits();
      if (adv_hdr[fc_class] != 0 && rx_used_hdr[fc_class] > rx_sent_hdr[fc_class])
        fail($sformatf(
             "switch exceeds %s header credits: %0d used, %0d advertised",
             fc_name(
                 fc_class
             ),
             rx_used_hdr[fc_class],
             rx_sent_hdr[fc_class]
             ));
      if (adv_data[fc_class] != 0 && rx_used_data[fc_class] > rx_sent_data[fc_class])
        fail($sformatf(
             "switch exceeds %s data credits: %0d used, %0d advertised",
             fc_name(
                 fc_class
             ),
             rx_used_data[fc_class],
             rx_sent_data[fc_class]
             ));
      if ((adv_hdr[fc_class] != 0 && rx_used_hdr[fc_class] == rx_sent_hdr[fc_class]) ||
          (adv_data[fc_class] != 0 && tlp.data_credits() > 0 && rx_used_data[fc_class] == rx_sent_data[fc_class]))
        credits_used_up[fc_class]++;
      releases.push_back('{due: cycle + random_range(release_delay_min, release_delay_max),
                         fc_class: fc_class, hdr: 1, data: tlp.data_credits()});
      held_hdr[fc_class] += 1;
      held_data[fc_class] += tlp.data_credits();
      if (held_hdr[fc_class] > max_held_hdr[fc_class]) max_held_hdr[fc_class] = held_hdr[fc_class];
      if (held_data[fc_class] > max_held_data[fc_class])
        max_held_data[fc_class] = held_data[fc_class];
      tlp.source_port = port;
      received.push_back(tlp);
      received_cycle.push_back(rx_frame_start);
      tlps_received++;
    end else if (12'(next_rx_seq - seq) <= 12'd2048 && seq != next_rx_seq) begin
      duplicates++;
      if (!ack_pending) begin
        ack_pending = 1;
        ack_due = cycle;
      end
    end else if (!nak_scheduled) begin
      note($sformatf("out-of-sequence TLP %03x, expected %03x", seq, next_rx_seq));
      nak_scheduled = 1;
      nak_pending   = 1;
    end
  endfunction
endclass
