// Crossbar bench for one lane strap

module pza_xbar_bench
  import pza_pkg::*;
#(
    parameter lane_mode_e MODE = LANE_MODE_X16,
    parameter int unsigned PACKETS = 300,
    parameter int unsigned STREAM = 200,
    parameter int unsigned SEED = 1,
    parameter int unsigned RESET_AT = 0
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   error_count
);

  localparam int SameCyclePhase = 0;
  localparam int FairPhase = 1;
  localparam int HeldPhase = 2;
  localparam int CrossPhase = 3;
  localparam int DownPhase = 4;
  localparam int DeepPhase = 5;
  localparam int JoinPhase = 6;
  localparam int RandomPhase = 7;
  localparam int NotYet = 32'h4000_0000;
  localparam int DownPort = 2;
  localparam int FairBound = NUM_PORTS - 1;
  localparam int PendingMax = 2 ** XBAR_PENDING_W - 1;

  // Staging rows of each port, as the package sizes them
  function automatic int stage_of(int port);
    return int'(slot_staging_rows(port));
  endfunction

  // Bookings an ingress may hold
  function automatic int bookings_of(int port);
    if (port <= 2) return 12;
    if (port <= 4) return 8;
    return 5;
  endfunction

  // Strapped beat width of a port in DWs
  function automatic int width_of(int port);
    int lanes_dw;
    if (port == 0) return 32;
    lanes_dw = (MODE == LANE_MODE_X16) ? 32 : ((MODE == LANE_MODE_X8) ? 16 : 8);
    if (port >= 5 && lanes_dw > 8) return 8;
    if (port >= 3 && lanes_dw > 16) return 16;
    return lanes_dw;
  endfunction

  function automatic int ports_of();
    return (MODE == LANE_MODE_X16) ? 3 : ((MODE == LANE_MODE_X8) ? 5 : 9);
  endfunction

  function automatic bit active(int port);
    return port < ports_of();
  endfunction

  class tb_packet;
    int source;
    int egress;
    int payload_dw;
    int rows;
    int hold;
    tlp_class_e tlp_class;
    int data_credits;
    bit bad;
    bit stream;
    int end_row;
    xbar_side_t side;
    logic [31:0] payload[];
    int staged_cycle;
    int rows_sent;
    int phase;
    bit follows;
    int stall_at;
    int stall_cycles;
    int stalled;
    bit deep;
    bit in_flight;
    int take_after;
    int accept_cycle;
    bit discard;
    bit started;
    int crossed;
    int passed_over;
  endclass

  // Take raised in one cycle, with the accept the bench expects a cycle later
  typedef struct {
    int cycle;
    int source;
    bit expect_accept;
    bit down;
    tb_packet packet;
  } take_record_t;

  // Core reset of the crossbar alone for three cycles in mid-traffic
  localparam int ResetCycles = 3;
  logic dut_rst_n;
  int   lost;
  int   cycle;

  function automatic bit in_reset(int at);
    return RESET_AT != 0 && at >= int'(RESET_AT) && at < int'(RESET_AT) + ResetCycles;
  endfunction

  assign dut_rst_n = rst_n && !in_reset(cycle);

  // Device under test
  port_mask_t ingress_xbar_valid;
  logic [NUM_PORTS-1:0][MAX_BITS-1:0] ingress_xbar_data;
  port_mask_t ingress_xbar_first;
  port_mask_t ingress_xbar_last;
  port_mask_t ingress_xbar_bad_end;
  xbar_side_t [NUM_PORTS-1:0] ingress_xbar_side;
  sched_book_t [NUM_PORTS-1:0] sched_book;
  logic [NUM_PORTS-1:0][4:0] xbar_sched_rows_free;
  xbar_take_t [NUM_PORTS-1:0] ingress_xbar_take;
  port_mask_t xbar_ingress_take_accept;
  xbar_pending_t [NUM_PORTS-1:0] xbar_ingress_pending;
  port_mask_t xbar_ingress_discard;
  port_mask_t hotplug_xbar_down;
  port_mask_t xbar_egress_discard_valid;
  tlp_class_e [NUM_PORTS-1:0] xbar_egress_discard_class;
  logic [NUM_PORTS-1:0][DATA_CREDIT_W-1:0] xbar_egress_discard_credits;
  port_mask_t xbar_output_wait;
  port_mask_t xbar_egress_valid;
  logic [NUM_PORTS-1:0][MAX_BITS-1:0] xbar_egress_data;
  port_mask_t xbar_egress_first;
  port_mask_t xbar_egress_last;
  port_mask_t xbar_egress_bad_end;
  xbar_side_t [NUM_PORTS-1:0] xbar_egress_side;
  port_mask_t egress_xbar_ready;
  port_mask_t xbar_egress_next_valid;
  logic [NUM_PORTS-1:0][NEXT_BITS-1:0] xbar_egress_next_data;
  xbar_side_t [NUM_PORTS-1:0] xbar_egress_next_side;
  port_mask_t egress_xbar_next_ready;
  port_mask_t xbar_ingress_ready;

  pza_xbar u_dut (
      .clk                        (clk),
      .rst_n                      (dut_rst_n),
      .strap_lane_mode            (MODE),
      .ingress_xbar_valid         (ingress_xbar_valid),
      .ingress_xbar_data          (ingress_xbar_data),
      .ingress_xbar_first         (ingress_xbar_first),
      .ingress_xbar_last          (ingress_xbar_last),
      .ingress_xbar_bad_end       (ingress_xbar_bad_end),
      .ingress_xbar_side          (ingress_xbar_side),
      .xbar_ingress_ready         (xbar_ingress_ready),
      .sched_book                 (sched_book),
      .xbar_sched_rows_free       (xbar_sched_rows_free),
      .ingress_xbar_take          (ingress_xbar_take),
      .xbar_ingress_take_accept   (xbar_ingress_take_accept),
      .xbar_ingress_pending       (xbar_ingress_pending),
      .xbar_ingress_discard       (xbar_ingress_discard),
      .hotplug_xbar_down          (hotplug_xbar_down),
      .xbar_egress_discard_valid  (xbar_egress_discard_valid),
      .xbar_egress_discard_class  (xbar_egress_discard_class),
      .xbar_egress_discard_credits(xbar_egress_discard_credits),
      .xbar_output_wait           (xbar_output_wait),
      .xbar_egress_valid          (xbar_egress_valid),
      .xbar_egress_data           (xbar_egress_data),
      .xbar_egress_first          (xbar_egress_first),
      .xbar_egress_last           (xbar_egress_last),
      .xbar_egress_bad_end        (xbar_egress_bad_end),
      .xbar_egress_side           (xbar_egress_side),
      .egress_xbar_ready          (egress_xbar_ready),
      .xbar_egress_next_valid     (xbar_egress_next_valid),
      .xbar_egress_next_data      (xbar_egress_next_data),
      .xbar_egress_next_side      (xbar_egress_next_side),
      .egress_xbar_next_ready     (egress_xbar_next_ready)
  );

  // Model state: bookings not yet accepted, accepted takes per ingress and per
  // output in accept order, and packets still to arrive at each output
  tb_packet pending[$];
  tb_packet booked[NUM_PORTS][$];
  tb_packet route[NUM_PORTS][$];
  tb_packet order[NUM_PORTS][$];
  tb_packet arriving[NUM_PORTS][$];
  tb_packet presented[NUM_PORTS];
  take_record_t takes[$];
  int last_grant[NUM_PORTS];
  int phase_now;
  int phase_left[8];
  int phase_booked[8];
  int phase_total[8];
  int total_packets;
  int booked_count;
  int delivered;
  int discarded;
  int cut_short;
  int most_writers;
  int last_move_cycle[NUM_PORTS];
  int followed;
  int held_waits;
  int refused;
  int same_cycle_takes;
  int fair_worst;
  int cross_done;
  int saturated_seen;
  int discard_returns;
  int wait_cycles;
  int beat_dw_seen[NUM_PORTS];
  logic [31:0] collected[NUM_PORTS][$];
  int stream_ready;
  int next_offered;
  int next_taken;
  int next_forms[4];
  int dry_cycles;
  int stream_busy;
  int stream_seen;
  int deep_source;
  int deep_peak;
  bit deep_released;
  int down_until[NUM_PORTS];

  function automatic void fail(string message);
    error_count++;
    if (error_count <= 10) $display("[xbar mode %0d] ERROR cycle %0d: %s", MODE, cycle, message);
  endfunction

  // Build one packet with random header and payload
  function automatic tb_packet make_packet(int source, int egress, int payload_dw, int phase);
    tb_packet packet;
    packet = new();
    packet.source = source;
    packet.egress = egress;
    packet.payload_dw = payload_dw;
    packet.rows = (payload_dw + 31) / 32;
    if (packet.rows == 0) packet.rows = 1;
    packet.hold = packet.rows;
    packet.tlp_class = tlp_class_e'($urandom % 3);
    packet.data_credits = (payload_dw + 3) / 4;
    packet.end_row = packet.rows - 1;
    packet.phase = phase;
    packet.accept_cycle = NotYet;
    packet.side = '0;
    packet.side.hdr = {$urandom, $urandom, $urandom, $urandom};
    packet.side.source = port_t'(source);
    packet.side.payload_dw = 11'(payload_dw);
    packet.side.convert_type0 = 1'($urandom);
    packet.payload = new[payload_dw];
    foreach (packet.payload[dw]) packet.payload[dw] = $urandom;
    return packet;
  endfunction

  // Round-robin pick in cyclic port order, after the last port granted
  function automatic int round_robin(int egress, bit [NUM_PORTS-1:0] request);
    for (int step = 1; step <= NUM_PORTS; step++) begin
      int source;
      source = last_grant[egress] + step;
      if (source >= NUM_PORTS) source -= NUM_PORTS;
      if (last_grant[egress] < 0) source = step - 1;
      if (request[source]) return source;
    end
    return -1;
  endfunction

  // A booking is taken only when it is its ingress's oldest booking for its
  // egress and no take for that egress is in flight
  function automatic bit may_take(int source, int index);
    tb_packet packet;
    packet = booked[source][index];
    if (packet.in_flight || packet.take_after > cycle) return 1'b0;
    if (packet.phase < RandomPhase && phase_booked[packet.phase] != phase_total[packet.phase]) begin
      return 1'b0;
    end
    for (int older = 0; older < index; older++) begin
      if (booked[source][older].egress == packet.egress) return 1'b0;
    end
    foreach (booked[source][other]) begin
      if (booked[source][other].in_flight && booked[source][other].egress == packet.egress) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Directed cases, then random packets between active ports
  initial begin
    tb_packet packet;
    int ports;
    int sources;
    void'($urandom(SEED * 131));
    ports   = ports_of();
    sources = (ports > 3) ? 3 : 2;

    // Two or three sources taken for port 0 in the same cycle, crossing back to back
    for (int index = 0; index < 6; index++) begin
      packet = make_packet(1 + index % sources, 0, 64, SameCyclePhase);
      packet.follows = (index != 0);
      pending.push_back(packet);
    end

    // Every other active port keeps taking for port 0
    for (int round = 0; round < 3; round++) begin
      for (int source = 1; source < ports; source++) begin
        pending.push_back(make_packet(source, 0, 32, FairPhase));
      end
    end

    // A cut-through source stalls mid-packet and the next accepted take waits on its path,
    // then a bad end two rows into a three-row booking
    packet = make_packet(0, 2, 128, HeldPhase);
    packet.stall_at = 2;
    packet.stall_cycles = 4;
    packet.hold = 16;
    pending.push_back(packet);
    packet = make_packet(1, 2, 20, HeldPhase);
    packet.follows = 1'b1;
    pending.push_back(packet);
    packet = make_packet(1, 0, 96, HeldPhase);
    packet.bad = 1'b1;
    packet.end_row = 1;
    pending.push_back(packet);
    packet = make_packet(2, 0, 40, HeldPhase);
    pending.push_back(packet);

    // Readers R and S take for outputs A then B and B then A
    if (ports >= 5) begin
      for (int pair = 0; pair < 2; pair++) begin
        pending.push_back(make_packet(1, pair == 0 ? 3 : 4, 96, CrossPhase));
        pending.push_back(make_packet(2, pair == 0 ? 4 : 3, 96, CrossPhase));
      end
    end else begin
      pending.push_back(make_packet(1, 0, 96, CrossPhase));
      pending.push_back(make_packet(2, 0, 96, CrossPhase));
      pending.push_back(make_packet(1, 2, 96, CrossPhase));
      pending.push_back(make_packet(2, 1, 96, CrossPhase));
    end

    // One take crosses to port 2 before it goes down, the later ones are discarded there
    packet = make_packet(1, DownPort, 96, DownPhase);
    packet.stall_at = 1;
    packet.stall_cycles = 8;
    pending.push_back(packet);
    for (int index = 0; index < 4; index++) begin
      packet = make_packet((index % 2 == 0) ? 0 : 1, DownPort, 1 + $urandom % 96, DownPhase);
      packet.take_after = NotYet;
      pending.push_back(packet);
    end

    // One ingress of the widest downstream slot takes every booking it holds
    // at the largest hold before moving a row
    deep_source = (MODE == LANE_MODE_X16) ? 1 : ((MODE == LANE_MODE_X8) ? 3 : 5);
    for (int index = 0; index < bookings_of(deep_source); index++) begin
      packet = make_packet(deep_source, 0, 32, DeepPhase);
      packet.deep = 1'b1;
      packet.hold = 255;
      pending.push_back(packet);
    end

    // Packets of one beat and longer ones in every order toward port 1, so that each kind of
    // first beat meets each kind of last beat. The phase is booked whole before its takes, so
    // it stays within the bookings of one ingress.
    begin
      int width;
      int sizes [$];
      width = width_of(1);
      sizes = '{
          width + 1,
          2 * width + 3,
          width / 2,
          3 * width,
          0,
          1,
          width,
          70,
          width - 1,
          5,
          width + 1
      };
      foreach (sizes[index]) pending.push_back(make_packet(0, 1, sizes[index], JoinPhase));
    end

    for (int index = 0; index < PACKETS; index++) begin
      int source;
      int egress;
      int payload_dw;
      source = $urandom % ports;
      egress = $urandom % ports;
      if (egress == source) egress = (egress + 1) % ports;
      case ($urandom % 4)
        0: payload_dw = 0;
        1: payload_dw = 1 + $urandom % 32;
        default: payload_dw = 1 + $urandom % 128;
      endcase
      packet = make_packet(source, egress, payload_dw, RandomPhase);
      // A cut-through packet from a slower source holds the path at its row rate
      packet.hold = packet.rows * (1 + $urandom % 4);
      if (packet.hold > 255) packet.hold = 255;
      packet.bad = ($urandom % 10 == 0);
      // A bad packet may end before its last booked row, as when its link drops
      packet.end_row = (packet.bad && $urandom % 2 == 0) ? $urandom % packet.rows : packet.rows - 1;
      if ($urandom % 3 == 0) begin
        packet.stall_at = 1 + $urandom % 4;
        packet.stall_cycles = 1 + $urandom % 3;
      end
      pending.push_back(packet);
    end

    // Then 256-byte stored packets from every other port toward port 0
    for (int index = 0; index < STREAM; index++) begin
      packet = make_packet(1 + index % (ports - 1), 0, 64, RandomPhase);
      packet.stream = 1'b1;
      pending.push_back(packet);
    end
    foreach (pending[index]) begin
      phase_left[pending[index].phase]++;
      phase_total[pending[index].phase]++;
    end
    total_packets = pending.size();
  end

  // Take out every packet still in the crossbar when it is reset
  function automatic void drop_in_flight();
    for (int port = 0; port < NUM_PORTS; port++) begin
      foreach (booked[port][index]) phase_left[booked[port][index].phase]--;
      foreach (route[port][index]) begin
        if (route[port][index].discard) begin
          phase_left[route[port][index].phase]--;
          lost++;
        end
      end
      lost += booked[port].size();
      foreach (arriving[port][index]) phase_left[arriving[port][index].phase]--;
      lost += arriving[port].size();
      booked[port].delete();
      route[port].delete();
      order[port].delete();
      arriving[port].delete();
      presented[port] = null;
      collected[port].delete();
      beat_dw_seen[port] = 0;
      last_grant[port]   = -1;
    end
    takes.delete();
  endfunction

  // Readers, scheduler and the bench's model of takes, accepts and held paths
  always @(posedge clk or negedge rst_n) begin
    bit [NUM_PORTS-1:0] source_used;
    bit [NUM_PORTS-1:0] egress_used;
    bit [NUM_PORTS-1:0][NUM_PORTS-1:0] requests;
    port_mask_t accept_expected;
    port_mask_t discard_expected;
    tb_packet accepted_at[NUM_PORTS];
    tb_packet packet;
    int rows_left;
    int writers[NUM_PORTS];
    int winner;
    bit expect_ready;
    bit moved[NUM_PORTS];
    if (!rst_n) begin
      ingress_xbar_valid <= '0;
      ingress_xbar_take <= '0;
      hotplug_xbar_down <= '0;
      sched_book <= '0;
      cycle <= 0;
      booked_count = 0;
      most_writers = 0;
      phase_now = 0;
      followed = 0;
      held_waits = 0;
      refused = 0;
      same_cycle_takes = 0;
      fair_worst = 0;
      cross_done = 0;
      saturated_seen = 0;
      discard_returns = 0;
      wait_cycles = 0;
      foreach (presented[port]) presented[port] = null;
      foreach (last_move_cycle[port]) last_move_cycle[port] = -10;
      foreach (last_grant[port]) last_grant[port] = -1;
      foreach (down_until[port]) down_until[port] = 0;
    end else begin
      cycle <= cycle + 1;
      for (int port = 0; port < NUM_PORTS; port++) begin
        writers[port] = 0;
        moved[port] = 1'b0;
        accepted_at[port] = null;
      end

      // Compare the accepts with the takes of the cycle before
      accept_expected  = '0;
      discard_expected = '0;
      while (takes.size() != 0 && takes[0].cycle < cycle) begin
        take_record_t record;
        record = takes.pop_front();
        packet = record.packet;
        packet.in_flight = 1'b0;
        if (record.cycle != cycle - 1) continue;
        if (record.expect_accept) begin
          accept_expected[record.source] = 1'b1;
          packet.accept_cycle = cycle;
          packet.discard = record.down;
          accepted_at[packet.egress] = packet;
          foreach (booked[record.source][index]) begin
            if (booked[record.source][index] == packet) begin
              booked[record.source].delete(index);
              break;
            end
          end
          route[record.source].push_back(packet);
          if (packet.discard) begin
            discard_expected[packet.egress] = 1'b1;
          end else begin
            order[packet.egress].push_back(packet);
            arriving[packet.egress].push_back(packet);
          end
        end else begin
          refused++;
        end
      end
      if (!in_reset(cycle) && xbar_ingress_take_accept != accept_expected) begin
        fail($sformatf(
             "accepts %b, the takes of the cycle before give %b",
             xbar_ingress_take_accept,
             accept_expected
             ));
      end

      // Check the returned partner credits of discarded takes
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (in_reset(cycle)) continue;
        if (xbar_egress_discard_valid[port] != discard_expected[port]) begin
          fail($sformatf(
               "output %0d discard %0d, expected %0d",
               port,
               xbar_egress_discard_valid[port],
               discard_expected[port]
               ));
        end else if (discard_expected[port]) begin
          packet = accepted_at[port];
          discard_returns++;
          if (xbar_egress_discard_class[port] != packet.tlp_class ||
              int'(xbar_egress_discard_credits[port]) != packet.data_credits) begin
            fail($sformatf(
                 "output %0d returned class %0d and %0d credits, booked %0d and %0d",
                 port,
                 xbar_egress_discard_class[port],
                 xbar_egress_discard_credits[port],
                 packet.tlp_class,
                 packet.data_credits
                 ));
          end
        end
      end

      // Compare the published pending cycles before this cycle's accepts and crossings
      for (int port = 0; port < NUM_PORTS; port++) begin
        int expected;
        if (in_reset(cycle) || in_reset(cycle - 1)) continue;
        expected = 0;
        foreach (order[port][index]) begin
          if (order[port][index].accept_cycle < cycle) begin
            if (index == 0) begin
              expected += (order[port][0].crossed > order[port][0].hold) ? 0 :
                  order[port][0].hold - order[port][0].crossed;
            end else begin
              expected += order[port][index].hold;
            end
          end
        end
        if (expected > PendingMax) expected = PendingMax;
        if (int'(xbar_ingress_pending[port]) != expected) begin
          fail($sformatf(
               "output %0d publishes %0d pending cycles, expected %0d",
               port,
               xbar_ingress_pending[port],
               expected
               ));
        end
        if (expected == PendingMax) saturated_seen++;
      end

      // Compare ready and discard with the model before any row moves
      for (int port = 0; port < NUM_PORTS; port++) begin
        bit expect_discard;
        expect_ready   = 1'b0;
        expect_discard = 1'b0;
        if (route[port].size() != 0 && route[port][0].accept_cycle < cycle) begin
          packet = route[port][0];
          expect_discard = packet.discard;
          expect_ready = packet.discard ||
              (order[packet.egress].size() != 0 && order[packet.egress][0] == packet);
        end
        if (!in_reset(
                cycle
            ) && !in_reset(
                cycle + 1
            ) && (xbar_ingress_ready[port] != expect_ready ||
                  xbar_ingress_discard[port] != expect_discard)) begin
          fail($sformatf(
               "ready and discard of source %0d are %0d %0d, the model gives %0d %0d",
               port,
               xbar_ingress_ready[port],
               xbar_ingress_discard[port],
               expect_ready,
               expect_discard
               ));
        end
        if (ingress_xbar_valid[port] && !xbar_ingress_ready[port] &&
            presented[port] != null && presented[port].follows && presented[port].rows_sent == 0) begin
          held_waits++;
        end
      end

      // Move presented rows
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (ingress_xbar_valid[port] && xbar_ingress_ready[port] && presented[port] != null) begin
          packet = presented[port];
          packet.rows_sent++;
          presented[port] = null;
          if (packet.discard) begin
            if (packet.rows_sent == packet.end_row + 1) begin
              void'(route[port].pop_front());
              phase_left[packet.phase]--;
              discarded++;
            end
            continue;
          end
          moved[packet.egress] = 1'b1;
          if (packet.rows_sent == 1 && packet.follows) begin
            followed++;
            if (cycle != last_move_cycle[packet.egress] + 1) begin
              fail($sformatf(
                   "packet from %0d to %0d crossed %0d cycles after the one before it",
                   port,
                   packet.egress,
                   cycle - last_move_cycle[packet.egress]
                   ));
            end
          end
          last_move_cycle[packet.egress] = cycle;
          writers[packet.egress]++;
          if (writers[packet.egress] > most_writers) most_writers = writers[packet.egress];
          if (packet.rows_sent == ((packet.end_row < 1) ? packet.end_row + 1 : 2)) begin
            packet.staged_cycle = cycle;
          end
        end
      end

      // Count the crossed cycles of each output's head, then retire finished packets
      for (int port = 0; port < NUM_PORTS; port++) begin
        bit expect_wait;
        expect_wait = order[port].size() != 0 && order[port][0].accept_cycle < cycle && !moved[port];
        if (!in_reset(cycle) && xbar_output_wait[port] != expect_wait) begin
          fail($sformatf("output %0d wait flag %0d", port, xbar_output_wait[port]));
        end
        if (expect_wait) wait_cycles++;
        if (order[port].size() == 0) continue;
        packet = order[port][0];
        if (moved[port] || packet.started) begin
          packet.crossed++;
          packet.started = 1'b1;
        end
        if (moved[port] && packet.rows_sent == packet.end_row + 1) begin
          void'(order[port].pop_front());
          void'(route[packet.source].pop_front());
          if (packet.phase == CrossPhase) cross_done++;
        end
      end

      // Present the next row of the oldest accepted take, a stalling packet pauses
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (presented[port] == null) begin
          ingress_xbar_valid[port] <= 1'b0;
          if (route[port].size() == bookings_of(port) && route[port][0].deep) deep_released = 1'b1;
          if (route[port].size() != 0 && !in_reset(
                  cycle + 1
              ) && (!route[port][0].deep || deep_released)) begin
            packet = route[port][0];
            if (packet.stall_cycles != 0 && packet.rows_sent == packet.stall_at &&
                packet.stalled < packet.stall_cycles) begin
              packet.stalled++;
            end else begin
              presented[port] = packet;
              ingress_xbar_valid[port] <= 1'b1;
              ingress_xbar_first[port] <= packet.rows_sent == 0;
              ingress_xbar_last[port] <= packet.rows_sent == packet.end_row;
              ingress_xbar_bad_end[port] <= packet.bad && packet.rows_sent == packet.end_row;
              ingress_xbar_side[port] <= packet.side;
              for (int dw = 0; dw < 32; dw++) begin
                ingress_xbar_data[port][dw*32+:32] <=
                    (packet.rows_sent * 32 + dw < packet.payload_dw) ?
                    packet.payload[packet.rows_sent*32+dw] : $urandom;
              end
            end
          end
        end
      end

      // Raise at most one take per reader, the oldest booking of an egress
      // without a take in flight, and predict the accept
      requests = '0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        int chosen;
        ingress_xbar_take[port] <= '0;
        chosen = -1;
        if (in_reset(cycle + 1)) continue;
        foreach (booked[port][index]) begin
          if (may_take(
                  port, index
              ) && (chosen < 0 ||
                    (booked[port][index].phase == RandomPhase && $urandom % 2 == 0))) begin
            chosen = index;
          end
        end
        if (chosen < 0) continue;
        packet = booked[port][chosen];
        if (packet.phase == RandomPhase && $urandom % 4 == 0) continue;
        packet.in_flight = 1'b1;
        requests[packet.egress][port] = 1'b1;
        ingress_xbar_take[port] <= '{
            valid: 1'b1,
            egress: port_t'(packet.egress),
            rows: 6'(packet.rows),
            hold: TAKE_HOLD_W'(packet.hold),
            tlp_class: packet.tlp_class,
            data_credits: DATA_CREDIT_W'(packet.data_credits)
        };
      end
      for (int egress = 0; egress < NUM_PORTS; egress++) begin
        bit down;
        if ($countones(requests[egress]) > 1) same_cycle_takes++;
        winner = round_robin(egress, requests[egress]);
        down   = down_until[egress] > cycle;
        for (int source = 0; source < NUM_PORTS; source++) begin
          if (!requests[egress][source]) continue;
          foreach (booked[source][index]) begin
            if (booked[source][index].in_flight && booked[source][index].egress == egress) begin
              packet = booked[source][index];
            end
          end
          takes.push_back('{cycle: cycle + 1, source: source, expect_accept: source == winner,
                          down: down, packet: packet});
          if (source != winner) packet.passed_over++;
          else begin
            if (packet.passed_over > fair_worst) fair_worst = packet.passed_over;
            if (packet.passed_over > FairBound) begin
              fail($sformatf(
                   "source %0d waited %0d accepts at output %0d", source, packet.passed_over, egress
                   ));
            end
          end
        end
        if (winner >= 0) last_grant[egress] = winner;
      end
      for (int egress = 0; egress < NUM_PORTS; egress++) begin
        hotplug_xbar_down[egress] <= down_until[egress] > cycle;
      end

      // Take port 2 down once the first take of its phase is accepted
      if (phase_now == DownPhase && down_until[DownPort] == 0) begin
        foreach (route[1][index]) begin
          if (route[1][index].phase == DownPhase && !route[1][index].discard) begin
            down_until[DownPort] = NotYet;
            foreach (booked[0][other]) booked[0][other].take_after = cycle + 1;
            foreach (booked[1][other]) booked[1][other].take_after = cycle + 1;
          end
        end
      end
      if (phase_now > DownPhase && down_until[DownPort] == NotYet) down_until[DownPort] = 0;

      // Take a random output down for a while in the random phase
      if (phase_now == RandomPhase && $urandom % 150 == 0) begin
        down_until[1+$urandom%(ports_of()-1)] = cycle + 20 + $urandom % 60;
      end

      // Book in list order when the rows fit, one phase of directed cases at a time
      while (phase_now < RandomPhase && phase_left[phase_now] == 0) begin
        phase_now++;
        $display("[xbar mode %0d] cycle %0d: directed phase %0d done", MODE, cycle, phase_now - 1);
      end
      source_used = '0;
      egress_used = '0;
      for (int port = 0; port < NUM_PORTS; port++) sched_book[port] <= '0;
      for (
          int index = 0; index < pending.size() && index < 6 && !in_reset(cycle + 1); index++
      ) begin
        int held;
        packet = pending[index];
        if (packet.phase > phase_now) break;
        rows_left = int'(xbar_sched_rows_free[packet.egress]) -
            (sched_book[packet.egress].valid ? int'(sched_book[packet.egress].rows) : 0);
        held = booked[packet.source].size() + route[packet.source].size();
        if (!source_used[packet.source] && !egress_used[packet.egress] &&
            packet.rows <= rows_left && held < bookings_of(
                packet.source
            ) && (packet.phase < RandomPhase || $urandom % 3 != 0)) begin
          source_used[packet.source] = 1'b1;
          egress_used[packet.egress] = 1'b1;
          sched_book[packet.egress] <= '{
              valid: 1'b1,
              requester: 4'(packet.source),
              tlp_class: packet.tlp_class,
              rows: 6'(packet.rows),
              data_credits: DATA_CREDIT_W'(packet.data_credits),
              intx_op: INTX_NONE,
              intx_pin: '0
          };
          // A booking reaches the output's free rows a cycle after it is driven
          if (packet.take_after != NotYet) packet.take_after = cycle + 2;
          packet.rows_sent = 0;
          booked[packet.source].push_back(packet);
          phase_booked[packet.phase]++;
          pending.delete(index);
          index--;
          booked_count++;
          if (packet.deep && held + 1 > deep_peak) deep_peak = held + 1;
        end
      end

      // Everything in flight is lost with the reset
      if (in_reset(cycle + 1) && !in_reset(cycle)) drop_in_flight();
    end
  end

  // Egress model: random ready, rebuild packets per output in accept order
  always @(posedge clk or negedge rst_n) begin
    tb_packet packet;
    int dws_here;
    int beat_count;
    logic [MAX_BITS-1:0] beat_data;
    logic beat_first;
    logic beat_last;
    logic beat_bad;
    xbar_side_t beat_side;
    if (!rst_n) begin
      egress_xbar_ready <= '0;
      egress_xbar_next_ready <= '0;
      delivered = 0;
      discarded = 0;
      stream_ready = 0;
      cut_short = 0;
      lost = 0;
      stream_busy = 0;
      stream_seen = 0;
      next_offered = 0;
      next_taken = 0;
      foreach (next_forms[form]) next_forms[form] = 0;
      dry_cycles = 0;
    end else begin
      if (in_reset(cycle)) begin
        if (xbar_egress_valid != '0) fail("output valid during reset");
      end
      if (RESET_AT != 0 && cycle == int'(RESET_AT) + ResetCycles) begin
        for (int port = 0; port < NUM_PORTS; port++) begin
          if (xbar_sched_rows_free[port] != 5'(stage_of(port))) begin
            fail($sformatf(
                 "output %0d has %0d rows free after reset", port, xbar_sched_rows_free[port]));
          end
        end
        if (sched_book == '0) fail("no booking in the first cycle after reset");
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        egress_xbar_ready[port] <= (port == 0 && stream_seen != 0) ? ($urandom % 13) != 0 :
            ($urandom % 4) != 0;
        egress_xbar_next_ready[port] <= ($urandom % 4) != 0;
        if (port == 0 && stream_seen != 0 && stream_seen < STREAM && egress_xbar_ready[port]) begin
          stream_ready++;
          if (xbar_egress_valid[port]) stream_busy++;
        end
        if (xbar_egress_next_valid[port]) next_offered++;

        // A started packet whose source never stalls is offered a beat in every cycle
        if (!in_reset(
                cycle
            ) && arriving[port].size() != 0 && !xbar_egress_valid[port] &&
                (collected[port].size() != 0 || beat_dw_seen[port] != 0)) begin
          packet = arriving[port][0];
          if (packet.stall_cycles == 0) begin
            dry_cycles++;
            fail($sformatf("output %0d ran dry inside a packet from %0d", port, packet.source));
          end
        end
        beat_count = 0;
        if (xbar_egress_valid[port] && egress_xbar_ready[port]) begin
          beat_count = (xbar_egress_next_valid[port] && egress_xbar_next_ready[port]) ? 2 : 1;
          if (beat_count == 2) next_taken++;
        end
        for (int part = 0; part < beat_count; part++) begin
          if (arriving[port].size() == 0) begin
            fail($sformatf("beat at output %0d with nothing accepted", port));
            break;
          end
          packet = arriving[port][0];
          beat_data = (part == 0) ? xbar_egress_data[port] : MAX_BITS'(xbar_egress_next_data[port]);
          beat_first = (part == 0) ? xbar_egress_first[port] : 1'b1;
          beat_side = (part == 0) ? xbar_egress_side[port] : xbar_egress_next_side[port];
          if (part == 0) begin
            beat_last = xbar_egress_last[port];
            beat_bad  = xbar_egress_bad_end[port];
          end else begin
            // A first beat taken beside ends its packet exactly when the payload fits the beat
            beat_last = packet.payload_dw <= width_of(port);
            beat_bad  = beat_last && packet.bad;
            if (beat_bad) begin
              fail($sformatf("output %0d offered a one-beat packet ending bad beside", port));
            end
            next_forms[{xbar_egress_first[port], beat_last}]++;
          end
          begin
            if (beat_first != (collected[port].size() == 0 && beat_dw_seen[port] == 0)) begin
              fail($sformatf("first marker wrong at output %0d", port));
            end
            if (beat_first) begin
              if (cycle < packet.staged_cycle + 2) begin
                fail($sformatf(
                     "output %0d started before two rows were staged: staged %0d rows %0d sent %0d source %0d",
                     port,
                     packet.staged_cycle,
                     packet.rows,
                     packet.rows_sent,
                     packet.source
                     ));
              end
              if (beat_side != packet.side) begin
                fail($sformatf("sideband differs at output %0d", port));
              end
            end
            dws_here = packet.payload_dw - collected[port].size();
            if (dws_here > width_of(port)) dws_here = width_of(port);
            for (int dw = 0; dw < dws_here; dw++) begin
              collected[port].push_back(beat_data[dw*32+:32]);
            end
            for (int dw = width_of(port); dw < 32; dw++) begin
              if (beat_data[dw*32+:32] != '0) begin
                fail($sformatf("output %0d drives DWs above its width", port));
                break;
              end
            end
            beat_dw_seen[port]++;
            if (beat_last && packet.end_row != packet.rows - 1) begin
              // Ended early: only the bad end and the DWs that came are checked
              if (!beat_bad) fail("a packet cut short was not ended bad");
              cut_short++;
              foreach (collected[port][dw]) begin
                if (dw < packet.payload_dw && collected[port][dw] != packet.payload[dw]) begin
                  fail($sformatf("output %0d payload DW %0d differs", port, dw));
                  break;
                end
              end
              phase_left[packet.phase]--;
              void'(arriving[port].pop_front());
              collected[port].delete();
              beat_dw_seen[port] = 0;
              delivered++;
            end else if (beat_last) begin
              if (beat_dw_seen[port] != ((packet.payload_dw == 0) ? 1 :
                                         (packet.payload_dw + width_of(
                      port
                  ) - 1) / width_of(
                      port
                  ))) begin
                fail($sformatf(
                     "output %0d took %0d beats for %0d DWs",
                     port,
                     beat_dw_seen[port],
                     packet.payload_dw
                     ));
              end
              if (collected[port].size() != packet.payload_dw) begin
                fail($sformatf(
                     "output %0d ended after %0d of %0d DWs",
                     port,
                     collected[port].size(),
                     packet.payload_dw
                     ));
              end
              foreach (packet.payload[dw]) begin
                if (dw < collected[port].size() && collected[port][dw] != packet.payload[dw]) begin
                  fail($sformatf("output %0d payload DW %0d differs", port, dw));
                  break;
                end
              end
              if (beat_bad != packet.bad) begin
                fail($sformatf("output %0d bad end %0d, expected %0d", port, beat_bad, packet.bad));
              end
              if (packet.stream) stream_seen++;
              phase_left[packet.phase]--;
              void'(arriving[port].pop_front());
              collected[port].delete();
              beat_dw_seen[port] = 0;
              delivered++;
            end else if (beat_bad) begin
              fail("bad end before the last beat");
            end
          end
        end
      end
    end
  end

  // Wait for every packet, then report
  initial begin
    done = 1'b0;
    error_count = 0;
    wait (rst_n);
    wait (total_packets != 0 && booked_count == total_packets &&
          delivered + discarded + lost == total_packets);
    repeat (20) @(posedge clk);
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (xbar_sched_rows_free[port] != 5'(stage_of(port))) begin
        fail($sformatf("output %0d ends with %0d rows free", port, xbar_sched_rows_free[port]));
      end
      if (xbar_ingress_pending[port] != '0) begin
        fail($sformatf("output %0d ends with %0d pending cycles", port, xbar_ingress_pending[port]
             ));
      end
      if (!active(port) && arriving[port].size() != 0) fail("inactive port used");
    end
    if (cut_short == 0) fail("no packet was cut short");
    if (most_writers != 1)
      fail($sformatf("up to %0d packets crossed to one output at once, expected 1", most_writers));
    if (followed != 6) fail($sformatf("%0d of 6 back-to-back takes crossed", followed));
    if (held_waits == 0) fail("no accepted take waited on a held path");
    if (same_cycle_takes == 0 || refused == 0) fail("no two takes met at one output");
    if (fair_worst < ports_of() - 2) begin
      fail($sformatf("the longest wait at an output was %0d accepts", fair_worst));
    end
    if (cross_done != 4) fail($sformatf("%0d of 4 crossed takes finished", cross_done));
    if (discard_returns < 4)
      fail($sformatf("%0d takes discarded at a down output", discard_returns));
    if (saturated_seen == 0) fail("the pending count never saturated");
    if (deep_peak != bookings_of(deep_source)) begin
      fail($sformatf(
           "source %0d held %0d bookings, expected %0d",
           deep_source,
           deep_peak,
           bookings_of(
               deep_source
           )
           ));
    end

    // Stored 256-byte packets keep port 0 busy in at least 90% of its ready cycles
    if (stream_busy * 10 < stream_ready * 9) begin
      fail($sformatf("port 0 carried data in %0d of %0d ready cycles", stream_busy, stream_ready));
    end
    // Every output offers the next packet's first beat beside a last beat, in each pairing
    foreach (next_forms[form]) begin
      if (next_forms[form] == 0) begin
        fail($sformatf(
             "no first beat %s its packet was taken beside %s",
             form[0] ? "that ends" : "that runs past",
             form[1] ? "a packet of one beat" : "the last beat of a longer packet"
             ));
      end
    end
    $display(
        "[xbar mode %0d] %0d next beats offered, %0d taken beside a last beat, %0d cycles dry inside a packet",
        MODE, next_offered, next_taken, dry_cycles);
    $display(
        "[xbar mode %0d] taken beside a longer packet: %0d running past, %0d ending; beside a packet of one beat: %0d running past, %0d ending",
        MODE, next_forms[0], next_forms[1], next_forms[2], next_forms[3]);
    $display("[xbar mode %0d] %0d packets delivered, %0d discarded at down outputs, %0d errors",
             MODE, delivered, discarded, error_count);
    $display(
        "[xbar mode %0d] %0d takes refused, %0d cycles with takes meeting, longest wait %0d accepts",
        MODE, refused, same_cycle_takes, fair_worst);
    $display(
        "[xbar mode %0d] port 0 busy in %0d of %0d ready cycles, %0d back-to-back crossings, %0d cycles waiting on a held path",
        MODE, stream_busy, stream_ready, followed, held_waits);
    $display(
        "[xbar mode %0d] source %0d held %0d bookings at once, pending saturated in %0d cycles",
        MODE, deep_source, deep_peak, saturated_seen);
    if (RESET_AT != 0 && lost == 0) fail("the reset met no packet in flight");
    if (RESET_AT != 0)
      $display(
          "[xbar mode %0d] reset at cycle %0d dropped %0d packets in flight", MODE, RESET_AT, lost
      );
    done = 1'b1;
  end

endmodule
