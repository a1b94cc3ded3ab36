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

  // Staging rows of each port, as the package sizes them, and strapped beat width
  function automatic int stage_of(int port);
    return int'(slot_staging_rows(port));
  endfunction

  // Bookings an ingress may hold
  function automatic int bookings_of(int port);
    if (port <= 2) return 12;
    if (port <= 4) return 8;
    return 5;
  endfunction

  function automatic int width_of(int port);
    int lanes_dw;
    if (port == 0) return 32;
    lanes_dw = (MODE == LANE_MODE_X16) ? 32 : ((MODE == LANE_MODE_X8) ? 16 : 8);
    if (port >= 5 && lanes_dw > 8) return 8;
    if (port >= 3 && lanes_dw > 16) return 16;
    return lanes_dw;
  endfunction

  function automatic bit active(int port);
    return port <= ((MODE == LANE_MODE_X16) ? 2 : ((MODE == LANE_MODE_X8) ? 4 : 8));
  endfunction

  class tb_packet;
    int source;
    int egress;
    int payload_dw;
    int rows;
    bit bad;
    bit stream;
    int end_row;
    xbar_side_t side;
    logic [31:0] payload[];
    int start_cycle;
    int staged_cycle;
    int rows_sent;
    int phase;
    bit follows;
    int stall_at;
    int stall_cycles;
    int stalled;
    int book_cycle;
    bit deep;
  endclass

  localparam int DeepPhase = 3;
  localparam int RandomPhase = 4;
  localparam int NotYet = 32'h4000_0000;

  // Core reset of the crossbar alone for three cycles in mid-traffic
  localparam int ResetCycles = 3;
  logic dut_rst_n;
  int   lost;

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
  port_mask_t xbar_egress_valid;
  logic [NUM_PORTS-1:0][MAX_BITS-1:0] xbar_egress_data;
  port_mask_t xbar_egress_first;
  port_mask_t xbar_egress_last;
  port_mask_t xbar_egress_bad_end;
  xbar_side_t [NUM_PORTS-1:0] xbar_egress_side;
  port_mask_t egress_xbar_ready;
  port_mask_t xbar_ingress_ready;

  pza_xbar u_dut (
      .clk                 (clk),
      .rst_n               (dut_rst_n),
      .strap_lane_mode     (MODE),
      .ingress_xbar_valid  (ingress_xbar_valid),
      .ingress_xbar_data   (ingress_xbar_data),
      .ingress_xbar_first  (ingress_xbar_first),
      .ingress_xbar_last   (ingress_xbar_last),
      .ingress_xbar_bad_end(ingress_xbar_bad_end),
      .ingress_xbar_side   (ingress_xbar_side),
      .xbar_ingress_ready  (xbar_ingress_ready),
      .sched_book          (sched_book),
      .xbar_sched_rows_free(xbar_sched_rows_free),
      .xbar_egress_valid   (xbar_egress_valid),
      .xbar_egress_data    (xbar_egress_data),
      .xbar_egress_first   (xbar_egress_first),
      .xbar_egress_last    (xbar_egress_last),
      .xbar_egress_bad_end (xbar_egress_bad_end),
      .xbar_egress_side    (xbar_egress_side),
      .egress_xbar_ready   (egress_xbar_ready)
  );

  tb_packet pending[$];
  tb_packet sending[NUM_PORTS][$];
  tb_packet crossing[NUM_PORTS][$];
  tb_packet arriving[NUM_PORTS][$];
  tb_packet presented[NUM_PORTS];
  int most_writers;
  int last_move_cycle[NUM_PORTS];
  int phase_now;
  int phase_left[8];
  int followed;
  int total_packets;
  int held_waits;
  int cut_short;
  int cycle;
  int delivered;
  int booked;
  int beat_dw_seen[NUM_PORTS];
  logic [31:0] collected[NUM_PORTS][$];
  int stream_ready;
  int stream_busy;
  int stream_seen;
  int deep_source;
  int deep_peak;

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
    packet.end_row = packet.rows - 1;
    packet.phase = phase;
    packet.side = '0;
    packet.side.hdr = {$urandom, $urandom, $urandom, $urandom};
    packet.side.source = port_t'(source);
    packet.side.payload_dw = 11'(payload_dw);
    packet.side.convert_type0 = 1'($urandom);
    packet.payload = new[payload_dw];
    foreach (packet.payload[dw]) packet.payload[dw] = $urandom;
    return packet;
  endfunction

  // Directed cases, then random packets between active ports
  initial begin
    tb_packet packet;
    int ports;
    int sources;
    void'($urandom(SEED * 131));
    ports   = (MODE == LANE_MODE_X16) ? 3 : ((MODE == LANE_MODE_X8) ? 5 : 9);
    sources = (ports > 3) ? 3 : 2;

    // Phase 0: two or three sources booked back to back to port 0
    for (int index = 0; index < 6; index++) begin
      packet = make_packet(1 + index % sources, 0, 64, 0);
      packet.follows = (index != 0);
      pending.push_back(packet);
    end

    // Phase 1: a cut-through source stalls mid-packet, the next booking waits on its path
    packet = make_packet(0, 2, 128, 1);
    packet.stall_at = 2;
    packet.stall_cycles = 4;
    pending.push_back(packet);
    packet = make_packet(1, 2, 20, 1);
    packet.follows = 1'b1;
    pending.push_back(packet);

    // Phase 2: a bad end two rows into a three-row booking, then another source
    packet = make_packet(1, 0, 96, 2);
    packet.bad = 1'b1;
    packet.end_row = 1;
    pending.push_back(packet);
    packet = make_packet(2, 0, 40, 2);
    packet.follows = 1'b1;
    pending.push_back(packet);
    packet = make_packet(1, 0, 7, 2);
    packet.follows = 1'b1;
    pending.push_back(packet);

    // Phase 3: one ingress of the widest downstream slot fills its bookings before moving a row
    deep_source = (MODE == LANE_MODE_X16) ? 1 : ((MODE == LANE_MODE_X8) ? 3 : 5);
    for (int index = 0; index < bookings_of(deep_source); index++) begin
      packet = make_packet(deep_source, 0, 32, DeepPhase);
      packet.deep = 1'b1;
      pending.push_back(packet);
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
    foreach (pending[index]) phase_left[pending[index].phase]++;
    total_packets = pending.size();
  end

  // Ingress readers and scheduler model. Ready is checked against a model of
  // the held paths: a source may move a row when its oldest booking is the
  // oldest packet not yet crossed at that booking's output.
  always @(posedge clk or negedge rst_n) begin
    bit [NUM_PORTS-1:0] source_used;
    bit [NUM_PORTS-1:0] egress_used;
    tb_packet packet;
    int rows_left;
    int writers[NUM_PORTS];
    bit expect_ready;
    if (!rst_n) begin
      ingress_xbar_valid <= '0;
      sched_book <= '0;
      cycle <= 0;
      booked = 0;
      most_writers = 0;
      phase_now = 0;
      followed = 0;
      held_waits = 0;
      foreach (presented[port]) presented[port] = null;
      foreach (last_move_cycle[port]) last_move_cycle[port] = -10;
    end else begin
      cycle <= cycle + 1;
      for (int port = 0; port < NUM_PORTS; port++) writers[port] = 0;

      // Compare ready with the model before any row moves, then move presented rows
      for (int port = 0; port < NUM_PORTS; port++) begin
        expect_ready = 1'b0;
        if (!in_reset(cycle) && sending[port].size() != 0) begin
          packet = sending[port][0];
          // A booking reaches the crossbar's lists one cycle after it is driven
          expect_ready = cycle >= packet.book_cycle + 2 &&
              crossing[packet.egress].size() != 0 && crossing[packet.egress][0] == packet;
        end
        // The egress model drops its lists in the cycle before the reset
        if (!in_reset(
                cycle
            ) && !in_reset(
                cycle + 1
            ) && xbar_ingress_ready[port] != expect_ready) begin
          fail($sformatf(
               "ready of source %0d is %0d, the held paths give %0d",
               port,
               xbar_ingress_ready[port],
               expect_ready
               ));
        end
        if (ingress_xbar_valid[port] && !xbar_ingress_ready[port] &&
            presented[port] != null && presented[port].follows && presented[port].rows_sent == 0) begin
          held_waits++;
        end
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (ingress_xbar_valid[port] && xbar_ingress_ready[port] && presented[port] != null) begin
          packet = presented[port];
          if (packet.rows_sent == 0 && packet.follows) begin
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
          packet.rows_sent++;
          writers[packet.egress]++;
          if (writers[packet.egress] > most_writers) most_writers = writers[packet.egress];
          if (packet.rows_sent == ((packet.end_row < 1) ? packet.end_row + 1 : 2)) begin
            packet.staged_cycle = cycle;
          end
          if (packet.rows_sent == packet.end_row + 1) begin
            void'(sending[port].pop_front());
            void'(crossing[packet.egress].pop_front());
          end
          presented[port] = null;
        end
      end

      // Present the next row, a stalling packet pauses after some rows
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (presented[port] == null) begin
          ingress_xbar_valid[port] <= 1'b0;
          if (sending[port].size() != 0 && sending[port][0].start_cycle <= cycle) begin
            packet = sending[port][0];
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

      // Book in list order when the rows fit, one phase of directed cases at a time
      while (phase_now < RandomPhase && phase_left[phase_now] == 0) phase_now++;
      source_used = '0;
      egress_used = '0;
      for (int port = 0; port < NUM_PORTS; port++) sched_book[port] <= '0;
      for (
          int index = 0; index < pending.size() && index < 6 && !in_reset(cycle + 1); index++
      ) begin
        packet = pending[index];
        if (packet.phase > phase_now) break;
        rows_left = int'(xbar_sched_rows_free[packet.egress]) -
            (sched_book[packet.egress].valid ? int'(sched_book[packet.egress].rows) : 0);
        if (!source_used[packet.source] && !egress_used[packet.egress] &&
            packet.rows <= rows_left && sending[packet.source].size() < bookings_of(
                packet.source
            ) && (packet.phase < RandomPhase || $urandom % 3 != 0)) begin
          source_used[packet.source] = 1'b1;
          egress_used[packet.egress] = 1'b1;
          sched_book[packet.egress] <= '{
              valid: 1'b1,
              requester: 4'(packet.source),
              tlp_class: CLASS_P,
              rows: 6'(packet.rows),
              data_credits: '0,
              intx_op: INTX_NONE,
              intx_pin: '0
          };
          packet.start_cycle = (packet.phase < RandomPhase) ? cycle + 1 : cycle + 3 + $urandom % 4;
          if (packet.deep) packet.start_cycle = NotYet;
          packet.rows_sent  = 0;
          packet.book_cycle = cycle;
          sending[packet.source].push_back(packet);
          crossing[packet.egress].push_back(packet);
          arriving[packet.egress].push_back(packet);
          pending.delete(index);
          index--;
          booked++;

          // Release the deep bookings once the ingress holds all it may
          if (packet.deep && sending[packet.source].size() > deep_peak) begin
            deep_peak = sending[packet.source].size();
          end
          if (packet.deep && deep_peak == bookings_of(packet.source)) begin
            foreach (sending[packet.source][held])
            sending[packet.source][held].start_cycle = cycle + 1;
          end
        end
      end
    end
  end

  // Egress model: random ready, rebuild packets per output in booking order
  always @(posedge clk or negedge rst_n) begin
    tb_packet packet;
    int dws_here;
    if (!rst_n) begin
      egress_xbar_ready <= '0;
      delivered = 0;
      stream_ready = 0;
      cut_short = 0;
      lost = 0;
      stream_busy = 0;
      stream_seen = 0;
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
        if (port == 0 && stream_seen != 0 && stream_seen < STREAM && egress_xbar_ready[port]) begin
          stream_ready++;
          if (xbar_egress_valid[port]) stream_busy++;
        end
        if (xbar_egress_valid[port] && egress_xbar_ready[port]) begin
          if (arriving[port].size() == 0) begin
            fail($sformatf("beat at output %0d with nothing booked", port));
          end else begin
            packet = arriving[port][0];
            if (xbar_egress_first[port] != (collected[port].size() == 0 && beat_dw_seen[port] == 0))
            begin
              fail($sformatf("first marker wrong at output %0d", port));
            end
            if (xbar_egress_first[port]) begin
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
              if (xbar_egress_side[port] != packet.side) begin
                fail($sformatf("sideband differs at output %0d", port));
              end
            end
            dws_here = packet.payload_dw - collected[port].size();
            if (dws_here > width_of(port)) dws_here = width_of(port);
            for (int dw = 0; dw < dws_here; dw++) begin
              collected[port].push_back(xbar_egress_data[port][dw*32+:32]);
            end
            for (int dw = width_of(port); dw < 32; dw++) begin
              if (xbar_egress_data[port][dw*32+:32] != '0) begin
                fail($sformatf("output %0d drives DWs above its width", port));
                break;
              end
            end
            beat_dw_seen[port]++;
            if (xbar_egress_last[port] && packet.end_row != packet.rows - 1) begin
              // Ended early: only the bad end and the DWs that came are checked
              if (!xbar_egress_bad_end[port]) fail("a packet cut short was not ended bad");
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
            end else if (xbar_egress_last[port]) begin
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
              if (xbar_egress_bad_end[port] != packet.bad) begin
                fail($sformatf(
                     "output %0d bad end %0d, expected %0d",
                     port,
                     xbar_egress_bad_end[port],
                     packet.bad
                     ));
              end
              if (packet.stream) stream_seen++;
              phase_left[packet.phase]--;
              void'(arriving[port].pop_front());
              collected[port].delete();
              beat_dw_seen[port] = 0;
              delivered++;
            end else if (xbar_egress_bad_end[port]) begin
              fail("bad end before the last beat");
            end
          end
        end
      end

      // Everything in flight is lost with the reset
      if (in_reset(cycle + 1) && !in_reset(cycle)) begin
        for (int port = 0; port < NUM_PORTS; port++) begin
          lost += arriving[port].size();
          foreach (arriving[port][index]) phase_left[arriving[port][index].phase]--;
          arriving[port].delete();
          sending[port].delete();
          crossing[port].delete();
          presented[port] = null;
          collected[port].delete();
          beat_dw_seen[port] = 0;
        end
      end
    end
  end

  // Wait for every packet, then report
  initial begin
    done = 1'b0;
    error_count = 0;
    wait (rst_n);
    wait (total_packets != 0 && booked == total_packets && delivered + lost == total_packets);
    repeat (20) @(posedge clk);
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (xbar_sched_rows_free[port] != 5'(stage_of(port))) begin
        fail($sformatf("output %0d ends with %0d rows free", port, xbar_sched_rows_free[port]));
      end
      if (!active(port) && arriving[port].size() != 0) fail("inactive port used");
    end
    if (cut_short == 0) fail("no packet was cut short");
    if (most_writers != 1)
      fail($sformatf("up to %0d packets crossed to one output at once, expected 1", most_writers));
    if (followed != 8) fail($sformatf("%0d of 8 back-to-back bookings crossed", followed));
    if (held_waits == 0) fail("no booking waited on a held path");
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
    $display(
        "[xbar mode %0d] %0d packets delivered, port 0 busy in %0d of %0d ready cycles, %0d back-to-back crossings, %0d cycles waiting on a held path, %0d errors",
        MODE, delivered, stream_busy, stream_ready, followed, held_waits, error_count);
    $display("[xbar mode %0d] source %0d held %0d bookings at once", MODE, deep_source, deep_peak);
    if (RESET_AT != 0)
      $display(
          "[xbar mode %0d] reset at cycle %0d dropped %0d packets in flight", MODE, RESET_AT, lost
      );
    done = 1'b1;
  end

endmodule
