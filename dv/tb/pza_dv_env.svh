// Testbench environment

// Set_Slot_Power_Limit a downstream port sends when its link enters DL_Active (75 W, scale 0)
function automatic pza_tlp slot_power_limit(pza_ref_model model, int p);
  return pza_tlp::message(3'b100, 8'h50, model.bridge_id(p), '{32'h4B00_0000});
endfunction

// PME_TO_Ack gather of the upstream port
class pza_pme_gather;
  bit [8:0] members;
  bit gathering;

  // A PME_Turn_Off whose copies went out on the given ports; 1 when the Ack is due now
  function bit turn_off(bit [8:0] copied);
    members |= copied;
    gathering = 1;
    return settle();
  endfunction

  // A PME_TO_Ack from port p, dropped when p is outside the set
  function bit ack_from(int p);
    members[p] = 0;
    return settle();
  endfunction

  function bit port_down(int p);
    members[p] = 0;
    return settle();
  endfunction

  // An upstream hot reset or DL_Down ends the gather without an answer
  function void upstream_reset();
    members   = 0;
    gathering = 0;
  endfunction

  local function bit settle();
    if (!gathering || members != 0) return 0;
    gathering = 0;
    return 1;
  endfunction
endclass

// Behavioral switch built from the reference model, used to check the testbench without the RTL
class pza_model_switch;
  pza_ref_model model;
  pza_link_partner links[9];
  longint cycle;
  pza_pme_gather gather = new();
  bit [3:0] intx_source[9];
  bit was_up[9];
  bit was_active[9];

  function bit [3:0] wires();
    bit [3:0] state = 0;
    for (int p = 1; p < 9; p++)
    for (int pin = 0; pin < 4; pin++) if (intx_source[p][pin]) state[(pin+p-1)%4] = 1;
    return state;
  endfunction

  // Send Assert_INTx or Deassert_INTx for every wire whose OR changed
  function void send_wire_changes(bit [3:0] previous);
    bit [3:0] after = wires();
    for (int w = 0; w < 4; w++)
    if (previous[w] != after[w])
      links[0].send(pza_tlp::message(
                    3'b100, 8'(after[w] ? 8'h20 + w : 8'h24 + w), model.bridge_id(0), '{}));
  endfunction

  function new(int lane_mode);
    model = new(lane_mode);
    for (int p = 0; p < 9; p++) begin
      links[p] = new($sformatf("model-switch.%0d", p), p, 2 * model.port_width(p));
      links[p].check_switch_rules = 0;
      links[p].max_tlp_starts = 1;
      links[p].max_dllp_starts = 2;
      links[p].dllp_in_beat = 1;
      links[p].pass_blocked = 1;
      links[p].offer_scaled_fc = 1;
      // Advertise the specification's allocation per quad: P and CPL 80 headers
      // and 592 data credits, NP 32 and 16
      links[p].adv_hdr = '{
          20 * model.port_width(p),
          8 * model.port_width(p),
          20 * model.port_width(p)
      };
      links[p].adv_data = '{
          148 * model.port_width(p),
          4 * model.port_width(p),
          148 * model.port_width(p)
      };
      links[p].ack_delay_min = 1;
      links[p].ack_delay_max = 8;
      // Return credits at once
      links[p].release_delay_min = 1;
      links[p].release_delay_max = 1;
    end
  endfunction

  function void step(longint now);
    cycle = now;
    for (int p = 0; p < 9; p++) begin
      links[p].tick(now);
      while (links[p].received.size() > 0) begin
        pza_tlp   tlp = links[p].received.pop_front();
        pza_route route;
        void'(links[p].received_cycle.pop_front());
        route = model.route(p, tlp);
        if (tlp.is_msg() && tlp.msg_code == 8'h19 && route.outcome == OUT_BROADCAST) begin
          bit [8:0] copied = 0;
          for (int e = 1; e < 9; e++) if (model.active(e) && links[e].link_up) copied[e] = 1;
          if (gather.turn_off(copied)) send_gather_ack();
        end
        if (tlp.is_msg() && tlp.msg_code == 8'h1B && p != 0 && gather.ack_from(p))
          send_gather_ack();
        if (tlp.is_msg() && tlp.kind[2:0] == 3'b100 && tlp.msg_code >= 8'h20 && tlp.msg_code <= 8'h27 && p != 0) begin
          bit [3:0] previous = wires();
          intx_source[p][tlp.msg_code[1:0]] = tlp.msg_code[2] == 1'b0;
          send_wire_changes(previous);
        end
        case (route.outcome)
          OUT_PORT: links[route.egress].send(route.forwarded.copy());
          OUT_BROADCAST:
          for (int e = 1; e < 9; e++) if (model.active(e)) links[e].send(route.forwarded.copy());
          OUT_ANSWER: links[p].send(route.answer);
          default: ;
        endcase
      end
      links[p].sent_log.delete();
      if (p == 0 && !links[p].link_up) gather.upstream_reset();
      if (p != 0 && !links[p].link_up && gather.port_down(p)) send_gather_ack();
      if (p != 0 && was_up[p] && !links[p].link_up) begin
        bit [3:0] previous = wires();
        intx_source[p] = 0;
        send_wire_changes(previous);
      end
      if (p != 0 && links[p].active() && !was_active[p]) links[p].send(slot_power_limit(model, p));
      was_active[p] = links[p].active();
      was_up[p] = links[p].link_up;
    end
  endfunction

  function void send_gather_ack();
    links[0].send(pza_tlp::message(3'b101, 8'h1B, model.bridge_id(0), '{}));
  endfunction
endclass

class pza_env;
  int lane_mode;
  longint cycle;
  pza_ref_model model;
  pza_scoreboard scoreboard;
  pza_link_partner partners[9];
  pza_agent agents[9];
  pza_model_switch model_switch;
  pza_vectors vectors;
  event cycle_done;
  int errors;
  int rate_misses[string];  // missed rate checks by name, counted apart from the errors

  // Reset and PHY requests the testbench top carries out
  bit switch_unused;  // the test runs the testbench alone and ignores the switch's outputs
  bit core_reset_request;
  bit apb_reset_request;
  bit hold_link_down[9];  // test keeps a link down
  bit hot_reset[9];  // PHY signals hot reset on the port and holds its link down
  bit hold_tx_ready[9];  // PHY holds transmit ready low, so the switch's TLPs to the port wait
  int relink_delay = 40;
  int link_drops[9];
  bit link_disable_requested[9];  // phy_link_disable_req and phy_hot_reset_req of the port
  bit hot_reset_requested[9];
  longint link_disable_rise[9];  // last cycle phy_link_disable_req of the port rose
  int phy_down_delay[9];  // cycles the PHY keeps a link up after the switch asks to drop it
  int trained_lanes[9];  // width and rate the PHY reports, set before the link comes up
  int trained_rate[9];
  int outputs_high_in_reset;  // cycles with rst_n asserted and a clk-domain output high
  string phase;  // case under way, named in every error

  bit partner_was_active[9];

  // Partner state of the previous cycle, for the cover points
  pza_cover points;
  int seen_naks_received[9];
  int seen_naks_sent[9];
  int seen_replays[9];
  int seen_duplicates[9];
  int seen_nullified[9];
  int seen_used_up[9][3];
  longint seen_bad_start[9];
  longint seen_credit_limit[9][3];
  longint last_nak_sent[9];
  longint last_credit_update[9][3];
  longint room_before_update[9][3];
  longint seen_header_limit[9][3];
  longint header_room_before_update[9][3];
  bit seen_link_up[9];
  bit seen_drop_now[9];
  bit seen_disable_request[9];
  bit seen_hot_reset_request[9];
  bit seen_apb_reset;
  bit reset_mid_traffic;
  longint reset_end_cycle = -1;
  cover_reset_e reset_ending;
  bit reset_pending[9];
  cover_reset_e port_reset_kind[9];
  int down_mid_tlp[9];  // port-down samples of each port with a TLP on its wire
  int down_tracked[9];  // and with requests to it tracked

  // Hot-plug sideband, driven and sampled by the testbench top (index p - 1)
  bit [7:0] hp_presence;
  bit [7:0] hp_attention_button;
  bit [7:0] hp_power_fault;
  bit [7:0] hp_power_enable;
  bit [7:0][1:0] hp_attention_led;
  bit [7:0][1:0] hp_power_led;
  bit mgmt_irq;

  // Latency records of delivered TLPs
  longint latency_first[$];
  longint latency_ingress_last[$];
  longint latency_egress_first[$];
  pza_tlp latency_tlp[$];
  bit record_latency;
  pza_latency_split latency_split;

  // Delivered TLPs kept per egress for tests that look at their order
  bit keep_received[9];
  pza_tlp kept[9][$];

  function new(int mode, string vector_dir, bit use_model_switch);
    int widths[9];
    lane_mode = mode > 2 ? 2 : mode;
    model = new(lane_mode);
    for (int p = 0; p < 9; p++) begin
      widths[p] = model.port_width(p);
      trained_lanes[p] = model.port_width(p);
      trained_rate[p] = 5;
    end
    latency_split = new(widths);
    scoreboard = new(model);
    vectors = new(vector_dir);
    points = pza_cover::get();
    for (int p = 0; p < 9; p++) begin
      seen_bad_start[p] = -1;
      last_nak_sent[p]  = -1;
      for (int c = 0; c < 3; c++) last_credit_update[p][c] = -1;
    end
    for (int p = 0; p < 9; p++) begin
      partners[p] = new(p == 0 ? "root" : $sformatf("endpoint%0d", p), p, 2 * model.port_width(p));
      partners[p].offer_scaled_fc = $test$plusargs("scaled_fc");
      partners[p].trace = $test$plusargs("trace_links");
      agents[p] =
          new(p == 0 ? "root-agent" : $sformatf("endpoint%0d-agent", p), p, partners[p], p == 0);
    end
    if (use_model_switch) model_switch = new(lane_mode);
  endfunction

  function void fail(string text);
    errors++;
    // Print the first errors only, so a broken stream cannot flood the log
    if (errors <= 40 && phase != "") $display("[%0d] env ERROR in %s: %s", cycle, phase, text);
    else if (errors <= 40) $display("[%0d] env ERROR %s", cycle, text);
    else if (errors == 41)
      $display("[%0d] further errors of this checker are counted, not printed", cycle);
  endfunction

  // Compare a measured share with its target and print both. A miss is counted under the check's
  // name and never as an error, so the closing line can tell a run that missed only its rates.
  function void check_rate(string check, string what, real measured, real target);
    bit missed = measured < target;
    $display("[%0d] rate %s (%s): %0.1f%%, target %0.1f%%, %s", cycle, check, what,
             100.0 * measured, 100.0 * target, missed ? "missed" : "met");
    if (missed) rate_misses[check]++;
  endfunction

  // Advance every model by one cycle
  function void step(longint now);
    cycle = now;
    scoreboard.cycle = now;
    for (int p = 0; p < 9; p++) begin
      if (!model.active(p)) continue;
      partners[p].tick(now);
      agents[p].cycle = now;
      // The port sends Set_Slot_Power_Limit on entering DL_Active, which may come before the partner's own
      if (p != 0 && partners[p].link_up && partners[p].dl_state >= 2 && partners[p].dl_state != 4 &&
          !partner_was_active[p])
        scoreboard.expect_switch_message(p, slot_power_limit(model, p));
      partner_was_active[p] = partners[p].link_up && partners[p].dl_state >= 2 && partners[p].dl_state != 4;
      take_sent(p);
      take_received(p);
      watch_partner(p);
    end
    watch_resets();
    if (model_switch != null) model_switch.step(now);
    latency_split.collect();
  endfunction

  // Hand the TLPs partner p sent to the scoreboard
  function void take_sent(int p);
    while (partners[p].sent_log.size() > 0) begin
      pza_tlp   sent = partners[p].sent_log.pop_front();
      pza_route route = scoreboard.on_sent(p, sent);
      if (route.outcome == OUT_PORT && sent.has_data() && sent.payload.size() >= 16)
        points.sample_forwarding(trained_lanes[p], rate_weight(trained_rate[p]),
                                 trained_lanes[route.egress], rate_weight(trained_rate[route.egress]
                                 ));
      if (route.outcome == OUT_PORT)
        latency_split.arrived(p, route.egress, int'(route.forwarded.fc_class()), sent);
      else if (route.outcome == OUT_BROADCAST)
        for (int e = 1; e < 9; e++)
        if (model.active(e)) latency_split.arrived(p, e, int'(route.forwarded.fc_class()), sent);
    end
  endfunction

  // Check the TLPs partner p received and pass them to its agent
  function void take_received(int p);
    while (partners[p].received.size() > 0) begin
      pza_tlp tlp = partners[p].received.pop_front();
      longint start = partners[p].received_cycle.pop_front();
      if (record_latency) begin
        latency_first.push_back(0);
        latency_ingress_last.push_back(0);
        latency_egress_first.push_back(start);
        latency_tlp.push_back(tlp);
      end
      scoreboard.on_received(p, tlp);
      cover_credits(p, tlp);
      if (keep_received[p]) kept[p].push_back(tlp);
      agents[p].handle(tlp);

      // A request completed in full can no longer be answered by a port that went down, and
      // its tag may be used again
      if (tlp.is_cpl() && !agents[p].outstanding.exists(int'(tlp.tag)))
        drop_optional_answer(p, tlp.requester_id, tlp.tag);
    end
  endfunction

  // Lane rate in units of 0.5 GT/s, from the rate code of phy_link_rate
  static function int rate_weight(int rate);
    case (rate)
      1: return 5;
      2: return 10;
      3: return 16;
      4: return 32;
      default: return 64;
    endcase
  endfunction

  // Credit cases of the class of a TLP the switch sent to partner p
  function void cover_credits(int p, pza_tlp tlp);
    fc_class_e fc_class = tlp.fc_class();
    pza_link_partner partner = partners[p];
    if (partner.adv_hdr[fc_class] == 0) points.sample_credit(fc_class, CREDIT_INFINITE);
    if (partner.scaled) points.sample_credit(fc_class, CREDIT_SCALED);

    // A TLP that the credits before the last UpdateFC could not take, sent soon after it
    if (last_credit_update[p][fc_class] >= 0 && cycle - last_credit_update[p][fc_class] < 64 &&
        (partner.adv_data[fc_class] != 0 && room_before_update[p][fc_class] < tlp.data_credits() ||
         partner.adv_hdr[fc_class] != 0 && header_room_before_update[p][fc_class] < 1))
      points.sample_credit(fc_class, CREDIT_HELD_UNTIL_RETURN);
  endfunction

  // Link events of partner p since the last cycle
  function void watch_partner(int p);
    pza_link_partner partner = partners[p];
    bit starved = 0;
    bit at_wrap;
    bit down_now;
    bit disable_now = link_disable_requested[p] && !seen_disable_request[p];
    bit hot_reset_now = hot_reset_requested[p] && !seen_hot_reset_request[p];
    for (int c = 0; c < 3; c++) if (!partner.class_fits(fc_class_e'(c), 1, 0)) starved = 1;
    points.port_ack_delay[p] = partner.ack_delay_max;

    // Nak from the switch, with the TLPs behind the bad one out of sequence
    if (partner.naks_received != seen_naks_received[p]) begin
      at_wrap = partner.acked_seq >= 12'hFFC || partner.acked_seq <= 12'h002;
      points.sample_replay(REPLAY_NAK, partner.ack_delay_max);
      points.sample_error(ERROR_KIND_BAD_TLP);
      if (at_wrap && starved)
        points.sample_replay(REPLAY_NAK_AT_WRAP_STARVED, partner.ack_delay_max);
      if (partner.replay_buffer.size() > 1)
        points.sample_replay(REPLAY_OUT_OF_SEQUENCE, partner.ack_delay_max);
    end else if (partner.replays != seen_replays[p]) begin
      points.sample_replay(REPLAY_PARTNER_TIMER, partner.ack_delay_max);
    end

    // Nak from the partner, at the wrap while it withholds credits
    if (partner.naks_sent != seen_naks_sent[p]) begin
      bit withheld = partner.hold_release[0] || partner.hold_release[1] || partner.hold_release[2];
      at_wrap = partner.next_rx_seq >= 12'hFFD || partner.next_rx_seq <= 12'h001;
      last_nak_sent[p] = cycle;
      points.sample_replay(REPLAY_NAK, partner.ack_delay_max);
      if (at_wrap && withheld)
        points.sample_replay(REPLAY_NAK_AT_WRAP_STARVED, partner.ack_delay_max);
    end

    // Duplicates from a replay of the switch; without a recent Nak its timer ran out
    if (partner.duplicates != seen_duplicates[p]) begin
      points.sample_replay(REPLAY_DUPLICATE, partner.ack_delay_max);
      if (last_nak_sent[p] < 0 || cycle - last_nak_sent[p] > int'(partner.ack_delay_max) + 200) begin
        points.sample_replay(REPLAY_SWITCH_TIMER, partner.ack_delay_max);
        points.sample_error(ERROR_KIND_REPLAY_TIMEOUT);
      end
    end

    // Bad ends on both sides of a crossing
    if (partner.bad_end_cycle != seen_bad_start[p] && partner.bad_end_cycle >= 0)
      points.sample_ending(ENDING_SOURCE_BAD);
    if (partner.drop_link_now && !seen_drop_now[p]) points.sample_ending(ENDING_SOURCE_LINK_LOST);
    if (partner.nullified_received != seen_nullified[p])
      points.sample_ending(ENDING_NULLIFIED_AT_EGRESS);

    // Credits used up, and the room each class had before its limit last grew
    for (int c = 0; c < 3; c++) begin
      if (partner.credits_used_up[c] != seen_used_up[p][c])
        points.sample_credit(fc_class_e'(c), CREDIT_EXHAUSTED);
      if ((partner.rx_sent_data[c] > seen_credit_limit[p][c] && seen_credit_limit[p][c] > 0 ||
           partner.rx_sent_hdr[c] > seen_header_limit[p][c] && seen_header_limit[p][c] > 0) &&
          partner.link_up) begin
        last_credit_update[p][c] = cycle;
        room_before_update[p][c] = seen_credit_limit[p][c] - partner.rx_used_data[c];
        header_room_before_update[p][c] = seen_header_limit[p][c] - partner.rx_used_hdr[c];
      end
      seen_used_up[p][c] = partner.credits_used_up[c];
      seen_credit_limit[p][c] = partner.rx_sent_data[c];
      seen_header_limit[p][c] = partner.rx_sent_hdr[c];
    end

    // Sample port-down requests of the switch here and link loss where the PHY drops the link
    down_now = seen_link_up[p] && !partner.link_up && !link_disable_requested[p] &&
        !hot_reset_requested[p] && !core_reset_request;
    if (p != 0 && (disable_now || hot_reset_now)) cover_port_down(p);

    // Link resets, ended when the partner is DL_Active again
    if ((down_now || disable_now || hot_reset_now) && !reset_pending[p]) begin
      reset_pending[p] = 1;
      port_reset_kind[p] = p == 0 ? (hot_reset[0] ? RESET_UPSTREAM_HOT : RESET_UPSTREAM_LINK) :
          hot_reset_now ? RESET_DOWNSTREAM_HOT : disable_now ? RESET_DOWNSTREAM_DISABLE :
          RESET_DOWNSTREAM_LINK;
      if (scoreboard.outstanding() > 0)
        points.sample_reset(port_reset_kind[p], AFTER_MID_TRAFFIC, lane_mode);
    end
    if (reset_pending[p] && partner.active() && !core_reset_request) begin
      reset_pending[p] = 0;
      if (partner.queued_at_active > 0)
        points.sample_reset(port_reset_kind[p], AFTER_FIRST_CYCLE_ACCESS, lane_mode);
    end

    seen_naks_received[p] = partner.naks_received;
    seen_naks_sent[p] = partner.naks_sent;
    seen_replays[p] = partner.replays;
    seen_duplicates[p] = partner.duplicates;
    seen_nullified[p] = partner.nullified_received;
    seen_bad_start[p] = partner.bad_end_cycle;
    seen_link_up[p] = partner.link_up;
    seen_drop_now[p] = partner.drop_link_now;
    seen_disable_request[p] = link_disable_requested[p];
    seen_hot_reset_request[p] = hot_reset_requested[p];
  endfunction

  // APB resets in mid-traffic. The monitor reports the first access after core and APB resets.
  function void watch_resets();
    if (apb_reset_request && !seen_apb_reset && scoreboard.outstanding() > 0)
      points.sample_reset(RESET_APB, AFTER_MID_TRAFFIC, lane_mode);
    seen_apb_reset = apb_reset_request;
  endfunction

  function void drop_optional_answer(int p, bit [15:0] requester, bit [9:0] tag);
    string key = scoreboard.answer_key(p, requester, tag);
    if (scoreboard.answers.exists(key) && scoreboard.answers[key].optional)
      scoreboard.answers.delete(key);
  endfunction

  // Cause of a downstream port going down, with the TLP on its wire and the requests it holds
  function void cover_port_down(int p);
    bit cut_through = partners[p].tlp_open || partners[p].in_tlp;
    bit tracked = 0;
    cover_down_e cause = DOWN_LINK_LOST;
    foreach (scoreboard.delivered_np[key])
    if (scoreboard.delivered_np[key].egress == p) tracked = 1;

    // Count requests already handed to the tracker answers too, because a test hands them over
    // before its containment trigger reaches the switch
    if (scoreboard.port_uncertain[p] && scoreboard.tracker_holds(p)) tracked = 1;
    if (hot_reset_requested[p]) cause = DOWN_SECONDARY_BUS_RESET;
    else if (link_disable_requested[p])
      cause = model.bridge[p].link_disable() ? DOWN_LINK_DISABLE : DOWN_CONTAINMENT;
    points.sample_port_down(cause, cut_through, tracked);
    down_mid_tlp[p] += int'(cut_through);
    down_tracked[p] += int'(tracked);
    if (cause == DOWN_LINK_LOST && !hold_link_down[p])
      points.sample_error(ERROR_KIND_SURPRISE_DOWN);
  endfunction

  // The PHY drops the link of port p: the scoreboard learns what may be lost and the device resets
  function void link_dropped(int p);
    pza_tlp unacked[$];
    if (!partners[p].link_up) return;

    // Sample the port-down case and an upstream reset first, because the drop clears the wire
    // state and the expectations
    if (p != 0 && !core_reset_request) cover_port_down(p);
    if (p == 0 && scoreboard.outstanding() > 0)
      points.sample_reset(hot_reset[0] ? RESET_UPSTREAM_HOT : RESET_UPSTREAM_LINK,
                          AFTER_MID_TRAFFIC, lane_mode);

    // Check what the partner took before the drop against the expectations as they stood
    take_received(p);
    partners[p].unacknowledged(unacked);
    link_drops[p]++;
    scoreboard.port_down(p, unacked);
    if (p == 0) upstream_reset();
    partners[p].set_link(0);
    partners[p].tx_queue.delete();
    agents[p].outstanding.delete();
    agents[p].remaining_bytes.delete();
    agents[p].held_answers.delete();
  endfunction

  // Nothing bound for port 0 from before an upstream DL_Down or hot reset may reach the root,
  // and the ingress of port 0 may drop what it had acknowledged. Run again while the downstream
  // ports go down, since their handling can add answers toward port 0.
  function void upstream_reset();
    string keys[$];

    // Remove expectations at port 0 and make requests from port 0 optional without an answer
    foreach (scoreboard.by_key[key]) keys.push_back(key);
    foreach (keys[i]) begin
      pza_expect item;
      if (!scoreboard.by_key.exists(keys[i])) continue;
      item = scoreboard.by_key[keys[i]];
      if (item.egress == 0) begin
        scoreboard.withdraw(item);
        if (item.alternative != null) item.alternative.optional = 1;
      end else if (item.ingress == 0) begin
        if (!item.optional) scoreboard.make_optional(item);
        if (item.alternative != null) begin
          scoreboard.withdraw(item.alternative);
          item.alternative = null;
        end
      end
    end

    // Drop every answer toward port 0 and every request of port 0 a tracker could still answer
    keys.delete();
    foreach (scoreboard.answers[key]) if (scoreboard.answers[key].egress == 0) keys.push_back(key);
    foreach (keys[i]) scoreboard.answers.delete(keys[i]);
    keys.delete();
    foreach (scoreboard.delivered_np[key])
    if (scoreboard.delivered_np[key].ingress == 0) keys.push_back(key);
    foreach (keys[i]) scoreboard.delivered_np.delete(keys[i]);
    keys.delete();
    foreach (scoreboard.completed_np[key])
    if (scoreboard.completed_np[key].ingress == 0) keys.push_back(key);
    foreach (keys[i]) scoreboard.completed_np.delete(keys[i]);
  endfunction

  // Core reset: every link drops and the switch forgets everything, so the checkers start again.
  // What the partners sent or took up to now belongs to the old session and is checked there.
  function void core_reset_begin();
    for (int p = 0; p < 9; p++) begin
      if (!model.active(p)) continue;
      take_sent(p);
      take_received(p);
    end
    if (scoreboard.outstanding() > 0) points.sample_reset(RESET_CORE, AFTER_MID_TRAFFIC, lane_mode);
    for (int p = 0; p < 9; p++) begin
      partners[p].set_link(0);
      partners[p].tx_queue.delete();
      agents[p].outstanding.delete();
      agents[p].remaining_bytes.delete();
      agents[p].held_answers.delete();
      agents[p].completions.delete();
    end
    errors += scoreboard.errors;
    model.reset();
    scoreboard = new(model);
    core_reset_request = 1;
  endfunction

  // Treat port p as certain again once it is back up and settled
  function void port_settled(int p);
    if (p == 0) upstream_reset();
    scoreboard.port_uncertain[p] = 0;
    scoreboard.forget_tracker(p);
    model.port_down[p] = 0;
  endfunction

  function bit quiet();
    for (int p = 0; p < 9; p++) if (model.active(p) && !partners[p].idle()) return 0;
    return scoreboard.outstanding() == 0;
  endfunction

  function int total_errors();
    int sum = errors + scoreboard.errors + vectors.errors;
    for (int p = 0; p < 9; p++) sum += partners[p].errors + agents[p].errors;
    if (model_switch != null) for (int p = 0; p < 9; p++) sum += model_switch.links[p].errors;
    return sum;
  endfunction

  task wait_cycles(int count);
    repeat (count) @(cycle_done);
  endtask

  // Wait until every active link is DL_Active
  task wait_link_active(int limit);
    int waited = 0;
    forever begin
      bit all = 1;
      for (int p = 0; p < 9; p++) if (model.active(p) && !partners[p].active()) all = 0;
      if (all) break;
      if (waited++ > limit) begin
        fail("links did not reach DL_Active");
        for (int p = 0; p < 9; p++)
        if (model.active(p))
          $display(
              "  port %0d dl_state %0d, switch requests link disable %0b, hot reset %0b",
              p,
              partners[p].dl_state,
              link_disable_requested[p],
              hot_reset_requested[p]
          );
        break;
      end
      @(cycle_done);
    end
  endtask

  // InitFC of the switch advertises each class's whole allocation for the
  // port width, capped at 127 headers and 2,047 data credits without Scaled
  // Flow Control (per quad: P and CPL 80 and 592, NP 32 and 16)
  function void check_initfc();
    for (int p = 0; p < 9; p++) begin
      int quads;
      int expect_hdr[3], expect_data[3];
      if (!model.active(p) || !partners[p].active()) continue;
      quads = model.port_width(p) / 4;
      expect_hdr = '{80 * quads, 32 * quads, 80 * quads};
      expect_data = '{592 * quads, 16 * quads, 592 * quads};
      for (int c = 0; c < 3; c++) begin
        if (!partners[p].scaled && expect_hdr[c] > 127) expect_hdr[c] = 127;
        if (!partners[p].scaled && expect_data[c] > 2047) expect_data[c] = 2047;
        if (partners[p].peer_init_hdr[c] != expect_hdr[c] ||
            partners[p].peer_init_data[c] != expect_data[c])
          fail($sformatf(
               "port %0d InitFC %s advertises %0d headers and %0d data credits, expected %0d and %0d",
               p,
               fc_name(
                   fc_class_e'(c)
               ),
               partners[p].peer_init_hdr[c],
               partners[p].peer_init_data[c],
               expect_hdr[c],
               expect_data[c]
               ));
      end
    end
  endfunction

  // Wait until nothing is outstanding anywhere
  task drain(int limit);
    int waited = 0;
    while (!quiet() && waited < limit) begin
      waited++;
      @(cycle_done);
    end
    if (!quiet()) begin
      fail($sformatf(
           "not quiet after %0d cycles of drain, %0d expectations outstanding",
           limit,
           scoreboard.outstanding()
           ));
      for (int p = 0; p < 9; p++)
      if (model.active(p))
        $display(
            "  port %0d: %0d to send, %0d unacknowledged, %0d on the wire, dl_state %0d",
            p,
            partners[p].tx_queue.size(),
            partners[p].replay_buffer.size(),
            partners[p].wire_queue.size(),
            partners[p].dl_state
        );
      show_outstanding(5);
    end
  endtask

  // Print the first expectations the scoreboard still waits for
  function void show_outstanding(int limit);
    int shown = 0;
    foreach (scoreboard.by_key[key]) begin
      pza_expect item = scoreboard.by_key[key];
      if (item.optional || item.alternative != null || shown >= limit) continue;
      $display("  expected at port %0d from port %0d: %s", item.egress, item.ingress,
               item.source.describe());
      shown++;
    end
    foreach (scoreboard.answers[key]) begin
      pza_expect item = scoreboard.answers[key];
      if (item.optional || shown >= limit) continue;
      $display("  answer expected at port %0d to %s (%s)", item.egress, item.source.describe(),
               item.reason);
      shown++;
    end
    foreach (scoreboard.switch_messages[egress])
    if (scoreboard.switch_messages[egress].size() > 0 && shown < limit) begin
      $display("  %0d messages of the switch expected at port %0d",
               scoreboard.switch_messages[egress].size(), egress);
      shown++;
    end
  endfunction

  // Wait for the completion of one request from an agent
  task wait_completion(pza_agent agent, pza_tlp request, int limit, output pza_tlp completion);
    int waited = 0;
    completion = null;
    while (waited < limit) begin
      foreach (agent.completions[i])
      if (agent.completions[i].tag == request.tag) begin
        completion = agent.completions[i];
        agent.completions.delete(i);
        return;
      end
      waited++;
      @(cycle_done);
    end
    fail($sformatf("no completion for %s within %0d cycles", request.describe(), limit));
  endtask

  // Finish a test with its closing line
  function int finish(string test_name);
    int sum;
    string missed = "";
    scoreboard.final_check();
    for (int p = 0; p < 9; p++)
    if (model.active(p))
      $display(
          "[%0d] port %0d: sent %0d, received %0d TLPs, %0d DLLPs, %0d Naks sent, %0d received, %0d replays, %0d duplicates",
          cycle,
          p,
          partners[p].tlps_sent,
          partners[p].tlps_received,
          partners[p].dllps_received,
          partners[p].naks_sent,
          partners[p].naks_received,
          partners[p].replays,
          partners[p].duplicates
      );
    for (int p = 0; p < 9; p++)
    if (model.active(p) && agents[p].outstanding.num() > 0)
      fail($sformatf(
           "%s has %0d requests without completion", agents[p].name, agents[p].outstanding.num()));
    sum = total_errors();

    // Name the missed rate checks
    foreach (rate_misses[check]) begin
      $display("[%0d] rate %s missed %0d times", cycle, check, rate_misses[check]);
      missed = {missed, missed == "" ? "" : " ", check};
    end

    // Close with PASS, a rate miss alone, or FAIL on any error
    if (sum == 0 && missed == "") $display("PASS: %s", test_name);
    else if (sum == 0) $display("RATE MISS: %s (%s)", test_name, missed);
    else $display("FAIL: %s (%0d errors)", test_name, sum);
    return sum;
  endfunction
endclass
