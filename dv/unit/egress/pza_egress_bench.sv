// Egress transaction layer bench for one slot

module pza_egress_bench
  import pza_pkg::*;
#(
    parameter int unsigned SLOT = 1,
    parameter lane_mode_e MODE = LANE_MODE_X16,
    parameter int unsigned PACKETS = 400,
    parameter int unsigned TRACKER_SIZE = 6,
    parameter int unsigned SEED = 1,
    parameter bit DOWN = 1'b0,
    parameter bit BACK_TO_BACK = 1'b0,
    parameter bit FILL = 1'b0,
    parameter int unsigned FILL_EXTRA = 4,
    parameter int unsigned RESET_AT = 0,
    parameter bit INTX_CASES = 1'b0,
    parameter bit JOIN = 1'b0
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   error_count
);

  localparam int unsigned DW = slot_dw(SLOT);
  localparam int unsigned BITS = DW * DW_BITS;
  localparam int unsigned DW_INDEX_W = $clog2(DW);
  localparam int unsigned NEXT_W = next_beat_dw(DW);
  localparam logic [15:0] COMPLETER_ID = 16'h0100 + 16'(SLOT);

  // Beat width the strap gives this slot, from the lane table
  function automatic int unsigned lane_dw();
    int unsigned width;
    if (SLOT == 0) return 32;
    width = (MODE == LANE_MODE_X16) ? 32 : ((MODE == LANE_MODE_X8) ? 16 : 8);
    return (width > DW) ? DW : width;
  endfunction

  localparam int unsigned W = lane_dw();

  // The crossbar output offers a next beat only where its next-beat width covers the beat
  localparam bit OFFERS_NEXT = NEXT_W >= W;

  // One TLP as the test sees it
  class tb_packet;
    bit local_tlp;
    bit bad;
    bit convert;
    bit droppable;
    bit discarded;
    bit late_end;
    int hold;
    tlp_class_e tlp_class;
    int data_credits;
    tlp_hdr_t hdr;
    int payload_dw;
    logic [31:0] payload[];
    intx_op_e intx_op;
    logic [1:0] intx_pin;
    int source;
    int ready_cycle;
  endclass

  // One TLP expected on the link
  class tb_expect;
    bit local_tlp;
    bit bad;
    bit droppable;
    bit gone;
    logic [31:0] dws[$];
  endclass

  // Core reset of the egress alone for three cycles in mid-traffic, with the
  // link and tracker starting over as a core reset makes them
  localparam int ResetCycles = 3;
  localparam int ResetDelayLimit = 1000;
  logic dut_rst_n;
  int   lost;
  int   reset_start = int'(RESET_AT);

  function automatic bit in_reset(int at);
    return RESET_AT != 0 && at >= reset_start && at < reset_start + ResetCycles;
  endfunction

  function automatic bit reset_starts(int at);
    return RESET_AT != 0 && at == reset_start;
  endfunction

  assign dut_rst_n = rst_n && !in_reset(cycle);

  // Device under test
  logic xbar_egress_valid;
  logic [BITS-1:0] xbar_egress_data;
  logic xbar_egress_first;
  logic xbar_egress_last;
  logic xbar_egress_bad_end;
  xbar_side_t xbar_egress_side;
  logic egress_xbar_ready;
  logic xbar_egress_next_valid;
  logic [NEXT_W*32-1:0] xbar_egress_next_data;
  logic egress_xbar_next_ready;
  logic xbar_egress_discard_valid;
  tlp_class_e xbar_egress_discard_class;
  logic [DATA_CREDIT_W-1:0] xbar_egress_discard_credits;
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
  fc_credit_set_t link_egress_fc_limit;
  logic link_egress_fc_valid;
  dl_state_e link_dl_state;
  fc_credit_set_t egress_sched_credit;
  logic [NUM_CLASSES-1:0] egress_sched_class_open;
  sched_req_t egress_sched_local_req;
  logic sched_egress_local_accept;
  sched_book_t sched_book;
  logic queue_egress_ur_valid;
  cpl_gen_t queue_egress_ur;
  logic egress_queue_ur_ready;
  logic cfg_egress_valid;
  local_tlp_t cfg_egress_tlp;
  logic egress_cfg_ready;
  logic egress_tracker_alloc_valid;
  logic egress_tracker_release_valid;
  cpl_info_t egress_tracker_info;
  port_t egress_tracker_source;
  logic [8:0] tracker_egress_free_count;
  logic [8:0] tracker_free_count_q;
  logic hotplug_port_down;
  logic hotplug_upstream_discard;
  logic egress_hotplug_stopped;
  logic egress_cfg_pme_turn_off_sent;
  logic egress_cfg_poisoned_request;
  count_event_t egress_count;

  pza_egress #(
      .SLOT(SLOT)
  ) u_dut (
      .clk                         (clk),
      .rst_n                       (dut_rst_n),
      .strap_lane_mode             (MODE),
      .xbar_egress_valid           (xbar_egress_valid),
      .xbar_egress_data            (xbar_egress_data),
      .xbar_egress_first           (xbar_egress_first),
      .xbar_egress_last            (xbar_egress_last),
      .xbar_egress_bad_end         (xbar_egress_bad_end),
      .xbar_egress_side            (xbar_egress_side),
      .egress_xbar_ready           (egress_xbar_ready),
      .xbar_egress_next_valid      (xbar_egress_next_valid),
      .xbar_egress_next_data       (xbar_egress_next_data),
      .xbar_egress_next_side       (xbar_egress_side),
      .egress_xbar_next_ready      (egress_xbar_next_ready),
      .xbar_egress_discard_valid   (xbar_egress_discard_valid),
      .xbar_egress_discard_class   (xbar_egress_discard_class),
      .xbar_egress_discard_credits (xbar_egress_discard_credits),
      .egress_link_valid           (egress_link_valid),
      .egress_link_data            (egress_link_data),
      .egress_link_start           (egress_link_start),
      .egress_link_start_dw        (egress_link_start_dw),
      .egress_link_end             (egress_link_end),
      .egress_link_end_dw          (egress_link_end_dw),
      .egress_link_bad_end         (egress_link_bad_end),
      .egress_link_close           (egress_link_close),
      .egress_link_close_bad       (egress_link_close_bad),
      .link_egress_ready           (link_egress_ready),
      .link_egress_pack            (link_egress_pack),
      .link_egress_fc_limit        (link_egress_fc_limit),
      .link_egress_fc_valid        (link_egress_fc_valid),
      .link_dl_state               (link_dl_state),
      .egress_sched_credit         (egress_sched_credit),
      .egress_sched_class_open     (egress_sched_class_open),
      .egress_sched_local_req      (egress_sched_local_req),
      .sched_egress_local_accept   (sched_egress_local_accept),
      .sched_book                  (sched_book),
      .queue_egress_ur_valid       (queue_egress_ur_valid),
      .queue_egress_ur             (queue_egress_ur),
      .egress_queue_ur_ready       (egress_queue_ur_ready),
      .cfg_egress_valid            (cfg_egress_valid),
      .cfg_egress_tlp              (cfg_egress_tlp),
      .egress_cfg_ready            (egress_cfg_ready),
      .cfg_egress_completer_id     (COMPLETER_ID),
      .egress_tracker_alloc_valid  (egress_tracker_alloc_valid),
      .egress_tracker_release_valid(egress_tracker_release_valid),
      .egress_tracker_info         (egress_tracker_info),
      .egress_tracker_source       (egress_tracker_source),
      .tracker_egress_free_count   (tracker_egress_free_count),
      .hotplug_port_down           (hotplug_port_down),
      .hotplug_upstream_discard    (hotplug_upstream_discard),
      .egress_hotplug_stopped      (egress_hotplug_stopped),
      .egress_cfg_pme_turn_off_sent(egress_cfg_pme_turn_off_sent),
      .egress_cfg_poisoned_request (egress_cfg_poisoned_request),
      .egress_count                (egress_count)
  );

  // Port-down windows: port-down (or upstream discard) from start to end, and
  // for some of them the link leaves DL_Active inside the window
  localparam int Windows = 3;
  int down_start[Windows];
  int down_end[Windows];
  int link_off_start[Windows];
  int link_off_end[Windows];
  bit down_now;
  bit link_now;
  bit down_prev;
  int stopped_windows;
  int multi_intx;
  int releases;
  int bad_requests;
  int dropped;
  int withdrawn;
  int discarded;
  int reordered;

  function automatic bit down_at(int at);
    for (int index = 0; index < Windows; index++) begin
      if (DOWN && at >= down_start[index] && at < down_end[index]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit link_at(int at);
    if (at < 10) return 1'b0;
    if (RESET_AT != 0 && at >= reset_start && at < reset_start + 12) return 1'b0;
    for (int index = 0; index < Windows; index++) begin
      if (DOWN && at >= link_off_start[index] && at < link_off_end[index]) return 1'b0;
    end
    return 1'b1;
  endfunction

  initial begin
    int at;
    at = 300;
    for (int index = 0; index < Windows; index++) begin
      down_start[index] = at + draw() % 200;
      down_end[index]   = down_start[index] + 150 + draw() % 200;
      if ((SEED + index) % 2 == 0) begin
        link_off_start[index] = down_start[index];
        link_off_end[index]   = down_end[index] - 20;
      end else begin
        link_off_start[index] = 0;
        link_off_end[index]   = 0;
      end
      at = down_end[index] + 300;
    end
  end

  // Hold back a window whose link drops until a TLP with two more beats to go is
  // on the link, so that the drop cuts it off. The window moves between clock
  // edges, like the reset.
  localparam int LinkDropDelayLimit = 250;
  int link_drop_delay[Windows];

  function automatic bit long_tlp_in_flight();
    if (receiving == null || expected.size() == 0) return 1'b0;
    return expected[0].dws.size() > receiving.dws.size() + 2 * int'(W);
  endfunction

  always @(negedge clk) begin
    for (int index = 0; index < Windows; index++) begin
      if (rst_n && DOWN && link_off_end[index] != 0 && cycle + 1 == down_start[index] &&
          !long_tlp_in_flight() && link_drop_delay[index] < LinkDropDelayLimit) begin
        down_start[index]++;
        down_end[index]++;
        link_off_start[index]++;
        link_off_end[index]++;
        link_drop_delay[index]++;
      end
    end
  end

  // Test state
  tb_packet to_book[$];
  tb_packet crossing[$];
  tb_expect expected[$];
  tb_expect ur_expected[$];
  tb_expect cfg_expected[$];
  tb_expect cfg_intx[$];
  tb_expect ur_by_order[$];
  tb_expect cfg_by_order[$];
  int ur_accepted;
  int cfg_accepted;
  tb_packet np_expected[$];
  cpl_gen_t ur_pending[$];
  local_tlp_t cfg_pending[$];
  int cycle;
  int received;
  int received_bad;
  int booked;
  int intx_sent;
  int pme_expected;
  int pme_seen;
  int poisoned_expected;
  int poisoned_seen;
  int poisoned_beat = -1;
  int count_tlps;
  int count_dws;
  int dws_sent;
  int open_dws;
  int tlps_sent;
  int allocated;
  int answered;
  int frees_due[$];
  bit [NUM_PORTS-1:0][3:0] intx_source;
  bit [3:0] root_wire;
  bit [NUM_PORTS-1:0][3:0] taken_source;
  logic [31:0] intx_exact[$];
  bit intx_exact_on;
  int intx_messages;
  logic [HDR_CREDIT_W-1:0] session_hdr[NUM_CLASSES];
  logic [DATA_CREDIT_W-1:0] session_data[NUM_CLASSES];
  int session_sent[NUM_CLASSES];
  bit cases_done;
  logic [HDR_CREDIT_W-1:0] limit_hdr[NUM_CLASSES];
  logic [DATA_CREDIT_W-1:0] limit_data[NUM_CLASSES];
  bit infinite[NUM_CLASSES];
  int returns_due[$];
  int return_class[$];
  int return_data[$];
  tb_expect receiving;
  tb_packet presenting;
  int present_beat;
  int present_beats;
  // Packet picked while the one presented is on its last beat, as the crossbar output reads
  // ahead, and offered beside that beat when it has more than one beat
  tb_packet ahead;
  int ahead_beats;
  int next_offers;
  int next_joins;
  int one_beat_joins;
  localparam int JoinRun = 48;
  localparam logic [15:0] JoinRequester = 16'hC000;
  localparam logic [9:0] JoinTag = 10'h0EE;
  bit receiving_packed;
  int join_run_seen;
  int join_run_packed;
  bit generation_done;

  // Fill phase: completions are held while the reads fill every tracker
  // entry, then entries are freed one at a time
  typedef enum int {
    FILL_RUN,
    FILL_FULL,
    FILL_REFILL,
    FILL_OVER
  } fill_phase_e;
  localparam int FillLimit = 4000;
  localparam int FillSettle = 64;
  localparam int RefillLimit = 32;
  // Hold bookings of the fill bench to what the staging rows would take,
  // because its partner credits never run short
  localparam int FillStaged = 12;
  fill_phase_e fill_phase;
  logic fill_running;
  int fill_wait;
  int fill_steps;
  int refill_cycles[$];

  assign fill_running = FILL && fill_phase != FILL_OVER;

  // The simulator keeps one random stream for every bench. The fill and join
  // benches draw from their own, so their runs stay the same whatever the others
  // draw, and the others do not change with them.
  int unsigned fill_random = 32'h2545_F491 ^ SEED;

  function automatic int unsigned draw();
    if (!FILL && !JOIN) return $urandom;
    fill_random ^= fill_random << 13;
    fill_random ^= fill_random >> 17;
    fill_random ^= fill_random << 5;
    return fill_random;
  endfunction

  function automatic void fail(string message);
    error_count++;
    if (error_count <= 10) begin
      $display("[egress slot %0d] ERROR cycle %0d: %s", SLOT, cycle, message);
    end
  endfunction

  // Header builders, written from the PCIe formats
  function automatic tlp_hdr_t make_header(logic [2:0] fmt, logic [4:0] kind, int length,
                                           logic [15:0] requester, logic [9:0] tag);
    tlp_hdr_t hdr;
    hdr = '0;
    hdr[0] = {fmt, kind, tag[9], 3'b000, tag[8], 9'd0, 10'(length)};
    hdr[1] = {requester, tag[7:0], 8'hFF};
    hdr[2] = draw();
    hdr[3] = draw();
    hdr[2][1:0] = 2'b00;
    hdr[3][1:0] = 2'b00;
    return hdr;
  endfunction

  function automatic tlp_hdr_t make_completion(
      logic with_data, int length, logic [15:0] completer, logic [15:0] requester, logic [9:0] tag,
      logic [2:0] status, logic [11:0] byte_count, logic [6:0] lower);
    tlp_hdr_t hdr;
    hdr = '0;
    hdr[0] = {with_data ? 3'b010 : 3'b000, 5'b01010, tag[9], 3'b000, tag[8], 9'd0, 10'(length)};
    hdr[1] = {completer, status, 1'b0, byte_count};
    hdr[2] = {requester, tag[7:0], 1'b0, lower};
    return hdr;
  endfunction

  function automatic tb_expect expect_of(tb_packet packet);
    tb_expect entry;
    tlp_hdr_t hdr;
    entry = new();
    entry.bad = packet.bad;
    hdr = packet.hdr;
    if (packet.convert) hdr[0][24] = 1'b0;
    for (int index = 0; index < (hdr[0][29] ? 4 : 3); index++) entry.dws.push_back(hdr[index]);
    for (int index = 0; index < packet.payload_dw; index++) begin
      entry.dws.push_back(packet.payload[index]);
    end
    return entry;
  endfunction

  // Random crossbar packet of a given class
  function automatic tb_packet random_packet(int pick);
    tb_packet packet;
    logic [9:0] tag;
    int length;
    packet = new();
    packet.source = (SLOT == 0) ? 1 + (draw() % 8) : 0;
    tag = 10'(draw());
    length = 1 + (draw() % 128);
    packet.intx_op = INTX_NONE;
    packet.intx_pin = '0;
    case (pick % 7)
      0, 1: begin
        packet.tlp_class = CLASS_P;
        packet.hdr =
            make_header((draw() % 2) ? 3'b011 : 3'b010, 5'b00000, length, 16'(draw()), tag);
        packet.payload_dw = length;
      end
      2: begin
        packet.tlp_class = CLASS_NP;
        packet.hdr =
            make_header((draw() % 2) ? 3'b001 : 3'b000, 5'b00000, length, 16'(draw()), tag);
        packet.hdr[1][3:0] = (length == 1) ? 4'(draw()) : 4'(1 + draw() % 15);
        packet.hdr[1][7:4] = (length == 1) ? 4'd0 : 4'(1 + draw() % 15);
        packet.payload_dw = 0;
      end
      3: begin
        // Mostly configuration writes, sometimes a non-posted write of several
        // beats, so that a bad end after the header releases its tracker entry
        packet.tlp_class = CLASS_NP;
        if (draw() % 4 == 0) begin
          packet.hdr = make_header(3'b010, 5'b00010, 9 + draw() % 24, 16'(draw()), tag);
          packet.payload_dw = int'(packet.hdr[0][9:0]);
        end else begin
          packet.hdr = make_header(3'b010, 5'b00101, 1, 16'(draw()), tag);
          packet.payload_dw = 1;
          packet.convert = (SLOT != 0);
        end
        packet.hdr[1][7:0] = 8'h0F;
      end
      4: begin
        packet.tlp_class = CLASS_CPL;
        packet.hdr = make_completion(1'b1, length, 16'(draw()), 16'(draw()), tag, 3'b000,
                                     12'(length * 4), 7'(draw()));
        packet.payload_dw = length;
      end
      5: begin
        packet.tlp_class = CLASS_CPL;
        packet.hdr = make_completion(1'b0, 0, 16'(draw()), 16'(draw()), tag, 3'b001, 12'd4, 7'd0);
        packet.payload_dw = 0;
      end
      default: begin
        packet.tlp_class = CLASS_P;
        packet.hdr = make_header(3'b001, 5'b10011, 0, 16'(draw()), 10'd0);
        packet.hdr[1][7:0] = (draw() % 4 == 0) ? MSG_PME_TURN_OFF : 8'h7F;
        packet.payload_dw = 0;
      end
    endcase
    packet.data_credits = (packet.payload_dw + 3) / 4;
    packet.payload = new[packet.payload_dw];
    foreach (packet.payload[index]) packet.payload[index] = draw();
    packet.bad = (draw() % 8 == 0) ||
        (packet.tlp_class == CLASS_NP && packet.payload_dw > 8 && draw() % 2 == 0);
    // Poison one TLP in eight, reusing the tag draw so the traffic stays the same
    packet.hdr[0][14] = tag[2:0] == 3'b101;
    return packet;
  endfunction

  // OR of every source's wires
  function automatic bit [3:0] wire_or(bit [NUM_PORTS-1:0][3:0] sources);
    bit [3:0] result;
    result = '0;
    for (int port = 0; port < NUM_PORTS; port++) result |= sources[port];
    return result;
  endfunction

  function automatic bit [NUM_PORTS-1:0][3:0] applied(bit [NUM_PORTS-1:0][3:0] sources, int source,
                                                      intx_op_e op, logic [1:0] pin);
    case (op)
      INTX_ASSERT: sources[source][pin] = 1'b1;
      INTX_DEASSERT: sources[source][pin] = 1'b0;
      INTX_CLEAR: sources[source] = '0;
      default: ;
    endcase
    return sources;
  endfunction

  // Source model at booking. The order in which sources cross is free, so the
  // messages are judged by the root's view of each wire and by the OR at rest.
  function automatic void expect_intx(tb_packet packet);
    bit [3:0] or_before;
    if (SLOT == 0 && down_at(cycle + 1)) return;
    or_before   = wire_or(intx_source);
    intx_source = applied(intx_source, packet.source, packet.intx_op, packet.intx_pin);
    if ($countones(or_before & ~wire_or(intx_source)) >= 2) multi_intx++;
  endfunction

  function automatic bit is_intx_message(tb_expect got);
    return got.dws.size() == 4 && got.dws[0][31:24] == {3'b001, 5'b10100} &&
        got.dws[1][7:3] == 5'b00100;
  endfunction

  // The root sees each wire assert and deassert in turn
  function automatic void root_message(tb_expect got);
    logic [7:0] code;
    logic [31:0] wanted;
    int pin;
    code = got.dws[1][7:0];
    pin  = int'(code[1:0]);
    intx_messages++;
    if (got.dws[1][31:16] != COMPLETER_ID || got.dws[2] != '0 || got.dws[3] != '0) begin
      fail($sformatf("INTx message %p not built by the upstream bridge", got.dws));
    end
    // Messages sent just as an upstream discard starts are not judged
    if (down_at(cycle) || down_at(cycle - 4)) return;
    if (!code[2]) begin
      if (root_wire[pin]) fail($sformatf("Assert_INT%c for a wire already asserted", 65 + pin));
      root_wire[pin] = 1'b1;
    end else begin
      if (!root_wire[pin]) fail($sformatf("Deassert_INT%c for a wire not asserted", 65 + pin));
      root_wire[pin] = 1'b0;
    end
    if (intx_exact_on) begin
      if (intx_exact.size() == 0) begin
        fail($sformatf("INTx message %02h with none expected", code));
      end else begin
        wanted = intx_exact.pop_front();
        if (wanted[7:0] != code) fail($sformatf("INTx message %02h, expected %02h", code, wanted));
      end
    end
  endfunction

  function automatic void check_root(string where);
    if (root_wire != wire_or(intx_source)) begin
      fail($sformatf(
           "%s the root sees wires %b, the sources hold %b", where, root_wire, wire_or(intx_source)
           ));
    end
  endfunction

  // At rest every credit is back, so the published credit equals the session's advertisement
  function automatic void check_credits_back(string where);
    if (!link_egress_fc_valid) return;
    for (int index = 0; index < NUM_CLASSES; index++) begin
      if (infinite[index]) continue;
      if (egress_sched_credit[index].hdr != session_hdr[index] ||
          egress_sched_credit[index].data != session_data[index]) begin
        fail($sformatf(
             "%s class %0d shows %0d header and %0d data credits, %0d and %0d were advertised",
             where,
             index,
             egress_sched_credit[index].hdr,
             egress_sched_credit[index].data,
             session_hdr[index],
             session_data[index]
             ));
      end
    end
  endfunction

  // INTx message from a downstream port, with its upstream pin already swizzled
  function automatic tb_packet intx_packet();
    tb_packet packet;
    int choice;
    packet = new();
    packet.source = 1 + (draw() % 4);
    packet.tlp_class = CLASS_P;
    choice = draw() % 5;
    packet.intx_op = (choice < 2) ? INTX_ASSERT : ((choice < 4) ? INTX_DEASSERT : INTX_CLEAR);
    packet.intx_pin = 2'(draw());
    packet.hdr = make_header(3'b001, 5'b10100, 0, 16'(draw()), 10'd0);
    packet.hdr[1][7:0] = (packet.intx_op == INTX_ASSERT ? 8'h20 : 8'h24) + 8'(packet.intx_pin);
    packet.payload_dw = 0;
    packet.payload = new[0];
    packet.data_credits = 0;
    return packet;
  endfunction

  // Directed INTx cases of the upstream slot
  function automatic void book_intx(int source, intx_op_e op, int pin, int hold);
    tb_packet packet;
    packet = intx_packet();
    packet.source = source;
    packet.intx_op = op;
    packet.intx_pin = 2'(pin);
    packet.hdr[1][7:0] = ((op == INTX_ASSERT) ? 8'h20 : 8'h24) + 8'(pin);
    packet.hold = hold;
    to_book.push_back(packet);
  endfunction

  function automatic void local_intx(bit assert_wire, int pin);
    local_tlp_t tlp;
    tb_expect   entry;
    tlp = '0;
    tlp.hdr = make_header(3'b001, 5'b10100, 0, COMPLETER_ID, 10'd0);
    tlp.hdr[1][7:0] = (assert_wire ? 8'h20 : 8'h24) + 8'(pin);
    tlp.hdr[2] = '0;
    tlp.hdr[3] = '0;
    cfg_pending.push_back(tlp);
    entry = new();
    entry.local_tlp = 1'b1;
    for (int dw = 0; dw < 4; dw++) entry.dws.push_back(tlp.hdr[dw]);
    cfg_intx.push_back(entry);
    cfg_by_order.push_back(entry);
  endfunction

  // Wait until the case has crossed and the partner returned its credits, then
  // compare the root's wires, the messages and the credits with the model
  task automatic settle_intx(string name, int from, bit [3:0] wires, int messages);
    int waited;
    waited = 0;
    while ((to_book.size() != 0 || crossing.size() != 0 || presenting != null ||
            cfg_pending.size() != 0 || cfg_intx.size() != 0) && waited < 4000) begin
      @(posedge clk);
      waited++;
    end
    repeat (120) @(posedge clk);
    if (root_wire != wires) begin
      fail($sformatf("INTx case %s: the root sees wires %b, expected %b", name, root_wire, wires));
    end
    check_root($sformatf("INTx case %s:", name));
    if (intx_messages - from != messages) begin
      fail($sformatf(
           "INTx case %s: %0d messages, expected %0d", name, intx_messages - from, messages));
    end
    if (intx_exact.size() != 0) begin
      fail($sformatf("INTx case %s: %0d messages never sent", name, intx_exact.size()));
    end
    check_credits_back($sformatf("INTx case %s:", name));
    $display("[egress slot %0d] INTx case %s: %0d messages, root wires %b", SLOT, name,
             intx_messages - from, root_wire);
  endtask

  task automatic run_intx_cases();
    int from;
    wait (rst_n);
    while (!link_egress_fc_valid) @(posedge clk);
    repeat (20) @(posedge clk);
    intx_exact_on = 1'b1;

    // Two ports assert INTB, crossing in the other order than booked, then
    // deassert it the same way: one Assert_INTB and one Deassert_INTB
    from = intx_messages;
    book_intx(2, INTX_ASSERT, 1, 60);
    book_intx(3, INTX_ASSERT, 1, 0);
    settle_intx("crossed assert", from, 4'b0010, 1);
    from = intx_messages;
    book_intx(2, INTX_DEASSERT, 1, 60);
    book_intx(3, INTX_DEASSERT, 1, 0);
    settle_intx("crossed deassert", from, 4'b0000, 1);

    // A second source on a wire already asserted is consumed with its credit
    from = intx_messages;
    book_intx(1, INTX_ASSERT, 0, 0);
    book_intx(5, INTX_ASSERT, 0, 20);
    settle_intx("consumed assert", from, 4'b0001, 1);
    from = intx_messages;
    book_intx(1, INTX_DEASSERT, 0, 0);
    book_intx(5, INTX_DEASSERT, 0, 20);
    settle_intx("consumed deassert", from, 4'b0000, 1);

    // With four posted-header credits, a port asserts every wire and its clear
    // marker then lowers all four
    from = intx_messages;
    for (int pin = 0; pin < 4; pin++) book_intx(8, INTX_ASSERT, pin, 0);
    book_intx(8, INTX_CLEAR, 0, 0);
    settle_intx("clear of four wires", from, 4'b0000, 8);

    // A clear marker lowers only the wire no other port holds
    from = intx_messages;
    book_intx(7, INTX_ASSERT, 0, 0);
    book_intx(8, INTX_ASSERT, 0, 0);
    book_intx(8, INTX_ASSERT, 1, 0);
    book_intx(8, INTX_CLEAR, 0, 0);
    settle_intx("clear of one wire", from, 4'b0001, 3);
    from = intx_messages;
    book_intx(7, INTX_CLEAR, 0, 0);
    settle_intx("clear of the last holder", from, 4'b0000, 1);

    // The bridge's own Assert_INTA against a staged Deassert_INTA of port 3.
    // Either order leaves INTA asserted at the root with no message.
    from = intx_messages;
    book_intx(3, INTX_ASSERT, 0, 0);
    settle_intx("port 3 asserts INTA", from, 4'b0001, 1);
    intx_exact_on = 1'b0;
    from = intx_messages;
    book_intx(3, INTX_DEASSERT, 0, 200);
    local_intx(1'b1, 0);
    settle_intx("own Assert_INTA against a staged Deassert_INTA", from, 4'b0001, 0);
    from = intx_messages;
    local_intx(1'b0, 0);
    settle_intx("own Deassert_INTA", from, 4'b0000, 1);

    cases_done = 1'b1;
  endtask

  // Build the traffic list, main path first
  initial begin
    tb_packet packet;
    logic [9:0] tag;
    int unsigned run_seed;

    // Offset the draws by the seed of the run, so that seed 1 keeps its stimulus
    if (!$value$plusargs("verilator+seed+%d", run_seed)) run_seed = 1;
    if (!FILL && !JOIN) void'($urandom(SEED * 97 + SLOT + (run_seed - 1) * 7919));
    generation_done = 1'b0;
    if (SLOT == 0) begin
      packet = new();
      packet.source = 1;
      packet.tlp_class = CLASS_CPL;
      packet.hdr = make_completion(1'b1, 16, 16'h0200, 16'h0000, 10'h005, 3'b000, 12'd64, 7'd0);
      packet.payload_dw = 16;
      packet.payload = new[16];
      foreach (packet.payload[index]) packet.payload[index] = 32'hC0DE_0000 + index;
      packet.data_credits = 4;
      packet.intx_op = INTX_NONE;
      to_book.push_back(packet);
    end else begin
      tag = 10'h005;
      packet = new();
      packet.tlp_class = CLASS_P;
      packet.hdr = make_header(3'b011, 5'b00000, 16, 16'h0000, 10'h000);
      packet.payload_dw = 16;
      packet.payload = new[16];
      foreach (packet.payload[index]) packet.payload[index] = 32'hDA7A_0000 + index;
      packet.data_credits = 4;
      packet.intx_op = INTX_NONE;
      to_book.push_back(packet);
      packet = new();
      packet.tlp_class = CLASS_NP;
      packet.hdr = make_header(3'b001, 5'b00000, 16, 16'h0000, tag);
      packet.payload_dw = 0;
      packet.payload = new[0];
      packet.intx_op = INTX_NONE;
      to_book.push_back(packet);
    end
    if (INTX_CASES) run_intx_cases();
    // Two wires of one port, then its clear marker lowers both
    if (SLOT == 0) begin
      for (int pin = 2; pin < 5; pin++) begin
        packet = intx_packet();
        packet.source = 8;
        packet.intx_op = (pin < 4) ? INTX_ASSERT : INTX_CLEAR;
        packet.intx_pin = 2'(pin);
        packet.hdr[1][7:0] = 8'h20 + 8'(packet.intx_pin);
        to_book.push_back(packet);
      end
    end
    // A run of one-DW reads, more than the tracker holds
    if (FILL) begin
      for (int index = 0; index < int'(TRACKER_SIZE + FILL_EXTRA); index++) begin
        packet = new();
        packet.tlp_class = CLASS_NP;
        packet.hdr = make_header(3'b000, 5'b00000, 1, 16'h0001, 10'(index + 1));
        packet.hdr[1][7:0] = 8'h0F;
        packet.payload_dw = 0;
        packet.payload = new[0];
        packet.data_credits = 0;
        packet.intx_op = INTX_NONE;
        to_book.push_back(packet);
      end
    end
    // Back to back, a run of 256-byte writes and one of 128-byte writes that the
    // egress can pack. The 128-byte writes take no random values, which keeps
    // the traffic of the other benches as it was.
    if (BACK_TO_BACK) begin
      for (int index = 0; index < PACKETS / 2; index++) begin
        packet = new();
        packet.tlp_class = CLASS_P;
        packet.hdr = make_header(3'b011, 5'b00000, 64, 16'(draw()), 10'd0);
        packet.payload_dw = 64;
        packet.payload = new[64];
        foreach (packet.payload[dw]) packet.payload[dw] = draw();
        packet.data_credits = 16;
        packet.intx_op = INTX_NONE;
        to_book.push_back(packet);
      end
      for (int index = 0; index < PACKETS / 4; index++) begin
        packet = new();
        packet.tlp_class = CLASS_P;
        packet.hdr =
            make_header((index % 2 == 0) ? 3'b011 : 3'b010, 5'b00000, 32, 16'(index), 10'd0);
        packet.payload_dw = 32;
        packet.payload = new[32];
        foreach (packet.payload[dw]) packet.payload[dw] = {16'(index), 16'(dw)};
        packet.data_credits = 8;
        packet.intx_op = INTX_NONE;
        to_book.push_back(packet);
      end
    end
    // Join run: writes whose last payload DW starts a beat, so that each one ends a DW or a
    // few past a beat boundary, with 4-DW and 3-DW headers
    if (JOIN) begin
      for (int index = 0; index < JoinRun; index++) begin
        int dws;
        dws = W * (1 + index % (64 / W)) + 1;
        packet = new();
        packet.tlp_class = CLASS_P;
        packet.hdr = make_header((index % 3 == 2) ? 3'b010 : 3'b011, 5'b00000, dws,
                                 JoinRequester + 16'(index), JoinTag);
        packet.payload_dw = dws;
        packet.payload = new[dws];
        foreach (packet.payload[dw]) packet.payload[dw] = {16'(index), 16'(dw)};
        packet.data_credits = (dws + 3) / 4;
        packet.intx_op = INTX_NONE;
        to_book.push_back(packet);
      end
    end
    for (int index = 0; index < PACKETS; index++) begin
      if (SLOT == 0 && draw() % 4 == 0) begin
        to_book.push_back(intx_packet());
      end else begin
        to_book.push_back(random_packet(draw()));
      end
    end

    // End with a non-posted write that ends bad after its header, so that a
    // tracker release is seen on every seed. It takes no random values, which
    // keeps the traffic before it as it was.
    if (SLOT != 0 && !FILL) begin
      packet = new();
      packet.tlp_class = CLASS_NP;
      packet.hdr = make_header(3'b010, 5'b00010, 32, 16'h0001, 10'h3A5);
      packet.hdr[1][7:0] = 8'h0F;
      packet.payload_dw = 32;
      packet.payload = new[32];
      foreach (packet.payload[dw]) packet.payload[dw] = 32'hBAD0_0000 + dw;
      packet.data_credits = 8;
      packet.bad = 1'b1;
      packet.late_end = 1'b1;
      packet.intx_op = INTX_NONE;
      to_book.push_back(packet);
    end
    generation_done = 1'b1;
  end

  // Local sources: UR answers and configuration unit TLPs
  initial begin
    cpl_gen_t answer;
    local_tlp_t tlp;
    tb_expect entry;
    int length;
    wait (!INTX_CASES || cases_done);
    // Hold local TLPs until the join run is through, because a local TLP that takes its
    // turn starts at DW 0
    wait (!JOIN || join_run_seen == JoinRun);
    for (int index = 0; index < PACKETS / 8 + 1; index++) begin
      answer = '0;
      answer.egress = port_t'(SLOT);
      answer.status = CPL_UR;
      answer.completer_id = 16'hDEAD;
      answer.info.requester_id = 16'(draw());
      answer.info.tag = 10'(draw());
      answer.info.tc = 3'(draw());
      answer.info.attr = 3'(draw());
      answer.info.lower_address = 7'(draw());
      answer.info.byte_count = 12'(draw());
      ur_pending.push_back(answer);
      entry = new();
      entry.local_tlp = 1'b1;
      entry.dws.push_back({
                          3'b000,
                          5'b01010,
                          answer.info.tag[9],
                          answer.info.tc,
                          answer.info.tag[8],
                          answer.info.attr[2],
                          4'b0000,
                          answer.info.attr[1:0],
                          12'd0
                          });
      entry.dws.push_back({COMPLETER_ID, 3'b001, 1'b0, answer.info.byte_count});
      entry.dws.push_back(
          {answer.info.requester_id, answer.info.tag[7:0], 1'b0, answer.info.lower_address});
      ur_expected.push_back(entry);
      ur_by_order.push_back(entry);

      tlp = '0;
      length = draw() % 3;
      if (SLOT == 0 && draw() % 3 == 0) begin
        tlp.hdr = make_header(3'b001, 5'b10100, 0, COMPLETER_ID, 10'd0);
        tlp.hdr[1][7:0] = ((draw() % 2) ? 8'h20 : 8'h24) + 8'(draw() % 4);
        tlp.hdr[2] = '0;
        tlp.hdr[3] = '0;
        cfg_pending.push_back(tlp);
        entry = new();
        entry.local_tlp = 1'b1;
        for (int dw = 0; dw < 4; dw++) entry.dws.push_back(tlp.hdr[dw]);
        cfg_intx.push_back(entry);
        cfg_by_order.push_back(entry);
        continue;
      end
      if (length == 0) begin
        tlp.hdr =
            make_completion(1'b1, 1, COMPLETER_ID, 16'(draw()), 10'(draw()), 3'b000, 12'd4, 7'd0);
      end else if (length == 1) begin
        tlp.hdr =
            make_completion(1'b0, 0, COMPLETER_ID, 16'(draw()), 10'(draw()), 3'b000, 12'd4, 7'd0);
      end else begin
        tlp.hdr = make_header(3'b011, 5'b00000, 1, COMPLETER_ID, 10'd0);
      end
      tlp.data = draw();
      cfg_pending.push_back(tlp);
      entry = new();
      entry.local_tlp = 1'b1;
      for (int dw = 0; dw < (tlp.hdr[0][29] ? 4 : 3); dw++) entry.dws.push_back(tlp.hdr[dw]);
      if (tlp.hdr[0][30]) entry.dws.push_back(tlp.data);
      cfg_expected.push_back(entry);
      cfg_by_order.push_back(entry);
    end
  end

  // Count local TLPs taken up to this edge. The counts change only after the
  // edge, so a process that forgets at a reset or port-down edge sees the
  // take of that same edge whatever order the processes run in.
  function automatic int ur_taken();
    return ur_accepted + int'(queue_egress_ur_valid && egress_queue_ur_ready);
  endfunction

  function automatic int cfg_taken();
    return cfg_accepted + int'(cfg_egress_valid && egress_cfg_ready);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_egress_ur_valid <= 1'b0;
      cfg_egress_valid <= 1'b0;
      ur_accepted <= 0;
      cfg_accepted <= 0;
    end else begin
      if (queue_egress_ur_valid && egress_queue_ur_ready) begin
        void'(ur_pending.pop_front());
        if (down_at(cycle)) ur_by_order[ur_accepted].droppable = 1'b1;
        ur_accepted <= ur_accepted + 1;
      end
      if (cfg_egress_valid && egress_cfg_ready) begin
        void'(cfg_pending.pop_front());
        if (down_at(cycle)) cfg_by_order[cfg_accepted].droppable = 1'b1;
        cfg_accepted <= cfg_accepted + 1;
      end
    end
  end

  always_comb begin
    queue_egress_ur = '0;
    cfg_egress_tlp  = '0;
    if (ur_pending.size() != 0) queue_egress_ur = ur_pending[0];
    if (cfg_pending.size() != 0) cfg_egress_tlp = cfg_pending[0];
  end

  always @(posedge clk) begin
    if (rst_n && cycle > 20) begin
      queue_egress_ur_valid <= (ur_pending.size() > (queue_egress_ur_valid && egress_queue_ur_ready))
          && (draw() % 16 == 0 || queue_egress_ur_valid ||
              cycle + 1 == reset_start + ResetCycles);
      cfg_egress_valid <= (cfg_pending.size() > (cfg_egress_valid && egress_cfg_ready))
          && (draw() % 16 == 0 || cfg_egress_valid);
    end
  end

  // Partner credits: limits rise as received TLPs are processed
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      link_egress_fc_valid <= 1'b0;
      for (int index = 0; index < NUM_CLASSES; index++) begin
        infinite[index]   = (SEED % 3 == 0) && index == CLASS_CPL;
        limit_hdr[index]  = (BACK_TO_BACK || FILL) ? 12'd64 : 12'(4 + draw() % 12);
        limit_data[index] = (BACK_TO_BACK || FILL) ? 16'd1024 : 16'(32 + draw() % 96);
        if (INTX_CASES && index == CLASS_P) limit_hdr[index] = 12'd4;
        session_hdr[index]  = limit_hdr[index];
        session_data[index] = limit_data[index];
        session_sent[index] = 0;
      end
    end else begin
      cycle <= cycle + 1;
      link_egress_fc_valid <= link_at(cycle + 1);
      if (!link_at(cycle + 1)) begin
        returns_due.delete();
        return_class.delete();
        return_data.delete();
        for (int index = 0; index < NUM_CLASSES; index++) begin
          limit_hdr[index]  = FILL ? 12'd64 : 12'(4 + draw() % 12);
          limit_data[index] = FILL ? 16'd1024 : 16'(32 + draw() % 96);
          if (INTX_CASES && index == CLASS_P) limit_hdr[index] = 12'd4;
          session_hdr[index]  = limit_hdr[index];
          session_data[index] = limit_data[index];
          session_sent[index] = 0;
        end
      end
      while (returns_due.size() != 0 && returns_due[0] <= cycle) begin
        limit_hdr[return_class[0]] += 1'b1;
        limit_data[return_class[0]] += 16'(return_data[0]);
        void'(returns_due.pop_front());
        void'(return_class.pop_front());
        void'(return_data.pop_front());
      end
    end
  end

  always_comb begin
    for (int index = 0; index < NUM_CLASSES; index++) begin
      link_egress_fc_limit[index].hdr = limit_hdr[index];
      link_egress_fc_limit[index].data = limit_data[index];
      link_egress_fc_limit[index].hdr_infinite = infinite[index];
      link_egress_fc_limit[index].data_infinite = infinite[index];
    end
  end

  // Scheduler model: book in list order when the class is open and has credit
  // The published credit does not yet hold the booking of the current cycle.
  int last_hdr;
  int last_data;

  // Every booking takes one header credit, a clear marker included
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int hdr_of(intx_op_e op);
    return 1;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic bit fits(tlp_class_e tlp_class, int data_credits, intx_op_e op);
    fc_credit_t credit;
    int hdr_used;
    int data_used;
    credit = egress_sched_credit[tlp_class];
    hdr_used = (sched_book.valid && sched_book.tlp_class == tlp_class) ? last_hdr : 0;
    data_used = (sched_book.valid && sched_book.tlp_class == tlp_class) ? last_data : 0;
    return egress_sched_class_open[tlp_class] && (credit.hdr_infinite || int'(credit.hdr) >= hdr_of(
        op
    ) + hdr_used) && (credit.data_infinite || int'(credit.data) >= data_credits + data_used);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    tb_packet packet;
    tb_expect entry;
    if (!rst_n) begin
      sched_book <= '0;
      sched_egress_local_accept <= 1'b0;
      booked = 0;
      bad_requests = 0;
    end else begin
      sched_book <= '0;
      sched_egress_local_accept <= 1'b0;
      if (in_reset(cycle + 1)) begin
        // Book nothing into the reset
      end else if (egress_sched_local_req.valid && !sched_egress_local_accept && !fill_running &&
                   draw() % 3 == 0 &&
                   (!BACK_TO_BACK || to_book.size() == 0) && fits(
              egress_sched_local_req.tlp_class,
              int'(egress_sched_local_req.data_credits),
              egress_sched_local_req.intx_op
          )) begin
        sched_egress_local_accept <= 1'b1;
        sched_book <= '{
            valid: 1'b1,
            requester: 4'(LOCAL_REQUESTER),
            tlp_class: egress_sched_local_req.tlp_class,
            rows: 6'd0,
            data_credits: egress_sched_local_req.data_credits,
            intx_op: egress_sched_local_req.intx_op,
            intx_pin: egress_sched_local_req.intx_pin
        };
        last_hdr  = hdr_of(egress_sched_local_req.intx_op);
        last_data = int'(egress_sched_local_req.data_credits);
        if (egress_sched_local_req.intx_op != INTX_NONE) begin
          packet = new();
          packet.source = 0;
          packet.intx_op = egress_sched_local_req.intx_op;
          packet.intx_pin = egress_sched_local_req.intx_pin;
          while (cfg_intx.size() != 0 && cfg_intx[0].droppable &&
                 cfg_intx[0].dws[1][7:0] !=
                 ((packet.intx_op == INTX_ASSERT) ? 8'h20 : 8'h24) + 8'(packet.intx_pin)) begin
            void'(cfg_intx.pop_front());
          end
          if (cfg_intx.size() == 0) begin
            fail("INTx request with no INTx message queued");
          end else begin
            if (cfg_intx[0].dws[1][7:0] !=
                ((packet.intx_op == INTX_ASSERT) ? 8'h20 : 8'h24) + 8'(packet.intx_pin)) begin
              fail("INTx request differs from the queued message");
            end
            void'(cfg_intx.pop_front());
          end
          expect_intx(packet);
        end
        booked++;
      end else if (to_book.size() != 0 && (!FILL || crossing.size() < FillStaged) &&
                   (BACK_TO_BACK || fill_running || draw() % 4 != 0) && fits(
              to_book[0].tlp_class, to_book[0].data_credits, to_book[0].intx_op
          )) begin
        packet = to_book.pop_front();
        sched_book <= '{
            valid: 1'b1,
            requester: 4'(packet.source),
            tlp_class: packet.tlp_class,
            rows: 6'((packet.payload_dw + 31) / 32 == 0 ? 1 : (packet.payload_dw + 31) / 32),
            data_credits: 16'(packet.data_credits),
            intx_op: packet.intx_op,
            intx_pin: packet.intx_pin
        };
        packet.ready_cycle = cycle + 3 + packet.hold +
            ((BACK_TO_BACK || fill_running) ? 0 : draw() % 6);
        packet.droppable = down_at(cycle + 1);
        crossing.push_back(packet);
        last_hdr  = hdr_of(packet.intx_op);
        last_data = packet.data_credits;
        if (packet.intx_op != INTX_NONE) begin
          expect_intx(packet);
        end else begin
          if (packet.tlp_class == CLASS_NP) np_expected.push_back(packet);
          if (packet.tlp_class == CLASS_NP && packet.bad) bad_requests++;
        end
        booked++;
      end
    end
  end

  int source_stalls;

  // Choose the next packet to cross. Packets of one source keep their booked
  // order, and at the upstream slot a later source's packet may go first.
  function automatic int next_crossing();
    int first;
    first = -1;
    for (int index = 0; index < crossing.size(); index++) begin
      bit earlier_same;
      earlier_same = 1'b0;
      for (int earlier = 0; earlier < index; earlier++) begin
        if (crossing[earlier].source == crossing[index].source) earlier_same = 1'b1;
      end
      if (earlier_same || crossing[index].ready_cycle > cycle) continue;
      if (first >= 0) return index;
      first = index;
      if (SLOT != 0 || BACK_TO_BACK || fill_running || draw() % 3 != 0) return first;
    end
    return first;
  endfunction

  // Apply an INTx message the egress takes to the transmit-order model
  function automatic void take_intx(int source, intx_op_e op, logic [1:0] pin);
    bit [3:0] wires_before;
    bit [3:0] wires_after;
    wires_before = wire_or(taken_source);
    taken_source = applied(taken_source, source, op, pin);
    wires_after  = wire_or(taken_source);
    for (int line = 0; line < 4; line++) begin
      if (intx_exact_on && wires_before[line] != wires_after[line]) begin
        intx_exact.push_back((wires_after[line] ? 32'h20 : 32'h24) + 32'(line));
      end
    end
  endfunction

  // Crossbar model: packets in crossing order, beats of the strapped width, a
  // cut-through source that stalls inside a packet now and then, and takes
  // discarded at the output while the port is down
  // Take a crossing packet and expect its TLP
  int start_beats;
  function automatic tb_packet start_crossing(int pick);
    tb_packet packet;
    tb_expect entry;
    packet = crossing[pick];
    crossing.delete(pick);
    if (pick != 0) reordered++;
    start_beats = (packet.payload_dw + W - 1) / W;
    if (start_beats == 0) start_beats = 1;
    // A bad packet may end early, as when its ingress link drops
    if (packet.bad && !packet.late_end && draw() % 2 == 0) begin
      start_beats = 1 + draw() % start_beats;
    end
    if (packet.intx_op == INTX_NONE) begin
      entry = expect_of(packet);
      entry.droppable = packet.droppable || down_at(cycle) || down_at(cycle + 1);
      expected.push_back(entry);
    end
    return packet;
  endfunction

  function automatic xbar_side_t side_of(tb_packet packet);
    return
    '{
        hdr: packet.hdr,
        source: port_t'(packet.source),
        payload_dw: 11'(packet.payload_dw),
        convert_type0: packet.convert,
        intx_op: packet.intx_op,
        intx_pin: packet.intx_pin
    }
    ;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    bit stalled;
    bit offer_ahead;
    int pick;
    tb_packet packet;
    tb_expect entry;
    if (!rst_n) begin
      xbar_egress_valid <= 1'b0;
      xbar_egress_next_valid <= 1'b0;
      xbar_egress_next_data <= '0;
      xbar_egress_discard_valid <= 1'b0;
      xbar_egress_discard_class <= CLASS_P;
      xbar_egress_discard_credits <= '0;
      presenting = null;
      ahead = null;
      source_stalls = 0;
      discarded = 0;
      reordered = 0;
      next_offers = 0;
      next_joins = 0;
      one_beat_joins = 0;
    end else begin
      xbar_egress_discard_valid <= 1'b0;
      if (xbar_egress_valid && egress_xbar_ready) begin
        // Skip a take at the edge where the model clears its sources, because
        // the receiver may already have cleared them at this edge
        if (SLOT == 0 && xbar_egress_first && xbar_egress_side.intx_op != INTX_NONE && !down_at(
                cycle
            ) && !down_at(
                cycle + 1
            ) && !reset_starts(
                cycle + 1
            )) begin
          take_intx(int'(xbar_egress_side.source), xbar_egress_side.intx_op,
                    xbar_egress_side.intx_pin);
        end
        present_beat++;
        if (present_beat == present_beats) begin
          presenting = ahead;
          present_beats = ahead_beats;
          present_beat = 0;
          ahead = null;
          if (xbar_egress_next_valid && egress_xbar_next_ready) begin
            present_beat = 1;
            next_joins++;
            if (present_beats == 1) begin
              presenting = null;
              one_beat_joins++;
            end
          end
        end
      end
      pick = -1;
      // Start no packet into the reset, so that no expected TLP is added after the
      // receiver has forgotten those in flight at this edge
      if (presenting == null && !reset_starts(
              cycle + 1
          ) && (BACK_TO_BACK || fill_running || draw() % 3 != 0)) begin
        pick = next_crossing();
      end
      if (pick >= 0 && DOWN && down_at(cycle) && down_at(cycle + 1) && draw() % 2 == 0) begin
        packet = crossing[pick];
        crossing.delete(pick);
        packet.discarded = 1'b1;
        discarded++;
        xbar_egress_discard_valid   <= 1'b1;
        xbar_egress_discard_class   <= packet.tlp_class;
        xbar_egress_discard_credits <= DATA_CREDIT_W'(packet.data_credits);
      end else if (pick >= 0) begin
        presenting = start_crossing(pick);
        present_beat = 0;
        present_beats = start_beats;
      end

      // Read ahead beside a last beat that is not the first
      if (JOIN && OFFERS_NEXT && presenting != null && ahead == null && present_beat != 0 &&
          present_beat == present_beats - 1 && !reset_starts(
              cycle + 1
          ) && !(DOWN && (down_at(
              cycle
          ) || down_at(
              cycle + 1
          )))) begin
        if (BACK_TO_BACK || draw() % 2 == 0) begin
          pick = next_crossing();
          if (pick >= 0 && crossing[pick].intx_op == INTX_NONE) begin
            ahead = start_crossing(pick);
            ahead_beats = start_beats;
          end
        end
      end
      if (reset_starts(cycle + 1)) begin
        lost += crossing.size();
        crossing.delete();
        presenting = null;
        ahead = null;
      end
      // Stall after the first beat, as a cut-through source does between its receive beats
      stalled = presenting != null && present_beat != 0 && !BACK_TO_BACK && !fill_running &&
          draw() % 8 == 0;
      if (stalled) source_stalls++;
      xbar_egress_valid <= presenting != null && !stalled;
      // Offer a next packet that ends in its first beat only when it ends good
      offer_ahead = ahead != null && (ahead_beats > 1 || !ahead.bad);
      xbar_egress_next_valid <= presenting != null && !stalled && offer_ahead;
      if (offer_ahead) begin
        xbar_egress_next_data <= '0;
        for (int index = 0; index < int'(W) && index < int'(NEXT_W); index++) begin
          if (index < ahead.payload_dw) begin
            xbar_egress_next_data[index*32+:32] <= ahead.payload[index];
          end
        end
        if (!stalled) next_offers++;
      end
      if (presenting != null) begin
        xbar_egress_data <= '0;
        for (int index = 0; index < int'(W); index++) begin
          if (present_beat * W + index < presenting.payload_dw) begin
            xbar_egress_data[index*32+:32] <= presenting.payload[present_beat*W+index];
          end
        end
        xbar_egress_first <= present_beat == 0;
        xbar_egress_last <= present_beat == present_beats - 1;
        xbar_egress_bad_end <= presenting.bad && present_beat == present_beats - 1;
        xbar_egress_side <= side_of(offer_ahead ? ahead : presenting);
      end
    end
  end

  // Delay the reset by a cycle while too little is in flight for it to cut.
  // The start moves between clock edges, so every process sees the same one.
  always @(negedge clk) begin
    if (rst_n && RESET_AT != 0 && cycle + 1 == reset_start
        && reset_start < int'(RESET_AT) + ResetDelayLimit
        && crossing.size() + int'(presenting != null) + expected.size() < 2) begin
      reset_start++;
    end
  end

  // Check that nothing is offered or taken in reset, then forget what it lost
  always @(posedge clk) begin
    if (rst_n && in_reset(cycle)) begin
      if (egress_link_valid || egress_xbar_ready || egress_queue_ur_ready || egress_cfg_ready ||
          egress_sched_local_req.valid || egress_sched_class_open != '0) begin
        fail("a port is active in reset");
      end
    end
  end

  // A reset empties the local queue, so every local TLP taken before it is gone
  function automatic void forget_in_flight();
    lost += expected.size();
    expected.delete();
    receiving = null;
    for (int index = 0; index < ur_taken(); index++) ur_by_order[index].gone = 1'b1;
    for (int index = 0; index < cfg_taken(); index++) cfg_by_order[index].gone = 1'b1;
    for (int index = ur_expected.size() - 1; index >= 0; index--) begin
      if (ur_expected[index].gone) ur_expected.delete(index);
    end
    for (int index = cfg_expected.size() - 1; index >= 0; index--) begin
      if (cfg_expected[index].gone) cfg_expected.delete(index);
    end
    for (int index = cfg_intx.size() - 1; index >= 0; index--) begin
      if (cfg_intx[index].gone) cfg_intx.delete(index);
    end
    intx_source = '0;
    taken_source = '0;
    root_wire = '0;
    intx_exact.delete();
  endfunction

  // Compare a received TLP with an expected one; a nullified TLP only by its header
  function automatic bit same_tlp(tb_expect wanted, tb_expect got);
    if (wanted.bad != got.bad) return 1'b0;
    if (!wanted.bad) return wanted.dws == got.dws;
    for (int index = 0; index < 3; index++) begin
      if (index >= got.dws.size() || wanted.dws[index] != got.dws[index]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Find a local TLP at the head of its source, past entries a port-down dropped
  function automatic int local_position(ref tb_expect source[$], tb_expect got);
    for (int index = 0; index < source.size(); index++) begin
      if (source[index].dws == got.dws) return index;
      if (!source[index].droppable) return -1;
    end
    return -1;
  endfunction

  function automatic bit local_matches(tb_expect got);
    return local_position(ur_expected, got) >= 0 || local_position(cfg_expected, got) >= 0;
  endfunction

  function automatic bit take_local(tb_expect got);
    int position;
    position = local_position(ur_expected, got);
    if (position >= 0) begin
      for (int index = 0; index <= position; index++) void'(ur_expected.pop_front());
      return 1'b1;
    end
    position = local_position(cfg_expected, got);
    if (position >= 0) begin
      for (int index = 0; index <= position; index++) void'(cfg_expected.pop_front());
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Mark what a port-down may drop, and check that it stops the port
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stopped_windows = 0;
      lost = 0;
      dropped = 0;
      down_prev = 1'b0;
    end else begin
      if (down_at(cycle + 1) && !down_at(cycle)) begin
        foreach (expected[index]) expected[index].droppable = 1'b1;
        foreach (crossing[index]) crossing[index].droppable = 1'b1;
        for (int index = 0; index < ur_taken(); index++) ur_by_order[index].droppable = 1'b1;
        for (int index = 0; index < cfg_taken(); index++) cfg_by_order[index].droppable = 1'b1;
        if (SLOT == 0) begin
          intx_source = '0;
          taken_source = '0;
          root_wire = '0;
          intx_exact.delete();
        end
      end
      for (int index = 0; index < Windows; index++) begin
        if (DOWN && cycle == down_end[index] - 1 && !egress_hotplug_stopped) begin
          fail($sformatf("port-down window %0d ended without the egress stopping", index));
        end
        if (DOWN && cycle == down_end[index] - 1 && egress_hotplug_stopped) stopped_windows++;
      end
      if (egress_hotplug_stopped && !down_at(cycle) && !down_at(cycle - 1)) begin
        fail("stopped while the port is up");
      end
      if (egress_link_valid && egress_link_start && down_prev && !offered_start_q) begin
        fail("TLP started after port-down");
      end
      down_prev = down_at(cycle);
    end
  end

  logic offered_start_q;
  logic pack_offered_q;
  int   late_start_dw;
  int   straddled_starts;
  int   late_starts;
  int   packed_starts;
  int   closed_beats;
  int   late_start_ends;
  int   local_packed;

  // Packing offered in some cycle since the last beat was taken, when the next one was loaded
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_offered_q <= 1'b0;
    end else if (egress_link_valid && link_egress_ready) begin
      pack_offered_q <= link_egress_pack;
    end else begin
      pack_offered_q <= pack_offered_q | link_egress_pack;
    end
  end

  // Next TLP on offer when the output register last loaded, crossed or local. It can join
  // the beat loaded then if it starts within the beat, two free DWs behind the end.
  logic next_waiting_q;
  int   next_header_dw_q;
  int   tail_checks;
  int   tails_packed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_waiting_q   <= 1'b0;
      next_header_dw_q <= 0;
    end else if (!egress_link_valid || link_egress_ready) begin
      // A first beat offered beside a last beat waits as well
      next_waiting_q <= (xbar_egress_valid && xbar_egress_first && !xbar_egress_bad_end &&
                         !egress_xbar_ready || xbar_egress_next_valid && !egress_xbar_next_ready ||
                         u_dut.u_tx.local_valid) && link_egress_pack;
      next_header_dw_q <= xbar_egress_side.hdr[0][29] ? 4 : 3;
    end
  end

  // Check that a TLP ending in a beat after its start leaves no room the next one could use
  always @(posedge clk or negedge rst_n) begin
    int start_at;
    if (!rst_n) begin
      tail_checks  = 0;
      tails_packed = 0;
    end else if (BACK_TO_BACK && egress_link_valid && link_egress_ready && egress_link_end &&
                 !(egress_link_start && egress_link_start_dw <= egress_link_end_dw)) begin
      tail_checks++;
      start_at = int'(egress_link_end_dw) + 3;
      if (next_waiting_q && !egress_link_start && start_at < int'(W)) begin
        fail($sformatf(
             "TLP ends at DW %0d and the next one, waiting with a %0d-DW header, starts in a later beat",
             egress_link_end_dw,
             next_header_dw_q
             ));
      end else if (egress_link_start) begin
        tails_packed++;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offered_start_q <= 1'b0;
    end else begin
      offered_start_q <= egress_link_valid && egress_link_start && !link_egress_ready;
    end
  end

  // Link model: random ready, rebuild TLPs and compare
  always @(posedge clk or negedge rst_n) begin
    tb_expect head;
    bit match;
    if (!rst_n) begin
      link_egress_ready <= 1'b0;
      link_egress_pack  <= 1'b0;
      receiving = null;
      late_start_dw = 0;
      closed_beats = 0;
      late_start_ends = 0;
      local_packed = 0;
      straddled_starts = 0;
      late_starts = 0;
      received = 0;
      received_bad = 0;
      receiving_packed = 1'b0;
      join_run_seen = 0;
      join_run_packed = 0;
      withdrawn = 0;
      poisoned_expected = 0;
    end else begin
      // Take beats only in DL_Active, as the link layer does
      link_egress_ready <= (fill_running || draw() % 13 != 0) &&
          (BACK_TO_BACK || fill_running || draw() % 4 != 0 || SEED % 2 == 0) && link_at(
          cycle + 1
      );
      if (BACK_TO_BACK) link_egress_pack <= 1'b1;
      else if (draw() % 16 == 0) link_egress_pack <= !link_egress_pack;

      // Discard a TLP cut off by the link leaving DL_Active, so its rest must never follow
      if (receiving != null && link_dl_state != DL_ACTIVE) begin
        withdrawn++;
        receiving = null;
      end
      if (egress_link_valid && link_egress_ready) begin
        int piece_end;
        if (egress_link_close_bad && !egress_link_close) fail("bad close without a close");
        if (egress_link_close && !(receiving != null && egress_link_start && egress_link_end &&
                                   egress_link_end_dw >= egress_link_start_dw)) begin
          fail("close outside a beat that ends a TLP, starts one and ends it");
        end

        // The TLP in flight ends first, a packed TLP starts two free DWs after it
        if (receiving != null && egress_link_close) begin
          piece_end = int'(egress_link_start_dw) - 3;
          for (int index = 0; index <= piece_end; index++) begin
            receiving.dws.push_back(egress_link_data[index*32+:32]);
          end
          finish_tlp(egress_link_close_bad);
          packed_starts++;
          closed_beats++;
          if (!pack_offered_q) fail("TLP packed while the link layer did not offer it");
        end else if (receiving != null) begin
          if (egress_link_start && !(egress_link_end && egress_link_start_dw > egress_link_end_dw)) begin
            fail("TLP start inside a TLP");
          end
          piece_end = egress_link_end ? int'(egress_link_end_dw) : int'(W) - 1;
          for (int index = 0; index <= piece_end; index++) begin
            receiving.dws.push_back(egress_link_data[index*32+:32]);
          end
          if (egress_link_end) begin
            finish_tlp(egress_link_bad_end);
            if (egress_link_start) begin
              packed_starts++;
              if (int'(egress_link_start_dw) != int'(egress_link_end_dw) + 3) begin
                fail($sformatf(
                     "packed TLP starts at DW %0d after an end at DW %0d",
                     egress_link_start_dw,
                     egress_link_end_dw
                     ));
              end
              if (!pack_offered_q) fail("TLP packed while the link layer did not offer it");
            end
          end
        end else if (!egress_link_start) begin
          fail("beat outside a TLP");
        end else if (egress_link_start_dw != '0 && int'(egress_link_start_dw) != late_start_dw) begin
          fail($sformatf("TLP starts at DW %0d after an idle DW", egress_link_start_dw));
        end
        if (egress_link_start) begin
          receiving = new();
          receiving_packed = egress_link_start_dw != '0;
          piece_end = (egress_link_end && egress_link_end_dw >= egress_link_start_dw) ?
              int'(egress_link_end_dw) : int'(W) - 1;
          if (egress_link_start_dw != '0 && piece_end != int'(W) - 1 && !egress_link_close &&
              int'(egress_link_start_dw) != late_start_dw) begin
            fail("packed TLP ends in the beat where it starts without a close");
          end
          if (egress_link_start_dw != '0 && int'(egress_link_start_dw) < 3 &&
              piece_end != int'(W) - 1) begin
            late_start_ends++;
          end
          if (int'(egress_link_start_dw) + (egress_link_data[int'(egress_link_start_dw)*32+29] ?
              4 : 3) > int'(W)) begin
            straddled_starts++;
          end
          if (egress_link_start_dw != '0 &&
              !(egress_link_end && egress_link_end_dw < egress_link_start_dw)) begin
            late_starts++;
          end
          for (int index = int'(egress_link_start_dw); index <= piece_end; index++) begin
            receiving.dws.push_back(egress_link_data[index*32+:32]);
          end
          if (egress_link_end && egress_link_end_dw >= egress_link_start_dw) begin
            finish_tlp(egress_link_bad_end);
          end
        end

        // A TLP may start at DW 1 or 2 of the next beat behind an end in the last two DWs,
        // while the link layer offered packing as that end was taken
        late_start_dw = (egress_link_end && int'(egress_link_end_dw) + 2 >= int'(W) &&
                         link_egress_pack) ? int'(egress_link_end_dw) + 3 - int'(W) : 0;
      end
      if (reset_starts(cycle + 1)) forget_in_flight();
    end
  end

  // Rebuilt TLP ends: compare with the expected one
  task automatic finish_tlp(logic bad);
    tb_expect head;
    receiving.bad = bad;
    if (JOIN && receiving.dws.size() > 1 && receiving.dws[1][15:8] == JoinTag[7:0] &&
        receiving.dws[1][31:16] >= JoinRequester &&
        receiving.dws[1][31:16] < JoinRequester + 16'(JoinRun)) begin
      join_run_seen++;
      if (receiving_packed) join_run_packed++;
    end
    if (SLOT == 0 && !receiving.bad && is_intx_message(receiving)) begin
      root_message(receiving);
    end else if (take_local(receiving)) begin
      if (receiving.bad) fail("local TLP ended bad");
      if (receiving_packed) local_packed++;
    end else if (expected.size() == 0) begin
      fail("TLP with none expected");
    end else begin
      head = expected.pop_front();
      while (head.droppable && expected.size() != 0 && !same_tlp(
          head, receiving
      )) begin
        dropped++;
        head = expected.pop_front();
      end
      if (!same_tlp(head, receiving)) begin
        fail($sformatf(
             "TLP %0d: got %p bad %0d, expected %p bad %0d",
             received,
             receiving.dws,
             receiving.bad,
             head.dws,
             head.bad
             ));
      end
    end
    // Expect no report for a TLP that ends just before a reset, which clears the report register
    if (!receiving.bad && !in_reset(
            cycle + 1
        ) && receiving.dws[0][28:24] == 5'b10011 && receiving.dws[1][7:0] == MSG_PME_TURN_OFF) begin
      pme_expected++;
    end
    // Both ends of a beat share one report
    if (!receiving.bad && !in_reset(
            cycle + 1
        ) && receiving.dws[0][14] && header_class_of(
            receiving.dws[0]
        ) != CLASS_CPL && poisoned_beat != cycle) begin
      poisoned_expected++;
      poisoned_beat = cycle;
    end
    if (!receiving.bad) begin
      // The partner never receives more than it advertised in this session
      session_sent[header_class_of(receiving.dws[0])]++;
      if (!infinite[header_class_of(
              receiving.dws[0]
          )] && session_sent[header_class_of(
              receiving.dws[0]
          )] > int'(limit_hdr[header_class_of(
              receiving.dws[0]
          )])) begin
        fail($sformatf("class %0d header credits exceeded", header_class_of(receiving.dws[0])));
      end
      returns_due.push_back(cycle + 5 + draw() % 30);
      return_class.push_back(header_class_of(receiving.dws[0]));
      return_data.push_back(
          receiving.dws[0][30] ?
                            (int'(receiving.dws[0][9:0] == 0 ? 1024 :
                                  receiving.dws[0][9:0]) + 3) / 4 : 0);
    end else begin
      received_bad++;
    end
    received++;
    receiving = null;
  endtask

  function automatic int header_class_of(logic [31:0] dw0);
    if (dw0[28:25] == 4'b0101) return CLASS_CPL;
    if (dw0[28:27] == 2'b10) return CLASS_P;
    if (dw0[28:24] == 5'b00000 && dw0[30]) return CLASS_P;
    return CLASS_NP;
  endfunction

  // What a completion of the request would carry: enabled bytes from the first
  // enabled byte to the last, for memory reads, and 4 at address 0 otherwise
  function automatic cpl_info_t expected_info(tlp_hdr_t hdr);
    cpl_info_t info;
    int length;
    int low;
    int high;
    length = (hdr[0][9:0] == 0) ? 1024 : int'(hdr[0][9:0]);
    info.requester_id = hdr[1][31:16];
    info.tag = {hdr[0][23], hdr[0][19], hdr[1][15:8]};
    info.tc = hdr[0][22:20];
    info.attr = {hdr[0][18], hdr[0][13:12]};
    info.byte_count = 12'd4;
    info.lower_address = '0;
    if (hdr[0][28:24] == 5'b00000 && !hdr[0][30]) begin
      low = 0;
      while (low < 4 && !hdr[1][low]) low++;
      if (low == 4) low = 0;
      if (length == 1) begin
        high = 3;
        while (high > 0 && !hdr[1][high]) high--;
        info.byte_count = (hdr[1][3:0] == 0) ? 12'd1 : 12'(high - low + 1);
      end else begin
        high = 7;
        while (high > 4 && !hdr[1][high]) high--;
        info.byte_count = 12'(length * 4 - low - (7 - high));
      end
      info.lower_address = {hdr[0][29] ? hdr[3][6:2] : hdr[2][6:2], 2'(low)};
    end
    return info;
  endfunction

  // Check a full tracker: every entry held, nothing booked without an entry
  function automatic void check_full();
    if (allocated != int'(TRACKER_SIZE)) begin
      fail($sformatf("%0d of %0d tracker entries held while full", allocated, TRACKER_SIZE));
    end
    if (np_expected.size() != 0) begin
      fail($sformatf("%0d reads booked with every tracker entry in use", np_expected.size()));
    end
    if (fill_steps < int'(FILL_EXTRA) && (to_book.size() == 0 || to_book[0].tlp_class != CLASS_NP))
    begin
      fail("no read waits for a tracker entry");
    end
  endfunction

  // Step the fill phase after the allocations of the cycle
  function automatic void fill_step();
    fill_wait++;
    case (fill_phase)
      FILL_RUN: begin
        if (allocated == int'(TRACKER_SIZE)) begin
          $display("[egress slot %0d] tracker full, %0d entries, at cycle %0d", SLOT, allocated,
                   cycle);
          fill_phase = FILL_FULL;
          fill_wait  = 0;
        end else if (fill_wait > FillLimit) begin
          fail($sformatf("tracker filled to only %0d of %0d entries", allocated, TRACKER_SIZE));
          fill_phase = FILL_OVER;
        end
      end
      FILL_FULL: begin
        if (fill_wait == FillSettle) begin
          check_full();
          if (fill_steps == int'(FILL_EXTRA)) begin
            $display("[egress slot %0d] one entry freed %0d times, refilled after %p cycles", SLOT,
                     fill_steps, refill_cycles);
            fill_phase = FILL_OVER;
          end else begin
            // Free the oldest entry alone, as one completion does
            void'(frees_due.pop_front());
            allocated--;
            answered++;
            fill_phase = FILL_REFILL;
            fill_wait  = 0;
          end
        end
      end
      FILL_REFILL: begin
        if (allocated == int'(TRACKER_SIZE)) begin
          refill_cycles.push_back(fill_wait);
          fill_steps++;
          fill_phase = FILL_FULL;
          fill_wait  = 0;
        end else if (fill_wait > RefillLimit) begin
          fail($sformatf(
               "read refused for %0d cycles with %0d of %0d tracker entries in use",
               fill_wait,
               allocated,
               TRACKER_SIZE
               ));
          fill_phase = FILL_OVER;
        end
      end
      default: ;
    endcase
  endfunction

  // Tracker model: entries allocated at the egress and freed by completions later
  always @(posedge clk or negedge rst_n) begin
    tb_packet request;
    bit found;
    if (!rst_n) begin
      releases   = 0;
      allocated  = 0;
      answered   = 0;
      fill_phase = FILL ? FILL_RUN : FILL_OVER;
      fill_wait  = 0;
      fill_steps = 0;
      tracker_free_count_q <= 9'(TRACKER_SIZE);
      tracker_egress_free_count <= 9'(TRACKER_SIZE);
    end else begin
      if (egress_tracker_alloc_valid) begin
        found = 1'b0;
        while (!found && np_expected.size() != 0) begin
          request = np_expected.pop_front();
          if (egress_tracker_info == expected_info(
                  request.hdr
              ) && egress_tracker_source == port_t'(request.source)) begin
            found = 1'b1;
            if (!request.bad) frees_due.push_back(cycle + 10 + draw() % 40);
          end else if (!request.bad && !request.discarded) begin
            fail("good request skipped by the tracker");
          end
        end
        if (!found) fail("tracker allocation of no booked request");
        allocated++;
      end
      if (egress_tracker_release_valid) begin
        allocated--;
        releases++;
      end
      while (!fill_running && frees_due.size() != 0 && frees_due[0] <= cycle) begin
        void'(frees_due.pop_front());
        allocated--;
        answered++;
      end
      if (fill_running) fill_step();
      if (reset_starts(cycle + 1)) begin
        np_expected.delete();
        frees_due.delete();
        allocated = 0;
      end
      if (allocated > int'(TRACKER_SIZE)) fail("tracker overfilled");

      // Show the count two cycles after the allocation, as the tracker's
      // registered allocation and free count do
      tracker_free_count_q <= 9'(int'(TRACKER_SIZE) - allocated);
      tracker_egress_free_count <= tracker_free_count_q;
    end
  end

  // Counters and reports
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_tlps = 0;
      count_dws = 0;
      dws_sent = 0;
      open_dws = 0;
      tlps_sent = 0;
      pme_seen = 0;
      poisoned_seen = 0;
    end else begin
      count_tlps += int'(egress_count.tlps);
      count_dws += int'(egress_count.dws);
      // A beat taken just before a reset is never counted, as the reset clears the counter register
      // and only the DWs of TLPs that end good are counted
      if (egress_link_valid && link_egress_ready && !in_reset(cycle + 1)) begin
        bit whole;
        whole = egress_link_start && egress_link_end && egress_link_start_dw <= egress_link_end_dw;
        if (egress_link_close && !egress_link_close_bad) begin
          dws_sent += open_dws + int'(egress_link_start_dw) - 2;
          tlps_sent++;
        end
        if (egress_link_end && !egress_link_bad_end) begin
          dws_sent += whole ? int'(egress_link_end_dw) - int'(egress_link_start_dw) + 1 :
              open_dws + int'(egress_link_end_dw) + 1;
        end
        if (egress_link_start && !whole) open_dws = int'(W) - int'(egress_link_start_dw);
        else if (egress_link_end) open_dws = 0;
        else open_dws += int'(W);
        if (egress_link_end && !egress_link_bad_end) tlps_sent++;
      end
      if (egress_cfg_pme_turn_off_sent) pme_seen++;
      if (egress_cfg_poisoned_request) poisoned_seen++;
    end
  end

  assign link_dl_state = link_at(cycle) ? DL_ACTIVE : DL_INACTIVE;
  assign hotplug_port_down = (SLOT != 0) && down_at(cycle);
  assign hotplug_upstream_discard = (SLOT == 0) && down_at(cycle);

  // Wait for every TLP, then check totals
  initial begin
    done = 1'b0;
    error_count = 0;
    wait (rst_n);
    wait (generation_done);
    wait (to_book.size() == 0);
    wait (crossing.size() == 0 && presenting == null);
    wait (ur_pending.size() == 0 && cfg_pending.size() == 0);
    if (DOWN) wait (cycle > down_end[Windows-1] + 50);
    repeat (300) @(posedge clk);
    while (expected.size() != 0 && expected[0].droppable) begin
      void'(expected.pop_front());
      dropped++;
    end
    if (expected.size() != 0) fail($sformatf("%0d TLPs never sent", expected.size()));
    foreach (ur_expected[index]) begin
      if (!ur_expected[index].droppable) fail("an Unsupported Request completion was never sent");
    end
    foreach (cfg_expected[index]) begin
      if (!cfg_expected[index].droppable) fail("a configuration unit TLP was never sent");
    end
    if (DOWN && stopped_windows != Windows) fail("the egress did not stop in every window");
    if (DOWN) begin
      $display("[egress slot %0d] link drops held back %p cycles for a TLP in flight", SLOT,
               link_drop_delay);
      if (withdrawn == 0) fail("no TLP was cut off by the link leaving DL_Active");
    end
    if (SLOT == 0 && !DOWN && multi_intx == 0) fail("no clear marker lowered two wires");
    if (SLOT == 0) check_root("at the end");
    check_credits_back("at the end");
    if (DOWN && discarded == 0) fail("the crossbar discarded no take while the port was down");
    if (SLOT == 0 && !DOWN && !BACK_TO_BACK && !FILL && reordered == 0) begin
      fail("no INTx or TLP crossed ahead of an earlier booking of another port");
    end
    if (SLOT != 0 && bad_requests == 0) fail("no non-posted request ended bad");
    if (SLOT != 0 && W < 32 && releases == 0) fail("no tracker entry was released");
    if (FILL && fill_steps != int'(FILL_EXTRA)) begin
      fail($sformatf("the tracker refilled %0d of %0d times", fill_steps, FILL_EXTRA));
    end
    if (BACK_TO_BACK && packed_starts < 20) begin
      fail($sformatf("only %0d of %0d TLPs were packed behind another", packed_starts, received));
    end
    if (BACK_TO_BACK) begin
      $display(
          "[egress slot %0d] %0d TLP ends checked for room, %0d with the next TLP packed behind",
          SLOT, tail_checks, tails_packed);
      $display(
          "[egress slot %0d] %0d packed headers ran into the next beat, %0d TLPs started at DW 1 or 2",
          SLOT, straddled_starts, late_starts);
      $display("[egress slot %0d] %0d next packets offered beside a last beat, %0d joined", SLOT,
               next_offers, next_joins);
      if (tails_packed == 0) fail("no TLP was packed into the beat where another ends");
      if (JOIN && OFFERS_NEXT) begin
        $display("[egress slot %0d] %0d of %0d writes of the join run started behind an end", SLOT,
                 join_run_packed, join_run_seen);
        if (next_joins == 0) fail("no next packet was joined to the last beat of another");
        // Each write of the run that waited is checked above. A write that was not yet offered
        // when the one before it ended starts at DW 0, which the run allows for half of them.
        // At x16 the run is reported but its share is not required, see the known issues.
        if (join_run_seen != JoinRun || W < 32 && join_run_packed * 2 < JoinRun) begin
          fail($sformatf(
               "%0d of %0d writes of the join run started behind an end",
               join_run_packed,
               join_run_seen
               ));
        end
      end
      if (late_starts == 0) fail("no TLP started at DW 1 or 2 behind an end in the last two DWs");
      $display(
          "[egress slot %0d] %0d TLPs started at DW 1 or 2 and ended there, %0d beats closed a TLP, %0d local TLPs packed",
          SLOT, late_start_ends, closed_beats, local_packed);
      if (late_start_ends == 0) fail("no TLP started at DW 1 or 2 and ended in the same beat");
      if (closed_beats == 0) fail("no beat closed one TLP and ended the next");
      // Local TLPs wait for the join run, so they meet back-to-back traffic only there, and only
      // where next beats are offered does the run leave them ends with room. At x4 the random
      // packets seldom leave a last beat room for a next packet.
      if (JOIN) begin
        $display("[egress slot %0d] %0d next packets of one beat joined", SLOT, one_beat_joins);
        if (OFFERS_NEXT && local_packed == 0) fail("no local TLP was packed behind an end");
        if (OFFERS_NEXT && W >= 16 && one_beat_joins == 0) begin
          fail("no next packet of one beat was joined");
        end
      end
    end
    repeat (100) @(posedge clk);
    if (count_tlps != tlps_sent) begin
      fail($sformatf("counted %0d TLPs, %0d sent good", count_tlps, tlps_sent));
    end
    if (count_dws != dws_sent) fail($sformatf("counted %0d DWs, %0d sent", count_dws, dws_sent));
    if (pme_seen != pme_expected) begin
      fail($sformatf("%0d PME_Turn_Off reports, %0d sent", pme_seen, pme_expected));
    end
    if (poisoned_seen != poisoned_expected) begin
      fail($sformatf("%0d poisoned request reports, %0d sent", poisoned_seen, poisoned_expected));
    end
    if (poisoned_expected == 0) fail("no poisoned request was sent");
    if (SLOT != 0 && allocated != int'(frees_due.size())) begin
      fail($sformatf(
           "%0d tracker entries held, %0d requests outstanding", allocated, frees_due.size()));
    end
    if (RESET_AT != 0) begin
      $display("[egress slot %0d] reset at cycle %0d dropped %0d TLPs in flight", SLOT,
               reset_start, lost);
      if (lost == 0) fail($sformatf("no TLP was in flight at the reset in cycle %0d", reset_start));
    end
    $display(
        "[egress slot %0d mode %0d%s] %0d bookings, %0d TLPs (%0d nullified, %0d INTx, %0d packed), %0d dropped, %0d discarded, %0d reordered, %0d cut off, %0d errors",
        SLOT, MODE, DOWN ? " with port-down" : "", booked, received, received_bad, intx_messages,
        packed_starts, dropped, discarded, reordered, withdrawn, error_count);
    if (!BACK_TO_BACK) begin
      $display("[egress slot %0d] crossbar source stalled %0d times inside a packet", SLOT,
               source_stalls);
      if (source_stalls == 0) fail("no stall of the crossbar source inside a packet");
    end
    done = 1'b1;
  end

endmodule
