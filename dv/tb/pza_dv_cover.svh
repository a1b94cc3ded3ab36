// Cover points of the test plan

// TLP kinds, routings and outcomes of the routing cover point
typedef enum int {
  KIND_MRD,
  KIND_MWR,
  KIND_IORD,
  KIND_IOWR,
  KIND_CFGRD0,
  KIND_CFGWR0,
  KIND_CFGRD1,
  KIND_CFGWR1,
  KIND_CPL,
  KIND_CPLD,
  KIND_MSG,
  KIND_MSGD,
  KIND_LOCKED
} cover_kind_e;

typedef enum int {
  ROUTING_ADDRESS,
  ROUTING_ID,
  ROUTING_IMPLICIT,
  ROUTING_BROADCAST,
  ROUTING_LOCAL,
  ROUTING_UNSUPPORTED
} cover_routing_e;

typedef enum int {
  RESULT_FORWARDED,
  RESULT_POISONED,
  RESULT_UNSUPPORTED,
  RESULT_COMPLETER_ABORT,
  RESULT_MALFORMED,
  RESULT_DROPPED,
  RESULT_COMPLETED
} cover_result_e;

`define PZA_ROUTE(kind, routing, result) (64 * (kind) + 8 * (routing) + (result))

// Ordering cases seen at an egress
typedef enum int {
  PASS_POSTED_PAST_REQUEST,
  PASS_POSTED_PAST_COMPLETION,
  PASS_REQUEST_PAST_COMPLETION,
  PASS_COMPLETION_PAST_REQUEST,
  PASS_RELAXED_COMPLETION,
  PASS_DATALESS_COMPLETION,
  PASS_IDO_REQUEST,
  HELD_POSTED_BEHIND_POSTED,
  HELD_REQUEST_BEHIND_REQUEST,
  HELD_COMPLETION_BEHIND_COMPLETION,
  HELD_REQUEST_BEHIND_POSTED,
  HELD_COMPLETION_BEHIND_POSTED,
  HELD_IDO_REQUEST_BEHIND_POSTED,
  HELD_IDO_COMPLETION_BEHIND_POSTED
} cover_order_e;

typedef enum int {
  CREDIT_EXHAUSTED,
  CREDIT_INFINITE,
  CREDIT_SCALED,
  CREDIT_HELD_UNTIL_RETURN
} cover_credit_e;

typedef enum int {
  BANDWIDTH_EQUAL,
  BANDWIDTH_WIDER_INGRESS,
  BANDWIDTH_FASTER_INGRESS,
  BANDWIDTH_NARROWER_INGRESS,
  BANDWIDTH_SLOWER_INGRESS
} cover_bandwidth_e;

typedef enum int {
  ENDING_SOURCE_BAD,
  ENDING_SOURCE_LINK_LOST,
  ENDING_NULLIFIED_AT_EGRESS
} cover_ending_e;

typedef enum int {
  REPLAY_NAK,
  REPLAY_NAK_AT_WRAP_STARVED,
  REPLAY_PARTNER_TIMER,
  REPLAY_SWITCH_TIMER,
  REPLAY_DUPLICATE,
  REPLAY_OUT_OF_SEQUENCE,
  REPLAY_ROLLOVER_RETRAIN
} cover_replay_e;

typedef enum int {
  DOWN_LINK_LOST,
  DOWN_LINK_DISABLE,
  DOWN_SECONDARY_BUS_RESET,
  DOWN_CONTAINMENT
} cover_down_e;

typedef enum int {
  DURING_CUT_THROUGH,
  DURING_TRACKED_REQUESTS
} cover_during_e;

typedef enum int {
  RESET_CORE,
  RESET_APB,
  RESET_DOWNSTREAM_LINK,
  RESET_DOWNSTREAM_HOT,
  RESET_DOWNSTREAM_DISABLE,
  RESET_UPSTREAM_LINK,
  RESET_UPSTREAM_HOT
} cover_reset_e;

typedef enum int {
  AFTER_MID_TRAFFIC,
  AFTER_FIRST_CYCLE_ACCESS
} cover_after_e;

typedef enum int {
  ERROR_KIND_BAD_TLP,
  ERROR_KIND_REPLAY_ROLLOVER,
  ERROR_KIND_REPLAY_TIMEOUT,
  ERROR_KIND_SURPRISE_DOWN,
  ERROR_KIND_MALFORMED,
  ERROR_KIND_POISONED,
  ERROR_KIND_UNSUPPORTED,
  ERROR_KIND_UNEXPECTED_COMPLETION,
  ERROR_KIND_COMPLETER_ABORT
} cover_error_e;

typedef enum int {
  MESSAGE_ERR_COR,
  MESSAGE_ERR_NONFATAL,
  MESSAGE_ERR_FATAL
} cover_message_e;

class pza_cover;
  static local pza_cover collector;
  int unsigned port_ack_delay[9];  // Ack delay of each partner, for events seen at the ports
  int replays_in_row[9];  // switch replays each partner saw since its last Ack of a new TLP

  // Sampled values
  int route_case;
  int order_case;
  int credit_class;
  int credit_case;
  int bandwidth_case;
  int forward_mode;
  int ingress_lanes;
  int egress_lanes;
  int ingress_rate;
  int ending_case;
  int replay_case;
  int ack_delay;
  int down_cause;
  int down_during;
  int corner_case;
  int reset_kind;
  int reset_after;
  int strap;
  int error_kind;
  int message_kind;
  int message_forwarded;
  int intx_wire;
  int intx_change;

  covergroup routing;
    route: coverpoint route_case {
      bins mrd_address_forwarded = {`PZA_ROUTE(KIND_MRD, ROUTING_ADDRESS, RESULT_FORWARDED)};
      bins mrd_address_unsupported = {`PZA_ROUTE(KIND_MRD, ROUTING_ADDRESS, RESULT_UNSUPPORTED)};
      bins mrd_address_completer_abort = {
      `PZA_ROUTE(KIND_MRD, ROUTING_ADDRESS, RESULT_COMPLETER_ABORT)
      };
      bins mrd_address_malformed = {`PZA_ROUTE(KIND_MRD, ROUTING_ADDRESS, RESULT_MALFORMED)};
      bins mrd_unsupported = {`PZA_ROUTE(KIND_MRD, ROUTING_UNSUPPORTED, RESULT_UNSUPPORTED)};
      bins mwr_address_forwarded = {`PZA_ROUTE(KIND_MWR, ROUTING_ADDRESS, RESULT_FORWARDED)};
      bins mwr_address_poisoned = {`PZA_ROUTE(KIND_MWR, ROUTING_ADDRESS, RESULT_POISONED)};
      bins mwr_address_dropped = {`PZA_ROUTE(KIND_MWR, ROUTING_ADDRESS, RESULT_DROPPED)};
      bins mwr_address_malformed = {`PZA_ROUTE(KIND_MWR, ROUTING_ADDRESS, RESULT_MALFORMED)};
      bins mwr_unsupported = {`PZA_ROUTE(KIND_MWR, ROUTING_UNSUPPORTED, RESULT_UNSUPPORTED)};
      bins iord_address_forwarded = {`PZA_ROUTE(KIND_IORD, ROUTING_ADDRESS, RESULT_FORWARDED)};
      bins iord_address_malformed = {`PZA_ROUTE(KIND_IORD, ROUTING_ADDRESS, RESULT_MALFORMED)};
      bins iord_unsupported = {`PZA_ROUTE(KIND_IORD, ROUTING_UNSUPPORTED, RESULT_UNSUPPORTED)};
      bins iowr_address_forwarded = {`PZA_ROUTE(KIND_IOWR, ROUTING_ADDRESS, RESULT_FORWARDED)};
      bins iowr_unsupported = {`PZA_ROUTE(KIND_IOWR, ROUTING_UNSUPPORTED, RESULT_UNSUPPORTED)};
      bins cfgrd0_local_completed = {`PZA_ROUTE(KIND_CFGRD0, ROUTING_LOCAL, RESULT_COMPLETED)};
      bins cfgrd0_unsupported = {`PZA_ROUTE(KIND_CFGRD0, ROUTING_UNSUPPORTED, RESULT_UNSUPPORTED)};
      bins cfgwr0_local_completed = {`PZA_ROUTE(KIND_CFGWR0, ROUTING_LOCAL, RESULT_COMPLETED)};
      bins cfgrd1_id_forwarded = {`PZA_ROUTE(KIND_CFGRD1, ROUTING_ID, RESULT_FORWARDED)};
      bins cfgrd1_local_completed = {`PZA_ROUTE(KIND_CFGRD1, ROUTING_LOCAL, RESULT_COMPLETED)};
      bins cfgrd1_unsupported = {`PZA_ROUTE(KIND_CFGRD1, ROUTING_UNSUPPORTED, RESULT_UNSUPPORTED)};
      bins cfgwr1_id_forwarded = {`PZA_ROUTE(KIND_CFGWR1, ROUTING_ID, RESULT_FORWARDED)};
      bins cfgwr1_local_completed = {`PZA_ROUTE(KIND_CFGWR1, ROUTING_LOCAL, RESULT_COMPLETED)};
      bins cpl_id_forwarded = {`PZA_ROUTE(KIND_CPL, ROUTING_ID, RESULT_FORWARDED)};
      bins cpl_unsupported = {`PZA_ROUTE(KIND_CPL, ROUTING_UNSUPPORTED, RESULT_UNSUPPORTED)};
      bins cpld_id_forwarded = {`PZA_ROUTE(KIND_CPLD, ROUTING_ID, RESULT_FORWARDED)};
      bins cpld_id_poisoned = {`PZA_ROUTE(KIND_CPLD, ROUTING_ID, RESULT_POISONED)};
      bins cpld_id_dropped = {`PZA_ROUTE(KIND_CPLD, ROUTING_ID, RESULT_DROPPED)};
      bins cpld_unsupported = {`PZA_ROUTE(KIND_CPLD, ROUTING_UNSUPPORTED, RESULT_UNSUPPORTED)};
      bins msg_address_forwarded = {`PZA_ROUTE(KIND_MSG, ROUTING_ADDRESS, RESULT_FORWARDED)};
      bins msg_id_forwarded = {`PZA_ROUTE(KIND_MSG, ROUTING_ID, RESULT_FORWARDED)};
      bins msg_implicit_forwarded = {`PZA_ROUTE(KIND_MSG, ROUTING_IMPLICIT, RESULT_FORWARDED)};
      bins msg_implicit_dropped = {`PZA_ROUTE(KIND_MSG, ROUTING_IMPLICIT, RESULT_DROPPED)};
      bins msg_implicit_malformed = {`PZA_ROUTE(KIND_MSG, ROUTING_IMPLICIT, RESULT_MALFORMED)};
      bins msg_broadcast_forwarded = {`PZA_ROUTE(KIND_MSG, ROUTING_BROADCAST, RESULT_FORWARDED)};
      bins msg_local_completed = {`PZA_ROUTE(KIND_MSG, ROUTING_LOCAL, RESULT_COMPLETED)};
      bins msg_unsupported = {`PZA_ROUTE(KIND_MSG, ROUTING_UNSUPPORTED, RESULT_UNSUPPORTED)};
      bins msgd_local_completed = {`PZA_ROUTE(KIND_MSGD, ROUTING_LOCAL, RESULT_COMPLETED)};
      bins locked_unsupported = {`PZA_ROUTE(KIND_LOCKED, ROUTING_UNSUPPORTED, RESULT_UNSUPPORTED)};
    }
  endgroup

  covergroup ordering;
    order: coverpoint order_case {
      bins posted_past_request = {PASS_POSTED_PAST_REQUEST};
      bins posted_past_completion = {PASS_POSTED_PAST_COMPLETION};
      bins request_past_completion = {PASS_REQUEST_PAST_COMPLETION};
      bins completion_past_request = {PASS_COMPLETION_PAST_REQUEST};
      bins relaxed_completion_past_posted = {PASS_RELAXED_COMPLETION};
      bins dataless_completion_past_posted = {PASS_DATALESS_COMPLETION};
      bins ido_request_past_posted = {PASS_IDO_REQUEST};
      bins posted_held_behind_posted = {HELD_POSTED_BEHIND_POSTED};
      bins request_held_behind_request = {HELD_REQUEST_BEHIND_REQUEST};
      bins completion_held_behind_completion = {HELD_COMPLETION_BEHIND_COMPLETION};
      bins request_held_behind_posted = {HELD_REQUEST_BEHIND_POSTED};
      bins completion_held_behind_posted = {HELD_COMPLETION_BEHIND_POSTED};
      bins ido_request_held_behind_posted = {HELD_IDO_REQUEST_BEHIND_POSTED};
      bins ido_completion_held_behind_posted = {HELD_IDO_COMPLETION_BEHIND_POSTED};
    }
  endgroup

  covergroup credits;
    class_point: coverpoint credit_class {
      bins posted = {FC_P}; bins request = {FC_NP}; bins completion = {FC_CPL};
    }
    case_point: coverpoint credit_case {
      bins exhausted = {CREDIT_EXHAUSTED};
      bins infinite = {CREDIT_INFINITE};
      bins scaled = {CREDIT_SCALED};
      bins held_until_return = {CREDIT_HELD_UNTIL_RETURN};
    }
    class_case: cross class_point, case_point;
  endgroup

  covergroup forwarding;
    mode: coverpoint forward_mode {bins store_and_forward = {0}; bins cut_through = {1};}
    bandwidth: coverpoint bandwidth_case {
      bins equal = {BANDWIDTH_EQUAL};
      bins wider_ingress = {BANDWIDTH_WIDER_INGRESS};
      bins faster_ingress = {BANDWIDTH_FASTER_INGRESS};
      bins narrower_ingress = {BANDWIDTH_NARROWER_INGRESS};
      bins slower_ingress = {BANDWIDTH_SLOWER_INGRESS};
    }
    ingress_width: coverpoint ingress_lanes {
      bins x1 = {1}; bins x2 = {2}; bins x4 = {4}; bins x8 = {8}; bins x16 = {16};
    }
    egress_width: coverpoint egress_lanes {
      bins x1 = {1}; bins x2 = {2}; bins x4 = {4}; bins x8 = {8}; bins x16 = {16};
    }
    ingress_speed: coverpoint ingress_rate {
      bins gt5 = {10}; bins gt8 = {16}; bins gt16 = {32}; bins gt32 = {64};
    }
    ingress_width_mode: cross ingress_width, mode;
    egress_width_mode: cross egress_width, mode;
    ingress_speed_mode: cross ingress_speed, mode;
  endgroup

  covergroup bad_endings;
    ending: coverpoint ending_case {
      bins source_ended_bad = {ENDING_SOURCE_BAD};
      bins source_link_lost = {ENDING_SOURCE_LINK_LOST};
      bins nullified_at_egress = {ENDING_NULLIFIED_AT_EGRESS};
    }
  endgroup

  covergroup replay;
    event_point: coverpoint replay_case {
      bins nak = {REPLAY_NAK};
      bins nak_at_wrap_starved = {REPLAY_NAK_AT_WRAP_STARVED};
      bins partner_timer = {REPLAY_PARTNER_TIMER};
      bins switch_timer = {REPLAY_SWITCH_TIMER};
      bins duplicate = {REPLAY_DUPLICATE};
      bins out_of_sequence = {REPLAY_OUT_OF_SEQUENCE};
      bins rollover_retrain = {REPLAY_ROLLOVER_RETRAIN};
    }
    delay: coverpoint ack_delay {bins short_delay = {0}; bins long_delay = {1};}
    event_delay: cross event_point, delay;
  endgroup

  covergroup port_down;
    cause: coverpoint down_cause {
      bins link_lost = {DOWN_LINK_LOST};
      bins link_disable = {DOWN_LINK_DISABLE};
      bins secondary_bus_reset = {DOWN_SECONDARY_BUS_RESET};
      bins containment = {DOWN_CONTAINMENT};
    }
    during: coverpoint down_during {
      bins cut_through = {DURING_CUT_THROUGH}; bins tracked_requests = {DURING_TRACKED_REQUESTS};
    }
    cause_during: cross cause, during;
  endgroup

  covergroup corners;
    corner: coverpoint corner_case {
      bins window_moved_while_queued = {0};
      bins secondary_bus_reset_under_peer_writes = {1};
      bins tracker_age_out = {2};
    }
  endgroup

  covergroup resets;
    kind: coverpoint reset_kind {
      bins core = {RESET_CORE};
      bins apb = {RESET_APB};
      bins downstream_link = {RESET_DOWNSTREAM_LINK};
      bins downstream_hot_reset = {RESET_DOWNSTREAM_HOT};
      bins downstream_link_disable = {RESET_DOWNSTREAM_DISABLE};
      bins upstream_link = {RESET_UPSTREAM_LINK};
      bins upstream_hot_reset = {RESET_UPSTREAM_HOT};
    }
    after: coverpoint reset_after {
      bins mid_traffic = {AFTER_MID_TRAFFIC}; bins first_cycle_access = {AFTER_FIRST_CYCLE_ACCESS};
    }
    lane_strap: coverpoint strap {bins x16 = {0}; bins x8 = {1}; bins x4 = {2};}
    kind_after: cross kind, after;
    kind_strap: cross kind, lane_strap;
  endgroup

  covergroup errors;
    kind: coverpoint error_kind {
      bins bad_tlp = {ERROR_KIND_BAD_TLP};
      bins replay_rollover = {ERROR_KIND_REPLAY_ROLLOVER};
      bins replay_timeout = {ERROR_KIND_REPLAY_TIMEOUT};
      bins surprise_down = {ERROR_KIND_SURPRISE_DOWN};
      bins malformed = {ERROR_KIND_MALFORMED};
      bins poisoned = {ERROR_KIND_POISONED};
      bins unsupported = {ERROR_KIND_UNSUPPORTED};
      bins unexpected_completion = {ERROR_KIND_UNEXPECTED_COMPLETION};
      bins completer_abort = {ERROR_KIND_COMPLETER_ABORT};
    }
  endgroup

  covergroup messages;
    kind: coverpoint message_kind {
      bins err_cor = {MESSAGE_ERR_COR};
      bins err_nonfatal = {MESSAGE_ERR_NONFATAL};
      bins err_fatal = {MESSAGE_ERR_FATAL};
    }
    forwarded: coverpoint message_forwarded {bins masked = {0}; bins forwarded = {1};}
    kind_forwarded: cross kind, forwarded;
  endgroup

  covergroup intx;
    wire_point: coverpoint intx_wire {
      bins inta = {0}; bins intb = {1}; bins intc = {2}; bins intd = {3};
    }
    change: coverpoint intx_change {
      bins asserted = {0}; bins deasserted = {1}; bins cleared_by_port_down = {2};
    }
    wire_change: cross wire_point, change;
  endgroup

  function new();
    routing = new();
    ordering = new();
    credits = new();
    forwarding = new();
    bad_endings = new();
    replay = new();
    port_down = new();
    corners = new();
    resets = new();
    errors = new();
    messages = new();
    intx = new();
  endfunction

  // One collector for the whole run, so that a core reset keeps the counts
  static function pza_cover get();
    if (collector == null) collector = new();
    return collector;
  endfunction

  // Routing of one TLP, as the model routes it
  static function cover_kind_e kind_of(pza_tlp tlp);
    if (tlp.kind == 5'b00001 || (tlp.kind >= 5'b01100 && tlp.kind <= 5'b01110) || tlp.kind == 5'b01011)
      return KIND_LOCKED;
    if (tlp.is_cpl()) return tlp.has_data() ? KIND_CPLD : KIND_CPL;
    if (tlp.is_msg()) return tlp.has_data() ? KIND_MSGD : KIND_MSG;
    if (tlp.is_cfg() && tlp.kind[0]) return tlp.has_data() ? KIND_CFGWR1 : KIND_CFGRD1;
    if (tlp.is_cfg()) return tlp.has_data() ? KIND_CFGWR0 : KIND_CFGRD0;
    if (tlp.is_io()) return tlp.has_data() ? KIND_IOWR : KIND_IORD;
    return tlp.has_data() ? KIND_MWR : KIND_MRD;
  endfunction

  static function cover_routing_e natural_routing(pza_tlp tlp);
    if (tlp.is_msg())
      case (tlp.kind[2:0])
        3'b001:  return ROUTING_ADDRESS;
        3'b010:  return ROUTING_ID;
        3'b011:  return ROUTING_BROADCAST;
        default: return ROUTING_IMPLICIT;
      endcase
    if (tlp.is_cfg() || tlp.is_cpl()) return ROUTING_ID;
    return ROUTING_ADDRESS;
  endfunction

  function void sample_route(pza_tlp tlp, pza_route route);
    cover_kind_e kind = kind_of(tlp);
    cover_routing_e path = natural_routing(tlp);
    cover_result_e result = RESULT_COMPLETED;
    bit toward_down_port = route.reason == "egress port down";
    case (route.outcome)
      OUT_PORT, OUT_BROADCAST: result = tlp.ep ? RESULT_POISONED : RESULT_FORWARDED;
      OUT_ANSWER: begin
        result = route.error_kind >= 0 ? RESULT_UNSUPPORTED : RESULT_COMPLETED;
        if (route.error_kind < 0) path = ROUTING_LOCAL;
        else if (!toward_down_port) path = ROUTING_UNSUPPORTED;
      end
      OUT_DROPPED: begin
        result = RESULT_DROPPED;
        if (route.error_kind == ERROR_MALFORMED_TLP) result = RESULT_MALFORMED;
        else if (route.error_kind >= 0) begin
          result = RESULT_UNSUPPORTED;
          path   = ROUTING_UNSUPPORTED;
        end
      end
      default: begin
        // INTx operations travel on to the upstream wires
        if (tlp.is_msg() && tlp.kind[2:0] == 3'b100 && tlp.msg_code >= 8'h20 && tlp.msg_code <= 8'h27)
          result = RESULT_FORWARDED;
        else path = ROUTING_LOCAL;
      end
    endcase
    route_case = `PZA_ROUTE(kind, path, result);
    routing.sample();
    case (route.error_kind)
      ERROR_MALFORMED_TLP: sample_error(ERROR_KIND_MALFORMED);
      ERROR_UNSUPPORTED_REQUEST: sample_error(ERROR_KIND_UNSUPPORTED);
      ERROR_UNEXPECTED_COMPLETION: sample_error(ERROR_KIND_UNEXPECTED_COMPLETION);
      default: if (tlp.ep) sample_error(ERROR_KIND_POISONED);
    endcase
    if (tlp.is_msg() && tlp.kind[2:0] == 3'b000 &&
        (tlp.msg_code == 8'h30 || tlp.msg_code == 8'h31 || tlp.msg_code == 8'h33)) begin
      message_kind = tlp.msg_code == 8'h30 ? MESSAGE_ERR_COR :
          tlp.msg_code == 8'h31 ? MESSAGE_ERR_NONFATAL : MESSAGE_ERR_FATAL;
      message_forwarded = int'(route.outcome == OUT_PORT);
      messages.sample();
    end
  endfunction

  // An answer that a port going down made: UR from the ingress bridge or CA from a tracker
  function void sample_down_answer(pza_tlp request, pza_tlp answer);
    cover_result_e result = answer.status == 3'b100 ? RESULT_COMPLETER_ABORT : RESULT_UNSUPPORTED;
    route_case = `PZA_ROUTE(kind_of(request), natural_routing(request), result);
    routing.sample();
    if (answer.status == 3'b100) sample_error(ERROR_KIND_COMPLETER_ABORT);
  endfunction

  function void sample_order(cover_order_e value);
    order_case = value;
    ordering.sample();
  endfunction

  function void sample_credit(fc_class_e fc_class, cover_credit_e value);
    credit_class = fc_class;
    credit_case  = value;
    credits.sample();
  endfunction

  function void sample_forwarding(int in_lanes, int in_rate, int out_lanes, int out_rate);
    ingress_lanes = in_lanes;
    egress_lanes  = out_lanes;
    ingress_rate  = in_rate;
    forward_mode  = int'(in_lanes * in_rate >= out_lanes * out_rate);
    if (in_lanes == out_lanes && in_rate == out_rate) bandwidth_case = BANDWIDTH_EQUAL;
    else if (forward_mode != 0 && in_lanes > out_lanes) bandwidth_case = BANDWIDTH_WIDER_INGRESS;
    else if (forward_mode != 0) bandwidth_case = BANDWIDTH_FASTER_INGRESS;
    else if (in_lanes < out_lanes) bandwidth_case = BANDWIDTH_NARROWER_INGRESS;
    else bandwidth_case = BANDWIDTH_SLOWER_INGRESS;
    forwarding.sample();
  endfunction

  function void sample_ending(cover_ending_e value);
    ending_case = value;
    bad_endings.sample();
  endfunction

  // Ack delays of 64 cycles and more count as long
  function void sample_replay(cover_replay_e value, int unsigned ack_delay_max);
    replay_case = value;
    ack_delay   = int'(ack_delay_max >= 64);
    replay.sample();
  endfunction

  function void sample_port_down(cover_down_e cause, bit cut_through, bit tracked);
    down_cause = cause;
    if (cut_through) begin
      down_during = DURING_CUT_THROUGH;
      port_down.sample();
    end
    if (tracked) begin
      down_during = DURING_TRACKED_REQUESTS;
      port_down.sample();
    end
  endfunction

  function void sample_corner(int value);
    corner_case = value;
    corners.sample();
  endfunction

  function void sample_reset(cover_reset_e kind, cover_after_e after, int lane_mode);
    reset_kind = kind;
    reset_after = after;
    strap = lane_mode;
    resets.sample();
  endfunction

  function void sample_error(cover_error_e kind);
    error_kind = kind;
    errors.sample();
  endfunction

  function void sample_intx(int wire_index, int change);
    intx_wire   = wire_index;
    intx_change = change;
    intx.sample();
  endfunction
endclass
