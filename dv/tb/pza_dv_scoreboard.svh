// Scoreboard of the three invariants

`include "pza_dv_cover.svh"

class pza_expect;
  int ingress;
  int egress;
  longint order;
  pza_tlp source;
  pza_tlp expected;
  bit is_answer;
  bit [31:0] data_unknown;
  string reason;
  longint sent_cycle;
  bit delivered;
  bit optional;  // may be lost because its port went down
  pza_expect alternative;  // the other acceptable outcome of a request to a port going down
  bit [15:0] alternative_ids[$];  // completer IDs allowed for the alternative answer
  int tracker_port = -1;  // downstream port whose tracker may answer the request
  bit [18:0] owed[$];  // Byte Count and Lower Address still owed after each partial completion
  bit [18:0] owed_allowed[$];  // Byte Count and Lower Address a tracker answer may carry
endclass

class pza_scoreboard;
  pza_ref_model model;
  longint cycle;
  int errors;
  longint next_order;
  bit check_completer_id = 1;
  bit port_uncertain[9];  // port going down or coming back, so its TLPs may be lost or answered
  longint upstream_reset_order = -1;  // root requests recorded before it get no answer
  longint last_port_down_cycle = -1;
  bit intx_checked;  // INTx messages at the root are checked against the wire model
  bit require_tracker_answers;  // a request a down port took must get its completer abort

  // Pending expectations by egress and content key, and per stream in order
  pza_expect by_key[string];
  pza_expect answers[string];
  pza_expect stream[9][9][$];

  // Cover points: TLP kind by ingress, egress and outcome
  int covered[string];

  function string kind_name(pza_tlp tlp);
    if (tlp.is_cpl()) return tlp.has_data() ? "CplD" : "Cpl";
    if (tlp.is_msg()) return "Msg";
    if (tlp.is_cfg()) return tlp.kind[0] ? "Cfg1" : "Cfg0";
    if (tlp.is_io()) return tlp.has_data() ? "IOWr" : "IORd";
    return tlp.has_data() ? "MWr" : "MRd";
  endfunction

  function void cover_route(int ingress, pza_tlp tlp, pza_route route);
    string egress = route.outcome == OUT_PORT ? $sformatf(
        "%0d", route.egress
    ) : route.outcome == OUT_BROADCAST ? "all" :
        route.outcome == OUT_ANSWER ? "answer" : route.outcome == OUT_DROPPED ? "drop" : "consumed";
    covered[$sformatf("%s %0d>%s", kind_name(tlp), ingress, egress)]++;
  endfunction

  // Requests delivered to a downstream port and not yet completed there
  pza_expect delivered_np[string];
  pza_expect completed_np[string];  // delivered requests whose last completion the port has sent

  // Results
  int accepted;
  int delivered;
  int answered;
  int dropped;
  int consumed;
  int ordering_checks;
  int legal_passes;
  int passes_by_rule[string];
  pza_route last_route;

  function new(pza_ref_model ref_model);
    model = ref_model;
  endfunction

  function void fail(string text);
    errors++;
    // Print the first errors only, so a broken stream cannot flood the log
    if (errors <= 40) $display("[%0d] scoreboard ERROR %s", cycle, text);
    else if (errors == 41)
      $display("[%0d] further errors of this checker are counted, not printed", cycle);
  endfunction

  function string content_key(int egress, pza_tlp tlp);
    return $sformatf("%0d:%s", egress, tlp.key());
  endfunction

  function string answer_key(int egress, bit [15:0] requester, bit [9:0] tag);
    return $sformatf("%0d:%04x:%03x", egress, requester, tag);
  endfunction

  function void add(int ingress, int egress, pza_tlp source, pza_tlp expected, bit is_answer,
                    bit [31:0] unknown, string reason);
    pza_expect item = new();
    string key;
    item.ingress = ingress;
    item.egress = egress;
    item.order = next_order++;
    item.sent_cycle = cycle;
    item.source = source;
    item.expected = expected;
    item.is_answer = is_answer;
    item.data_unknown = unknown;
    item.reason = reason;
    if (is_answer) begin
      key = answer_key(egress, expected.requester_id, expected.tag);
      // An optional answer to an earlier request with this tag is stale once the tag is reused
      if (answers.exists(key) && !answers[key].optional)
        fail($sformatf("two answers pending for %s", key));
      answers[key] = item;
    end else begin
      key = content_key(egress, expected);
      if (by_key.exists(key))
        fail($sformatf("testbench sent identical TLPs %s", source.describe()));
      by_key[key] = item;
    end
    if (!is_answer) stream[ingress][egress].push_back(item);
  endfunction

  // Record a TLP accepted from a partner and what the model expects of it
  function pza_route on_sent(int ingress, pza_tlp tlp);
    pza_route route = model.route(ingress, tlp);
    last_route = route;
    accepted++;
    cover_route(ingress, tlp, route);
    pza_cover::get().sample_route(tlp, route);
    if (ingress != 0 && pza_intx_wires::is_intx(tlp)) model.intx.device_message(ingress, tlp);
    if (tlp.is_cfg() && tlp.has_data() && route.outcome == OUT_ANSWER) cover_config_write(route);
    if (ingress != 0 && tlp.is_cpl()) begin
      string key = answer_key(ingress, tlp.requester_id, tlp.tag);
      int bytes = 4 * tlp.payload.size() - int'(tlp.lower_address[1:0]);
      int count = tlp.byte_count == 0 ? 4096 : int'(tlp.byte_count);
      bit last = tlp.status != 0 || !tlp.has_data() || count <= bytes;
      if (last && delivered_np.exists(key)) begin
        completed_np[key] = delivered_np[key];
        delivered_np.delete(key);
      end

      // Note what a read still owes after a completion that is not its last
      if (!last && delivered_np.exists(key))
        delivered_np[key].owed.push_back({12'(count - bytes), 7'(int'(tlp.lower_address) + bytes)});
    end
    case (route.outcome)
      OUT_PORT: begin
        add(ingress, route.egress, tlp, route.forwarded, 0, 0, route.reason);
        if (port_uncertain[route.egress])
          make_optional(by_key[content_key(route.egress, route.forwarded)]);
      end
      OUT_BROADCAST:
      for (int p = 1; p < 9; p++)
      if (model.active(p)) begin
        add(ingress, p, tlp, route.forwarded, 0, 0, route.reason);
        if (port_uncertain[p]) make_optional(by_key[content_key(p, route.forwarded)]);
      end
      OUT_ANSWER: add(ingress, ingress, tlp, route.answer, 1, route.answer_unknown, route.reason);
      OUT_DROPPED: dropped++;
      default: consumed++;
    endcase
    return route;
  endfunction

  // Match a TLP delivered to a partner
  function void on_received(int egress, pza_tlp tlp);
    string key = content_key(egress, tlp);
    pza_expect item;
    if (egress == 0 && tlp.is_msg() && tlp.msg_code >= 8'h20 && tlp.msg_code <= 8'h27)
      cover_intx(tlp);
    if (intx_checked && egress == 0 && pza_intx_wires::is_intx(tlp)) begin
      string text = model.intx.root_message(tlp);
      if (text != "") fail(text);
      answered++;
      return;
    end
    if (by_key.exists(key)) begin
      item = by_key[key];
      by_key.delete(key);
      delivered++;
      withdraw(item.alternative);
    end else if (tlp.is_cpl() && answers.exists(
            answer_key(egress, tlp.requester_id, tlp.tag)
        )) begin
      key  = answer_key(egress, tlp.requester_id, tlp.tag);
      item = answers[key];
      answers.delete(key);
      compare_answer(item, tlp);
      if (item.alternative_ids.size() > 0) pza_cover::get().sample_down_answer(item.source, tlp);
      answered++;
      withdraw(item.alternative);
    end else if (match_switch_message(egress, tlp)) begin
      return;
    end else begin
      fail($sformatf(
           "port %0d received a TLP the model does not expect there: %s", egress, tlp.describe()));
      return;
    end
    if (!item.is_answer) check_order(item, tlp);
    item.delivered = 1;
    if (!item.is_answer && egress != 0 && !item.source.is_posted() && !item.source.is_cpl())
      delivered_np[answer_key(egress, item.source.requester_id, item.source.tag)] = item;
  endfunction

  // Remove the other outcome once one outcome of a request has happened
  function void withdraw(pza_expect item);
    string key;
    if (item == null) return;
    if (item.is_answer)
      key = answer_key(item.egress, item.expected.requester_id, item.expected.tag);
    else key = content_key(item.egress, item.expected);
    if (item.is_answer && answers.exists(key) && answers[key] == item) answers.delete(key);
    if (!item.is_answer && by_key.exists(key) && by_key[key] == item) by_key.delete(key);
    foreach (stream[item.ingress][item.egress][i])
    if (stream[item.ingress][item.egress][i] == item) begin
      stream[item.ingress][item.egress].delete(i);
      break;
    end
  endfunction

  // A TLP toward a port going down may be lost; a request may instead be answered UR or CA
  function void make_optional(pza_expect item);
    pza_expect answer;
    if (item == null || item.optional) return;
    item.optional = 1;
    foreach (stream[item.ingress][item.egress][i])
    if (stream[item.ingress][item.egress][i] == item) begin
      stream[item.ingress][item.egress].delete(i);
      break;
    end
    if (item.source.is_posted() || item.source.is_cpl() || stale_root_request(item)) return;
    answer = new();
    answer.ingress = item.ingress;
    answer.egress = item.ingress;
    answer.order = next_order++;
    answer.source = item.source;
    answer.expected = model.make_answer(item.source, item.ingress, 3'b001);
    answer.is_answer = 1;
    answer.reason = $sformatf("port %0d went down", item.egress);
    answer.alternative = item;
    answer.alternative_ids.push_back(model.bridge_id(item.ingress));
    answer.alternative_ids.push_back(model.bridge_id(item.egress));
    item.alternative = answer;
    answers[answer_key(item.ingress, item.source.requester_id, item.source.tag)] = answer;
  endfunction

  // Called when port p goes down: its pending TLPs, and unacknowledged TLPs from it, may be lost
  function void port_down(int p, pza_tlp unacknowledged[$]);
    pza_expect pending[$];
    int unsure[string];
    port_uncertain[p] = 1;
    last_port_down_cycle = cycle;
    if (p == 0) model.intx.upstream_reset();
    else model.intx.port_down(p);
    if (switch_messages.exists(p)) switch_messages[p].delete();
    foreach (by_key[key])
    if (by_key[key].egress == p || by_key[key].ingress == p && is_in(
            by_key[key].source, unacknowledged
        ))
      pending.push_back(by_key[key]);
    foreach (answers[key]) if (answers[key].egress == p) pending.push_back(answers[key]);
    foreach (pending[i]) begin
      if (pending[i].is_answer) pending[i].optional = 1;
      else make_optional(pending[i]);
    end

    // Count the completions of each request that the switch may not have taken
    foreach (unacknowledged[i])
    if (unacknowledged[i].is_cpl()) begin
      string key = answer_key(p, unacknowledged[i].requester_id, unacknowledged[i].tag);
      if (unsure.exists(key)) unsure[key]++;
      else unsure[key] = 1;
    end

    // Requests the port took and has not completed may get a completer-abort answer
    foreach (delivered_np[key])
    if (delivered_np[key].egress == p) begin
      expect_tracker_answer(delivered_np[key], p, unsure.exists(key) ? unsure[key] : 0);
      delivered_np.delete(key);
    end

    // So may requests whose last completion the switch had not acknowledged
    foreach (unacknowledged[i])
    if (unacknowledged[i].is_cpl()) begin
      string key = answer_key(p, unacknowledged[i].requester_id, unacknowledged[i].tag);
      if (completed_np.exists(key)) expect_tracker_answer(completed_np[key], p, unsure[key] - 1);
    end
    foreach (completed_np[key]) if (completed_np[key].egress == p) completed_np.delete(key);
  endfunction

  // Accept an optional completer-abort answer from the tracker of port p, or UR, to a request
  function void expect_tracker_answer(pza_expect item, int p, int unsure_partials);
    string answer_at = answer_key(item.ingress, item.source.requester_id, item.source.tag);
    pza_expect answer;
    if (answers.exists(answer_at) || stale_root_request(item)) return;
    answer = new();
    answer.ingress = item.ingress;
    answer.egress = item.ingress;
    answer.source = item.source;
    answer.expected = model.make_answer(item.source, p, 3'b100);

    // The abort owes what the last partial completion that the switch took left. A partial
    // completion still unacknowledged at the drop may or may not have been taken.
    for (int i = item.owed.size() - unsure_partials; i <= item.owed.size(); i++)
    if (i <= 0)
      answer.owed_allowed.push_back({answer.expected.byte_count, answer.expected.lower_address});
    else answer.owed_allowed.push_back(item.owed[i-1]);
    answer.is_answer = 1;
    answer.optional = !require_tracker_answers;
    answer.reason = $sformatf("tracker of port %0d", p);
    answer.tracker_port = p;
    answer.alternative_ids.push_back(model.bridge_id(item.ingress));
    answer.alternative_ids.push_back(model.bridge_id(p));
    answers[answer_at] = answer;
  endfunction

  function bit stale_root_request(pza_expect item);
    return item.ingress == 0 && item.order < upstream_reset_order;
  endfunction

  // Requests that a test or a link drop has already handed to the tracker of port p and that are
  // still unanswered
  function bit tracker_holds(int p);
    foreach (answers[key]) if (answers[key].tracker_port == p) return 1;
    return 0;
  endfunction

  function void forget_tracker(int p);
    foreach (answers[key]) if (answers[key].tracker_port == p) answers[key].tracker_port = -1;
  endfunction

  // Called after a DL_Down or hot reset of the upstream port. Nothing from before it may reach
  // the root, so every answer and TLP still expected there is forgotten, and no earlier root
  // request gets an answer later.
  function void upstream_reset();
    pza_expect stale[$];
    string keys[$];
    upstream_reset_order = next_order;
    model.intx.upstream_reset();
    foreach (answers[key]) if (answers[key].egress == 0) stale.push_back(answers[key]);
    foreach (by_key[key]) if (by_key[key].egress == 0) stale.push_back(by_key[key]);
    foreach (stale[i]) withdraw(stale[i]);
    foreach (delivered_np[key]) if (delivered_np[key].ingress == 0) keys.push_back(key);
    foreach (keys[i]) delivered_np.delete(keys[i]);
    keys.delete();
    foreach (completed_np[key]) if (completed_np[key].ingress == 0) keys.push_back(key);
    foreach (keys[i]) completed_np.delete(keys[i]);
    if (switch_messages.exists(0)) switch_messages[0].delete();
  endfunction

  static function bit is_in(pza_tlp tlp, pza_tlp list[$]);
    foreach (list[i]) if (list[i] == tlp) return 1;
    return 0;
  endfunction

  // Messages the switch makes itself, matched exactly, oldest first
  pza_tlp switch_messages[int][$];

  function void expect_switch_message(int egress, pza_tlp message);
    switch_messages[egress].push_back(message);
  endfunction

  function bit match_switch_message(int egress, pza_tlp tlp);
    if (!tlp.is_msg() || !switch_messages.exists(egress)) return 0;
    foreach (switch_messages[egress][i])
    if (tlp.key() == switch_messages[egress][i].key()) begin
      switch_messages[egress].delete(i);
      answered++;
      return 1;
    end
    return 0;
  endfunction

  function void compare_answer(pza_expect item, pza_tlp tlp);
    pza_tlp expected = item.expected;
    string  what = $sformatf("answer to %s (%s)", item.source.describe(), item.reason);
    if (item.alternative_ids.size() > 0) begin
      // UR from the ingress bridge or CA from the bridge of the port that went down
      if (!(tlp.status == 3'b001 && tlp.completer_id == item.alternative_ids[0]) &&
          !(tlp.status == 3'b100 && tlp.completer_id == item.alternative_ids[1]))
        fail($sformatf(
             "%s has status %0d from %04x, expected UR from %04x or CA from %04x",
             what,
             tlp.status,
             tlp.completer_id,
             item.alternative_ids[0],
             item.alternative_ids[1]
             ));
      if (tlp.has_data()) fail($sformatf("%s carries data", what));
      if (item.owed_allowed.size() > 0 && tlp.status == 3'b100) begin
        bit found = 0;
        foreach (item.owed_allowed[i])
        if (item.owed_allowed[i] == {tlp.byte_count, tlp.lower_address}) found = 1;
        if (!found)
          fail($sformatf(
               "%s byte count %0d lower address %0d, expected %0d and %0d",
               what,
               tlp.byte_count,
               tlp.lower_address,
               item.owed_allowed[item.owed_allowed.size()-1][18:7],
               item.owed_allowed[item.owed_allowed.size()-1][6:0]
               ));
      end else if (tlp.byte_count != expected.byte_count ||
                   tlp.lower_address != expected.lower_address)
        fail($sformatf(
             "%s byte count %0d lower address %0d, expected %0d and %0d",
             what,
             tlp.byte_count,
             tlp.lower_address,
             expected.byte_count,
             expected.lower_address
             ));
      return;
    end
    if (tlp.status != expected.status)
      fail($sformatf("%s has status %0d, expected %0d", what, tlp.status, expected.status));
    if (tlp.has_data() != expected.has_data()) fail($sformatf("%s data presence differs", what));
    if (check_completer_id && tlp.completer_id != expected.completer_id)
      fail($sformatf(
           "%s completer ID %04x, expected %04x", what, tlp.completer_id, expected.completer_id));
    if (tlp.byte_count != expected.byte_count || tlp.lower_address != expected.lower_address)
      fail($sformatf(
           "%s byte count %0d lower address %0d, expected %0d and %0d",
           what,
           tlp.byte_count,
           tlp.lower_address,
           expected.byte_count,
           expected.lower_address
           ));
    if (tlp.tc != expected.tc || tlp.attr != expected.attr)
      fail($sformatf("%s TC or attributes differ", what));
    if (expected.has_data() && tlp.payload.size() == expected.payload.size() &&
        ((tlp.payload[0] ^ expected.payload[0]) & ~item.data_unknown) != 0)
      fail($sformatf(
           "%s data %08x, expected %08x (unpredicted bits %08x)",
           what,
           tlp.payload[0],
           expected.payload[0],
           item.data_unknown
           ));
    if (tlp.length != expected.length)
      fail($sformatf("%s length %0d, expected %0d", what, tlp.length, expected.length));
  endfunction

  // Earlier undelivered TLPs of the same stream must be ones this one may pass. An optional TLP
  // has left its stream, so only the entries sent before it are compared.
  function void check_order(pza_expect item, pza_tlp tlp);
    pza_expect queue[$] = stream[item.ingress][item.egress];
    bit [15:0] posted_ids[$];
    int position = -1;
    cover_held(item, queue);
    foreach (queue[i]) begin
      if (queue[i] == item || queue[i].order > item.order) break;
      if (queue[i].source.is_posted()) posted_ids.push_back(queue[i].source.requester_id);
    end
    foreach (queue[i]) begin
      if (queue[i] == item) begin
        position = i;
        break;
      end
      if (queue[i].order > item.order) break;
      ordering_checks++;
      legal_passes++;
      if (pza_ref_model::may_pass(item.source, queue[i].source, posted_ids)) begin
        passes_by_rule[pza_ref_model::pass_rule(item.source, queue[i].source)]++;
        cover_pass(item.source, queue[i].source);
      end else
        fail($sformatf(
             "port %0d delivered %s ahead of %s from port %0d",
             item.egress,
             item.source.describe(),
             queue[i].source.describe(),
             item.ingress
             ));
    end
    if (position >= 0) stream[item.ingress][item.egress].delete(position);
  endfunction

  // Name the rule that let a later TLP pass an earlier one
  function void cover_pass(pza_tlp later, pza_tlp earlier);
    pza_cover points = pza_cover::get();
    if (later.is_posted())
      points.sample_order(
          earlier.is_cpl() ? PASS_POSTED_PAST_COMPLETION : PASS_POSTED_PAST_REQUEST);
    else if (!earlier.is_posted())
      points.sample_order(
          later.is_cpl() ? PASS_COMPLETION_PAST_REQUEST : PASS_REQUEST_PAST_COMPLETION);
    else if (later.is_cpl() && later.attr[1]) points.sample_order(PASS_RELAXED_COMPLETION);
    else if (later.is_cpl()) points.sample_order(PASS_DATALESS_COMPLETION);
    else points.sample_order(PASS_IDO_REQUEST);
  endfunction

  // A later TLP of the stream that had waited in the switch for HELD_CYCLES when an earlier one
  // it may not pass left counts as a forbidden pass that was tried and held. Only the first
  // entries behind the delivered one are looked at, to keep long streams cheap.
  localparam int HELD_CYCLES = 64;
  localparam int HELD_LOOKAHEAD = 16;

  function void cover_held(pza_expect item, pza_expect queue[$]);
    pza_cover points = pza_cover::get();
    pza_tlp earlier = item.source;
    int looked = 0;
    bit behind = 0;
    foreach (queue[i]) begin
      pza_tlp later = queue[i].source;
      if (queue[i] == item) begin
        behind = 1;
        continue;
      end
      if (!behind || queue[i].order < item.order) continue;
      if (looked++ >= HELD_LOOKAHEAD) break;
      if (cycle - queue[i].sent_cycle < HELD_CYCLES) continue;

      // Same class, then requests and completions behind a posted TLP
      if (later.fc_class() == earlier.fc_class())
        points.sample_order(
            later.is_posted() ? HELD_POSTED_BEHIND_POSTED : later.is_cpl() ?
                            HELD_COMPLETION_BEHIND_COMPLETION : HELD_REQUEST_BEHIND_REQUEST);
      else if (!earlier.is_posted() || later.is_posted()) continue;
      else if (!later.is_cpl() && later.attr[2] && later.requester_id != earlier.requester_id)
        continue;
      else if (!later.is_cpl())
        points.sample_order(
            later.attr[2] ? HELD_IDO_REQUEST_BEHIND_POSTED : HELD_REQUEST_BEHIND_POSTED);
      else if (!later.attr[1] && later.has_data())
        points.sample_order(
            later.attr[2] ? HELD_IDO_COMPLETION_BEHIND_POSTED : HELD_COMPLETION_BEHIND_POSTED);
    end
  endfunction

  // Window and Secondary Bus Reset writes that meet queued traffic of their port
  function void cover_config_write(pza_route route);
    int register_offset;
    int target;
    bit window_queued = 0;
    bit peer_writes_queued = 0;
    if ($sscanf(route.reason, "register %h of bridge %d", register_offset, target) != 2) return;
    if (target < 1 || target > 8) return;
    foreach (by_key[key]) begin
      pza_expect item = by_key[key];
      if (item.egress != target || item.optional || item.delivered) continue;
      if (item.source.is_mem() && !item.source.is_msg()) window_queued = 1;
      if (item.ingress != 0 && item.source.is_posted() && item.source.is_mem())
        peer_writes_queued = 1;
    end
    if (window_queued && register_offset >= 'h20 && register_offset <= 'h2C)
      pza_cover::get().sample_corner(0);
    if (peer_writes_queued && register_offset == 'h3C && model.bridge[target].secondary_bus_reset())
      pza_cover::get().sample_corner(1);
  endfunction

  // INTx wire changes at the upstream port, and those a port going down caused
  function void cover_intx(pza_tlp tlp);
    int wire_index = int'(tlp.msg_code[1:0]);
    bit deassert = tlp.msg_code[2];
    pza_cover points = pza_cover::get();
    points.sample_intx(wire_index, int'(deassert));
    if (deassert && last_port_down_cycle >= 0 && cycle - last_port_down_cycle < 4000)
      points.sample_intx(wire_index, 2);
  endfunction

  function int outstanding();
    int count = 0;
    foreach (by_key[key]) if (!by_key[key].optional && by_key[key].alternative == null) count++;
    foreach (answers[key]) if (!answers[key].optional) count++;
    foreach (switch_messages[egress]) count += switch_messages[egress].size();
    return count;
  endfunction

  // Everything accepted must have arrived by the end of the drain
  function void final_check();
    foreach (by_key[key])
    if (!by_key[key].optional)
      fail($sformatf(
           "never delivered to port %0d: %s from port %0d (%s)",
           by_key[key].egress,
           by_key[key].source.describe(),
           by_key[key].ingress,
           by_key[key].reason
           ));
    foreach (answers[key])
    if (!answers[key].optional)
      fail($sformatf(
           "never answered on port %0d: %s (%s)",
           answers[key].egress,
           answers[key].source.describe(),
           answers[key].reason
           ));
    foreach (switch_messages[egress])
    foreach (switch_messages[egress][i])
    fail($sformatf("switch never sent %s on port %0d", switch_messages[egress][i].describe(), egress
         ));
    $display(
        "[%0d] scoreboard: %0d accepted, %0d delivered, %0d answered, %0d dropped, %0d consumed, %0d ordering checks",
        cycle, accepted, delivered, answered, dropped, consumed, ordering_checks);
    $display("[%0d] scoreboard: %0d pairs where a TLP passed an earlier one of its stream", cycle,
             legal_passes);
    foreach (passes_by_rule[rule])
    $display("[%0d] scoreboard: %0d passes by the rule %s", cycle, passes_by_rule[rule], rule);
    begin
      string line = "";
      foreach (covered[key]) line = {line, $sformatf(" [%s] %0d", key, covered[key])};
      $display("[%0d] scoreboard: covered%s", cycle, line);
    end
  endfunction
endclass
