// Link layer tests

int phase;
longint phase_cycle;
int traffic_count = 300;
int tlp_max_dw = 64;
bit small_tlps;
int quiet_cycles;
bit expect_replay_rollover;
bit expect_nullified;
int partner_nullify_period;
int partner_nullified;
bit expect_bad_tlp;
bit expect_link_drop;
bit check_scaled;
bit check_infinite;
bit seq_wrap;
bit dllp_burst_done;
int force_replay_period;
int corrupt_period;
int drop_period;
bit pm_test;
bit relink_queued;
longint relink_active_cycle;
longint relink_accept_cycle;
bit pm_upstream_test;
bit pm_enter_seen;
bit stream_error_test;
int stream_errors_made;
bit fc_refresh_test;
bit pm_ack_seen;
bit pm_l1_seen;
bit pm_queued;
int pm_egress_before;
longint pm_exit_cycle;
bit packing_test;
bit replay_rows_test;
bit lone_duplicate_test;
bit link_up_at_reset;
bit lone_duplicate_acked;
int multi_row_replays;
int drop_tx_acks;
int dropped_acks;
bit ack_latency_test;
bit ack_loaded_test;
bit first_tlp_test;
bit first_tlp_bad;
bit first_tlp_seen;
bit first_active_seen;
int first_active_losses;
longint first_tlp_cycle;
longint partner_init2_cycle = -1;
dl_state_e first_tlp_dl_state;
bit replay_num_test;
bit error_counts_test;
bit dllp_framing_test;
int expected_bad_tlps = -1;
int expected_bad_dllps;
int expected_receiver_errors;
int framing_case;

// Starts inside a TLP: the cut TLP ends bad and is sent again whole
localparam int CUT_CASES = 6;
localparam int CUT_NOPS = 6;
localparam int CUT_NOP_GAP = 20;
localparam int CUT_MORE_WRITES = 4;
localparam int CUT_MIDDLE_DW = 3;
localparam int CUT_LATE_DW = 5;
bit start_cut_test;
int cut_case;
int cut_step;
int cut_nops;
bit [11:0] cut_seq;
int cut_receiver_errors;
int cut_bad_tlps;
int cut_bad_ends;
int cut_aligned_bad_ends;
int cut_naks;
int cut_replays;

// L1 entry under load on a downstream port
localparam int PM_EXIT_QUEUED = 4;
localparam int PM_EXIT_ENTER_PERIOD = 20;
localparam int PM_EXIT_L1_CYCLES = 400;
localparam int PM_TAKE_CYCLES = 6;
bit pm_exit_test;
bit phy_l1_pending;
longint pm_accept_cycles[$];
longint pm_last_accept = -1;
longint pm_request_cycle = -1;
longint pm_answer_cycle = -1;
longint pm_last_tlp_start = -1;
longint pm_last_ack_cycle = -1;
bit [11:0] pm_last_ack_seq;
int pm_tlp_starts_late;
int pm_l1_tlps;
int pm_l1_retrains;
int pm_received_at_l1;

// UpdateFC beyond half the counter range
localparam int FC_ERROR_HDR_STEPS[3] = '{136, 188, 248};
localparam int FC_ERROR_DATA_STEP = 2148;
bit fc_error_test;
int fc_error_index;
int fc_errors_before;
fc_credit_set_t fc_limit_before;

// Closed beats: short and long TLPs mixed so that packed TLPs often end in their own beat,
// with Naks both ways, nullified TLPs and one run of the switch's replay timer
localparam int CLOSE_COUNT = 600;
localparam int CLOSE_NULLIFY_PERCENT = 8;
localparam int CLOSE_CORRUPT_EVERY = 10;
localparam int CLOSE_PARTNER_CORRUPT_PERIOD = 50;
localparam int CLOSE_HOLD_AT = 1500;
localparam int CLOSE_MIN_CLOSES = 20;
localparam int CLOSE_MIN_LATE_SHORT = 5;
bit pack_close_test;
bit close_hold_done;
int close_timeouts_before;

// Packing batches: back-to-back writes of one size each
localparam int PACK_COUNT = 120;
localparam int PACK_PAYLOAD_DW[3] = '{16, 33, 64};
int pack_index;
bit pack_armed;
bit pack_window;
int pack_slots;
int pack_ends;
int pack_dllp_dws;
int packed_boundaries;

function automatic void set_phase(int next);
  phase = next;
  phase_cycle = cycle;
endfunction

// Queue traffic in both directions
function automatic void queue_traffic(int count);
  for (int i = 0; i < count; i++) begin
    partner.send(random_tlp(tlp_max_dw, small_tlps));
    egress_queue.push_back(random_tlp(tlp_max_dw, small_tlps));
    egress_nullify.push_back(nullify_percent > 0 && $urandom_range(99) < nullify_percent);
  end
endfunction

function automatic bit all_done();
  return partner.tx_queue.size() == 0 && partner.replay_buffer.size() == 0 && partner.wire_queue.size() == 0
      && delivered == partner.sent_log.size() && egress_queue.size() == 0 && !egress_busy
      && partner.received.size() == egress_sent.size() && dut.u_tx.tx_all_acked;
endfunction

function automatic void test_setup();
  partner.adv_hdr  = '{32, 32, 0};
  partner.adv_data = '{512, 32, 0};
  case (test_name)
    "basic": ;
    "small": begin
      small_tlps = 1;
      traffic_count = 600;
    end
    "lcrc": begin
      corrupt_period   = 40;
      corrupt_tx_every = 15;
      expect_bad_tlp   = 1;
    end
    "dllp_drop": drop_period = 60;
    "replay_timeout": begin
      traffic_count = 10;
      expect_replay_rollover = 1;
    end
    "seq_wrap": begin
      seq_wrap = 1;
      small_tlps = 1;
      traffic_count = 4300;
      max_cycles = 400000;
    end
    "ack_delay": begin
      partner.ack_delay_min = 400;
      partner.ack_delay_max = 440;
      traffic_count = 200;
    end
    "nullify": begin
      nullify_percent = 10;
      expect_nullified = 1;
      partner_nullify_period = 20;
    end
    "duplicate": force_replay_period = 97;
    "pm": begin
      pm_test = 1;
      traffic_count = 50;
    end
    "pm_exit": begin
      pm_exit_test = 1;
      partner.ack_delay_min = 0;
      partner.ack_delay_max = 0;
      phy_l1_min_cycles = PM_EXIT_L1_CYCLES;
    end
    "fc_update_error", "fc_update_error_scaled": begin
      fc_error_test = 1;
      traffic_count = 100;
      partner.offer_scaled_fc = (test_name == "fc_update_error_scaled");
    end
    "pm_upstream": begin
      pm_upstream_test = 1;
      traffic_count = 50;
    end
    "stream_error": begin
      stream_error_test = 1;
      traffic_count = 300;
    end
    "fc_refresh": begin
      fc_refresh_test = 1;
      traffic_count = 50;
      max_cycles = 60000;
    end
    "link_drop": begin
      expect_link_drop = 1;
      traffic_count = 200;
    end
    "initfc_scaled": begin
      check_scaled = 1;
      partner.offer_scaled_fc = 1;
      partner.adv_hdr = '{300, 100, 0};
      partner.adv_data = '{4000, 0, 0};
      ingress_link_fc_init[CLASS_P].hdr = 12'd300;
      ingress_link_fc_init[CLASS_P].data = 16'd4000;
    end
    "initfc_infinite": begin
      check_infinite = 1;
      partner.adv_hdr = '{0, 0, 0};
      partner.adv_data = '{0, 0, 0};
      ingress_link_fc_init[CLASS_NP].data_infinite = 1'b1;
      ingress_link_fc_init[CLASS_NP].data = 16'd0;
      ingress_link_fc_init[CLASS_CPL].hdr_infinite = 1'b1;
      ingress_link_fc_init[CLASS_CPL].data_infinite = 1'b1;
      ingress_link_fc_init[CLASS_CPL].hdr = 12'd0;
      ingress_link_fc_init[CLASS_CPL].data = 16'd0;
    end
    "packing": begin
      packing_test = 1;
      tx_stall_percent = 0;
      partner.adv_hdr = '{0, 0, 0};
      partner.adv_data = '{0, 0, 0};
    end
    "pack_close": begin
      pack_close_test = 1;
      egress_close_forms = 1;
      wire_model_check = 1;
      nullify_percent = CLOSE_NULLIFY_PERCENT;
      expect_nullified = 1;
      corrupt_tx_every = CLOSE_CORRUPT_EVERY;
      corrupt_period = CLOSE_PARTNER_CORRUPT_PERIOD;
      expect_bad_tlp = 1;
      partner.adv_hdr = '{127, 127, 0};
      partner.adv_data = '{2047, 0, 0};
      cfg_link_max_payload_size = MPS_512;
      max_cycles = 40000;
    end
    "replay_rows": begin
      replay_rows_test = 1;
      corrupt_tx_every = 6;
    end
    "lone_duplicate": lone_duplicate_test = 1;
    "ack_latency": begin
      ack_latency_test = 1;
      tx_stall_percent = 0;
    end
    "ack_latency_loaded": begin
      ack_latency_test = 1;
      ack_loaded_test = 1;
      tx_stall_percent = 0;
      cfg_link_max_payload_size = MPS_256;
    end
    "first_tlp": begin
      first_tlp_test   = 1;
      tx_stall_percent = 0;
      partner.send(ack_latency_write());
    end
    "first_tlp_bad_lcrc": begin
      first_tlp_test = 1;
      first_tlp_bad = 1;
      tx_stall_percent = 0;
      partner.corrupt_next_lcrc = 1;
      partner.send(ack_latency_write());
    end
    "replay_num": begin
      replay_num_test = 1;
      max_cycles = 100000;
    end
    "reset_link_up": begin
      link_up_at_reset = 1;
      traffic_count = 100;
    end
    "error_counts": begin
      error_counts_test = 1;
      tx_stall_percent  = 0;
    end
    "dllp_framing": begin
      dllp_framing_test = 1;
      tx_stall_percent  = 0;
      expected_bad_tlps = 0;
    end
    "start_cut": begin
      start_cut_test = 1;
      tx_stall_percent = 0;
      expected_bad_tlps = 0;
    end
    default: fail($sformatf("unknown test %s", test_name));
  endcase
  set_phase(0);
endfunction

function automatic void test_step();
  // The partner goes quiet in L1 once the DLLPs it queued before PM_Request_Ack are out
  if (phy_l1_pending && partner.wire_queue.size() == 0) begin
    phy_l1_pending = 0;
    phy_l1 = 1;
    phy_l1_since = cycle;
    phy_l1_retrain = 0;
    pm_received_at_l1 = -1;
    pm_l1_retrains = retrain_requests;
    note("partner takes the link to L1");
  end
  if (pm_exit_test && egress_start_accepted) pm_accept_cycles.push_back(cycle);

  case (phase)
    // Wait for DL_Active on both sides
    0: begin
      if (link_dl_state == DL_ACTIVE && partner.active()) begin
        note($sformatf(
             "DL_Active, egress limits P %0d/%0d NP %0d/%0d CPL %0d/%0d",
             link_egress_fc_limit[0].hdr,
             link_egress_fc_limit[0].data,
             link_egress_fc_limit[1].hdr,
             link_egress_fc_limit[1].data,
             link_egress_fc_limit[2].hdr,
             link_egress_fc_limit[2].data
             ));
        check_init();
        if (expect_replay_rollover || replay_num_test) partner.hold_acks = 1;

        if (packing_test) begin
          set_phase(10);
        end else if (replay_rows_test) begin
          queue_large_writes(60, 64);
          set_phase(1);
        end else if (ack_loaded_test) begin
          note($sformatf(
               "switch sends %0d-byte writes back to back, partner a %0d-byte write every %0d cycles",
               loaded_payload_dw * 4,
               ACK_PAYLOAD_DW * 4,
               ACK_LOADED_GAP
               ));
          set_phase(40);
        end else if (ack_latency_test) begin
          set_phase(30);
        end else if (first_tlp_test) begin
          set_phase(1);
        end else if (replay_num_test) begin
          note($sformatf("switch sends %0d TLPs, the partner withholds its Acks", REPLAY_NUM_TLPS));
          for (int i = 0; i < REPLAY_NUM_TLPS; i++) begin
            egress_queue.push_back(random_tlp(8));
            egress_nullify.push_back(0);
          end
          set_phase(50);
        end else if (error_counts_test) begin
          set_phase(60);
        end else if (dllp_framing_test) begin
          set_phase(70);
        end else if (start_cut_test) begin
          set_phase(100);
        end else if (pack_close_test) begin
          note($sformatf(
               "switch sends %0d TLPs mixed to end in their own beats, partner %0d random TLPs",
               CLOSE_COUNT,
               CLOSE_COUNT
               ));
          queue_close_mix(CLOSE_COUNT);
          set_phase(1);
        end else if (pm_exit_test) begin
          note($sformatf(
               "switch keeps %0d writes queued, the partner sends PM_Enter_L1 every %0d cycles",
               PM_EXIT_QUEUED,
               PM_EXIT_ENTER_PERIOD
               ));
          set_phase(80);
        end else if (lone_duplicate_test) begin
          note("partner sends one TLP, and the channel drops the switch's Ack of it");
          partner.send(random_tlp(8));
          drop_tx_acks = 1;
          set_phase(20);
        end else begin
          queue_traffic(traffic_count);
          set_phase(1);
        end
      end else if (cycle > 3000) begin
        fail("link never reached DL_Active");
        finished = 1;
      end
    end

    // Traffic with the test's faults
    1: begin
      if (corrupt_period > 0 && cycle % corrupt_period == 0) partner.corrupt_next_lcrc = 1;
      // Nullify the partner's next TLP, which it then sends again under the same sequence number
      if (partner_nullify_period > 0 && cycle % partner_nullify_period == 0
          && partner.nullify_next == 0 && partner.tx_queue.size() > 0) begin
        partner.nullify_next = 1;
        partner_nullified++;
      end
      if (drop_period > 0 && cycle % drop_period == 0)
        partner.drop_next_dllps = 1 + $urandom_range(2);
      if (force_replay_period > 0 && cycle % force_replay_period == 0 && partner.replay_buffer.size() > 0
          && partner.replay_index < 0)
        partner.start_replay();
      if (small_tlps && !dllp_burst_done && partner.wire_queue.size() == 0 && cycle - phase_cycle > 200) begin
        // A beat full of DLLPs: repeated Acks and NOPs
        for (int i = 0; i < lanes / 2; i++) begin
          partner.push_dllp(i % 2 == 0 ? dllp_ack(partner.next_rx_seq - 1) : 32'h3100_0000);
        end
        dllp_burst_done = 1;
      end
      if (expect_replay_rollover && retrain_requests > 0 && partner.hold_acks) begin
        note($sformatf(
             "%0d replay timeouts and a retrain request, partner sends Acks again", replay_timeouts
             ));
        partner.hold_acks = 0;
      end
      if (seq_wrap) wrap_faults();
      if (pack_close_test) close_replay_timer();
      // Drop the link in the middle of a partner TLP once traffic runs both ways
      if (expect_link_drop && lost_to_link_down == 0 && cycle - phase_cycle == 150)
        partner.drop_link_after_dws = 12;
      // While the link is down, queue TLPs so one is offered in the first DL_Active cycle
      if (expect_link_drop && lost_to_link_down > 0 && link_dl_state != DL_ACTIVE && !relink_queued) begin
        note("link is down, TLPs wait for its return");
        queue_traffic(100);
        relink_queued = 1;
      end
      if (relink_queued && relink_active_cycle == 0 && link_dl_state == DL_ACTIVE) begin
        relink_active_cycle = cycle;
      end
      if (relink_queued && relink_accept_cycle == 0 && egress_accepted) begin
        relink_accept_cycle = cycle;
        note($sformatf(
             "first TLP taken %0d cycles after DL_Active returned",
             relink_accept_cycle - relink_active_cycle
             ));
        expect_link_drop = 0;
      end
      if (all_done() && !partner.hold_acks && !expect_link_drop) begin
        quiet_cycles++;
        if (quiet_cycles > 200 && pm_test) begin
          note("partner sends PM_Enter_L1");
          partner.push_dllp(32'h2000_0000);
          pm_egress_before = partner.received.size();
          set_phase(2);
        end else if (quiet_cycles > 200 && pm_upstream_test && phase == 1) begin
          note("upstream bridge enters D3hot");
          cfg_link_d3hot <= 1'b1;
          pm_egress_before = partner.received.size();
          set_phase(4);
        end else if (quiet_cycles > 200 && fc_error_test && fc_error_index == 0) begin
          note("partner sends UpdateFC-P beyond half the counter range");
          set_phase(90);
        end else if (quiet_cycles > 200 && fc_refresh_test) begin
          note("link stays idle for 40000 cycles, the partner checks UpdateFC refresh");
          set_phase(3);
        end else if (quiet_cycles > 200) finished = 1;
      end else begin
        quiet_cycles = 0;
      end
    end
    // Power management: PM_Request_Ack once all is acknowledged, no TLP until the partner talks again
    2: begin
      if (link_l1_active) pm_l1_seen = 1;
      if (pm_ack_seen && pm_l1_seen && !pm_queued) begin
        egress_queue.push_back(random_tlp(8));
        egress_nullify.push_back(0);
        pm_queued = 1;
      end
      if (pm_l1_seen && link_l1_active && partner.received.size() > pm_egress_before)
        fail("switch sent a TLP while in L1");
      if (pm_l1_seen && !link_l1_active && pm_exit_cycle == 0) begin
        pm_exit_cycle = cycle;
        note("switch leaves L1 once the link is back in L0");
      end
      if (pm_exit_cycle > 0 && all_done()) finished = 1;
      if (cycle - phase_cycle > 20000) begin
        fail("power management sequence did not finish");
        finished = 1;
      end
    end

    // Upstream D3hot: PM_Enter_L1 once all is acknowledged, L1 after PM_Request_Ack, no TLP in L1
    4: begin
      if (pm_enter_seen && !pm_ack_seen) begin
        partner.push_dllp(32'h2400_0000);
        pm_ack_seen = 1;
        note("partner answers with PM_Request_Ack");
      end
      if (link_l1_active && !pm_l1_seen) begin
        pm_l1_seen = 1;
        egress_queue.push_back(random_tlp(8));
        egress_nullify.push_back(0);
        note("upstream port in L1, a TLP waits at the egress");
      end
      if (link_l1_active && partner.received.size() > pm_egress_before)
        fail("switch sent a TLP while in L1");
      if (pm_l1_seen && cycle - phase_cycle > 2000 && cfg_link_d3hot) begin
        cfg_link_d3hot <= 1'b0;
        pm_exit_cycle = cycle;
        note("upstream bridge leaves D3hot");
      end
      if (pm_exit_cycle > 0 && all_done()) finished = 1;
      if (cycle - phase_cycle > 20000) begin
        fail("upstream power management sequence did not finish");
        finished = 1;
      end
    end

    // L1 under load: the partner asks until answered, then holds the link in L1
    80: begin
      if (egress_queue.size() < PM_EXIT_QUEUED && pm_answer_cycle < 0)
        queue_large_writes(PM_EXIT_QUEUED - egress_queue.size(), 16);
      if (pm_answer_cycle < 0 && (cycle - phase_cycle) % PM_EXIT_ENTER_PERIOD == 0
          && cycle - phase_cycle >= 200)
        partner.push_dllp(32'h2000_0000);
      if (phy_l1 && pm_received_at_l1 < 0) pm_received_at_l1 = partner.received.size();
      if (phy_l1 && partner.received.size() > pm_received_at_l1) begin
        pm_l1_tlps += partner.received.size() - pm_received_at_l1;
        pm_received_at_l1 = partner.received.size();
      end
      if (pm_exit_cycle == 0 && pm_answer_cycle >= 0 && !phy_l1 && cycle > pm_answer_cycle) begin
        pm_exit_cycle = cycle;
        note($sformatf("link back in L0 after %0d cycles in L1", cycle - pm_answer_cycle));
      end
      if (pm_exit_cycle > 0 && all_done()) begin
        check_pm_exit();
        set_phase(1);
      end
      if (cycle - phase_cycle > 20000) begin
        fail("L1 entry under load did not finish");
        finished = 1;
      end
    end

    // UpdateFC-P beyond half the counter range, one at a time, then traffic again
    90: begin
      if (cycle - phase_cycle == 1) begin
        fc_errors_before = fc_protocol_errors;
        fc_limit_before  = link_egress_fc_limit;
        partner.push_dllp(bad_update_fc(fc_error_index));
      end
      if (cycle - phase_cycle == 100) begin
        check_update_fc_error(fc_error_index);
        fc_error_index++;
        if (fc_error_index < 4) begin
          set_phase(90);
        end else begin
          note("traffic again after the ignored UpdateFC DLLPs");
          queue_traffic(traffic_count);
          set_phase(1);
        end
      end
    end

    // Idle link: UpdateFC must keep coming
    3: begin
      if (cycle - phase_cycle > 40000) finished = 1;
    end

    // Packing: one batch of back-to-back writes of one size
    10: begin
      note($sformatf(
           "batch of %0d back-to-back writes with %0d payload DWs",
           PACK_COUNT,
           PACK_PAYLOAD_DW[pack_index]
           ));
      queue_large_writes(PACK_COUNT, PACK_PAYLOAD_DW[pack_index]);
      pack_armed = 1;
      pack_window = 0;
      pack_slots = 0;
      pack_ends = 0;
      pack_dllp_dws = 0;
      set_phase(11);
    end
    11: begin
      if (!pack_armed && egress_queue.size() == 0 && !egress_busy
          && partner.received.size() == egress_sent.size()) begin
        check_packing();
        pack_index++;
        set_phase(pack_index < 3 ? 10 : 1);
      end else if (cycle - phase_cycle > 20000) begin
        fail("packing batch did not finish");
        finished = 1;
      end
    end

    // Lone duplicate: the partner replays a TLP the switch took, with nothing else in flight
    20: begin
      if (delivered == 1 && dropped_acks == 1 && cycle - phase_cycle > 100
          && partner.replay_buffer.size() == 1 && partner.replay_index < 0) begin
        note("partner replays its TLP, which the switch must take as a duplicate and Ack");
        partner.start_replay();
        set_phase(21);
      end else if (cycle - phase_cycle > 5000) begin
        fail("the switch's Ack of the partner's TLP never came");
        finished = 1;
      end
    end
    21: begin
      if (partner.replay_buffer.size() == 0) begin
        note($sformatf("switch Acks the duplicate after %0d cycles", cycle - phase_cycle));
        lone_duplicate_acked = 1;
        set_phase(1);
      end else if (cycle - phase_cycle > 2000) begin
        fail("the lone duplicate TLP was not Acked within 2000 cycles");
        finished = 1;
      end
    end
    // REPLAY_NUM: an Ack after the tenth replay, a Nak that purges after the thirteenth
    50: begin
      if (replay_num_replays == REPLAY_NUM_ACK_AT && replay_num_step == 0
          && cycle - replay_num_replay_cycle > REPLAY_NUM_SETTLE) begin
        note($sformatf("partner Acks %03x, the oldest stored TLP", replay_num_oldest));
        partner.push_dllp(dllp_ack(12'(replay_num_oldest)));
        replay_num_purged();
        replay_num_step = 1;
      end
      if (replay_num_replays == REPLAY_NUM_NAK_AT && replay_num_step == 1
          && cycle - replay_num_replay_cycle > REPLAY_NUM_SETTLE) begin
        note($sformatf("partner Naks %03x, which purges it and starts a replay", replay_num_oldest
             ));
        partner.push_dllp(dllp_nak(12'(replay_num_oldest)));
        replay_num_purged();
        replay_num_step = 2;
      end
      if (replay_num_replays == REPLAY_NUM_LAST) begin
        note("partner sends Acks again");
        partner.hold_acks = 0;
        set_phase(1);
      end
      if (cycle - phase_cycle > 80000) begin
        fail($sformatf("only %0d replays seen", replay_num_replays));
        finished = 1;
      end
    end
    // Error counts: six short writes packed in one beat, the third with a bad LCRC
    60: begin
      if (cycle - phase_cycle == 50) begin
        note("partner sends six short writes packed back to back, the third with a bad LCRC");
        partner.corrupt_seq = (partner.next_tx_seq + 2) % 4096;
        for (int i = 0; i < 6; i++) partner.send(short_write());
        expected_bad_tlps = 4;
      end
      if (cycle - phase_cycle > 50 && partner.idle() && delivered == 6) begin
        note("partner sends two NOP DLLPs with bad CRCs in one beat");
        for (int i = 0; i < 2; i++) begin
          partner.push_dllp(DLLP_NOP_BODY);
          partner.wire_queue[$].data ^= 32'h0001_0000;
        end
        expected_bad_dllps = 2;
        set_phase(1);
      end
      if (cycle - phase_cycle > 5000) begin
        fail("the six writes were not delivered");
        finished = 1;
      end
    end
    // DLLP framing: a start marker in the second DW of a NOP DLLP
    70: begin
      if (cycle - phase_cycle > 50 && partner.idle() && delivered == framing_case) begin
        if (framing_case == 4) begin
          set_phase(1);
        end else begin
          start_inside_dllp(framing_case);
          framing_case++;
          phase_cycle = cycle;
        end
      end
      if (cycle - phase_cycle > 5000) begin
        fail($sformatf("framing case %0d did not finish", framing_case));
        finished = 1;
      end
    end
    // Starts inside a TLP, one case at a time from an idle partner
    100: begin
      case (cut_step)
        0: begin
          if (cycle - phase_cycle > 50 && partner.idle() && delivered == partner.sent_log.size()) begin
            if (cut_case == CUT_CASES) begin
              set_phase(1);
            end else begin
              cut_receiver_errors = receiver_errors;
              cut_bad_tlps = bad_tlps;
              cut_bad_ends = bad_ends;
              cut_aligned_bad_ends = aligned_bad_ends;
              cut_naks = partner.naks_received;
              cut_replays = partner.replays;
              cut_nops = 0;
              cut_tlp(cut_case);
              cut_step = 1;
              phase_cycle = cycle;
            end
          end
        end
        1: begin
          if (cut_by_dllp(
                  cut_case
              ) && cut_nops < CUT_NOPS && cycle > phase_cycle &&
                  (cycle - phase_cycle) % CUT_NOP_GAP == 0) begin
            partner.push_dllp(DLLP_NOP_BODY);
            cut_nops++;
          end
          if (partner.replays == cut_replays && partner.acked_seq == cut_seq)
            fail($sformatf("the switch acknowledged the cut TLP %03x", cut_seq));
          if ((!cut_by_dllp(
                  cut_case
              ) || cut_nops == CUT_NOPS) && partner.idle() &&
                  delivered == partner.sent_log.size()) begin
            note($sformatf("partner sends %0d more writes", CUT_MORE_WRITES));
            for (int i = 0; i < CUT_MORE_WRITES; i++) partner.send(short_write());
            cut_step = 2;
          end
        end
        default: begin
          if (partner.idle() && delivered == partner.sent_log.size()) begin
            check_cut(cut_case);
            cut_case++;
            cut_step = 0;
            phase_cycle = cycle;
          end
        end
      endcase
      if (cycle - phase_cycle > 8000) begin
        fail($sformatf("cut case %0d did not finish in step %0d", cut_case, cut_step));
        finished = 1;
      end
    end
    // Ack latency under load: Max_Payload_Size goes from 256 to 512 bytes halfway
    40: begin
      if (egress_queue.size() < 4) queue_large_writes(4, loaded_payload_dw);
      if (egress_queue.size() == 0 && !egress_busy) loaded_idle_cycles++;
      if (loaded_sent < ACK_LOADED_COUNT && cycle % ACK_LOADED_GAP == 0) begin
        partner.send(ack_latency_write());
        loaded_sent++;
      end
      if (loaded_sent == ACK_LOADED_COUNT / 2 && cfg_link_max_payload_size == MPS_256) begin
        note("Max_Payload_Size set to 512 bytes, the switch's writes grow to 512 bytes");
        cfg_link_max_payload_size <= MPS_512;
        loaded_payload_dw = 128;
      end
      if (loaded_sent == ACK_LOADED_COUNT) set_phase(1);
    end
    // Ack latency: single TLPs after idle, then back-to-back TLPs
    30: begin
      if (ack_waiting.size() > 0 || partner.tx_queue.size() > 0 || partner.wire_queue.size() > 0
          || partner.replay_buffer.size() > 0) begin
        ack_idle_since = cycle;
      end else if (ack_measured[0] == ACK_SINGLE_COUNT) begin
        note($sformatf(
             "%0d back-to-back writes of %0d bytes from the partner",
             ACK_BURST_COUNT,
             ACK_PAYLOAD_DW * 4
             ));
        ack_burst = 1;
        for (int i = 0; i < ACK_BURST_COUNT; i++) partner.send(ack_latency_write());
        set_phase(1);
      end else if (cycle - ack_idle_since > ACK_IDLE_CYCLES) begin
        partner.send(ack_latency_write());
      end
      if (cycle - phase_cycle > 20000) begin
        fail("single TLPs after idle did not finish");
        finished = 1;
      end
    end
    default: ;
  endcase
  if (link_ingress_fc_scaled === 1'b1 && !partner.offer_scaled_fc)
    fail("link_ingress_fc_scaled is set though the partner never offered Scaled Flow Control");
  check_egress_delivery();
endfunction

// Watch the switch's DLLPs for PM_Request_Ack
function automatic void watch_tx_dllps(beat_t beat);
  for (int k = 0; k < lanes; k++) begin
    if (pm_exit_test && beat.tlp_start[k]) begin
      longint accepted = pm_accept_cycles.size() > 0 ? pm_accept_cycles.pop_front() : -1;
      pm_last_tlp_start = cycle;
      if (pm_request_cycle >= 0 && pm_answer_cycle < 0) begin
        pm_tlp_starts_late++;
        note($sformatf(
             "TLP %03x starts %0d cycles after the partner's PM_Enter_L1, taken %0d cycles after",
             beat.data[k][11:0],
             cycle - pm_request_cycle,
             accepted - pm_request_cycle
             ));
        if (accepted < 0 || accepted - pm_request_cycle > PM_TAKE_CYCLES)
          fail($sformatf(
               "TLP %03x was taken %0d cycles after the partner's PM_Enter_L1, limit %0d",
               beat.data[k][11:0],
               accepted - pm_request_cycle,
               PM_TAKE_CYCLES
               ));
      end
      if (pm_answer_cycle >= 0 && pm_exit_cycle == 0)
        fail($sformatf(
             "TLP %03x starts %0d cycles after PM_Request_Ack, before the link is back in L0",
             beat.data[k][11:0],
             cycle - pm_answer_cycle
             ));
    end
  end
  for (int k = 0; k + 1 < lanes; k++) begin
    if ((pm_test || pm_exit_test) && beat.dllp_start[k] && beat.data[k] == 32'h2400_0000
        && !phy_l1 && pm_answer_cycle < 0) begin
      phy_l1_pending  = 1;
      pm_answer_cycle = cycle;
      if (pm_exit_test && (pm_last_ack_seq != 12'(partner.next_rx_seq - 1) || pm_last_ack_cycle < 0))
        fail($sformatf(
             "PM_Request_Ack before the Ack of TLP %03x, the last Ack sent is %03x",
             12'(partner.next_rx_seq - 1),
             pm_last_ack_seq
             ));
      pm_l1_retrains = retrain_requests;
    end
    if (beat.dllp_start[k] && beat.data[k] == 32'h2000_0000 && !pm_enter_seen) begin
      pm_enter_seen = 1;
      note("switch sends PM_Enter_L1");
    end
    if (!pm_upstream_test && beat.dllp_start[k] && beat.data[k] == 32'h2400_0000 && !pm_ack_seen) begin
      pm_ack_seen = 1;
      note("switch answers with PM_Request_Ack");
    end
  end
endfunction

// Watch the partner's DLLPs for PM_Enter_L1 and Acks
function automatic void watch_rx_dllps(beat_t beat);
  if (!pm_exit_test) return;
  for (int k = 0; k + 1 < lanes; k++) begin
    if (beat.dllp_start[k] && beat.data[k] == 32'h2000_0000 && pm_request_cycle < 0) begin
      pm_request_cycle = cycle;
      note("partner sends PM_Enter_L1");
    end
    if (beat.dllp_start[k] && beat.data[k][31:24] == 8'h00) begin
      pm_last_ack_cycle = cycle;
      pm_last_ack_seq   = beat.data[k][11:0];
    end
  end
endfunction

// Judge L1 entry under load
function automatic void check_pm_exit();
  bit [11:0] last_seq = 12'(partner.next_rx_seq - 1);
  note($sformatf(
       "PM_Enter_L1 at %0d, last TLP start at %0d, last Ack %03x at %0d, PM_Request_Ack at %0d",
       pm_request_cycle,
       pm_last_tlp_start,
       pm_last_ack_seq,
       pm_last_ack_cycle,
       pm_answer_cycle
       ));
  note($sformatf(
       "%0d TLPs started after the request, %0d TLPs sent in L1, %0d retrain requests in L1",
       pm_tlp_starts_late,
       pm_l1_tlps,
       retrain_requests - pm_l1_retrains
       ));
  if (pm_request_cycle < 0 || pm_answer_cycle < 0) fail("no PM_Enter_L1 and PM_Request_Ack");
  if (pm_l1_tlps > 0) fail($sformatf("%0d TLPs sent while the link was in L1", pm_l1_tlps));
  if (retrain_requests - pm_l1_retrains != 1)
    fail($sformatf(
         "%0d retrain requests with TLPs waiting in L1, expected 1",
         retrain_requests - pm_l1_retrains
         ));
endfunction

// UpdateFC-P whose header or data limit runs past half the counter range above the credits used
function automatic bit [31:0] bad_update_fc(int index);
  int factor = partner.scaled ? 4 : 1;
  int hdr_used = int'((egress_used_hdr[CLASS_P] + factor - 1) / factor);
  int data_used = int'((egress_used_data[CLASS_P] + factor - 1) / factor);
  bit [7:0] hdr_field = 8'(partner.rx_sent_hdr[CLASS_P] / factor);
  bit [11:0] data_field = 12'(partner.rx_sent_data[CLASS_P] / factor);
  bit [1:0] scale = partner.scaled ? 2'd2 : 2'd0;
  if (index < 3) hdr_field = 8'(hdr_used + FC_ERROR_HDR_STEPS[index]);
  else data_field = 12'(data_used + FC_ERROR_DATA_STEP);
  note($sformatf(
       "UpdateFC-P header field %0d, data field %0d, %0d and %0d used, scale %0d",
       hdr_field,
       data_field,
       hdr_used,
       data_used,
       factor
       ));
  return dllp_fc(DLLP_UPDATEFC_P, hdr_field, data_field, scale, scale);
endfunction

function automatic void check_update_fc_error(int index);
  if (fc_protocol_errors != fc_errors_before + 1)
    fail($sformatf(
         "%0d Flow Control Protocol Errors for one bad UpdateFC",
         fc_protocol_errors - fc_errors_before
         ));
  if (link_egress_fc_limit != fc_limit_before)
    fail($sformatf(
         "posted limits %0d/%0d became %0d/%0d after an ignored UpdateFC",
         fc_limit_before[CLASS_P].hdr,
         fc_limit_before[CLASS_P].data,
         link_egress_fc_limit[CLASS_P].hdr,
         link_egress_fc_limit[CLASS_P].data
         ));
  if (link_egress_fc_limit[CLASS_P].hdr != 12'(partner.rx_sent_hdr[CLASS_P])
      || link_egress_fc_limit[CLASS_P].data != 16'(partner.rx_sent_data[CLASS_P]))
    fail($sformatf(
         "posted limits %0d/%0d, the partner advertised %0d/%0d",
         link_egress_fc_limit[CLASS_P].hdr,
         link_egress_fc_limit[CLASS_P].data,
         partner.rx_sent_hdr[CLASS_P],
         partner.rx_sent_data[CLASS_P]
         ));
endfunction

// Sequence wrap: Nak of the oldest entry while the replay runs with credits starved
bit wrap_starved;
bit wrap_rx_armed;
bit wrap_rx_held;
longint wrap_starved_cycle;
longint wrap_rx_cycle;
int wrap_naks;

function automatic void wrap_faults();
  int tx_seq = int'(dut.u_tx.next_transmit_seq_q);

  // Partner side: its TLP FFF is corrupted, and the switch returns no credits during the replay
  if (!wrap_rx_armed && partner.next_tx_seq >= 12'hFF0) begin
    partner.corrupt_seq = 12'hFFF;
    wrap_rx_armed = 1;
    wrap_naks = partner.naks_received;
  end
  if (wrap_rx_armed && !wrap_rx_held && partner.naks_received > wrap_naks) begin
    hold_credits  = 1;
    wrap_rx_held  = 1;
    wrap_rx_cycle = cycle;
    note(
        "switch Naks the partner's oldest TLP at the wrap and holds its credits during the replay");
  end
  if (wrap_rx_held && hold_credits && cycle - wrap_rx_cycle > 2000) begin
    hold_credits = 0;
    note("switch returns credits again");
  end

  // Switch side: its TLP FFE is corrupted, and the partner returns no credits during the replay
  if (!wrap_starved && tx_seq >= 12'hFF0 && corrupt_tx_seq < 0 && corrupted_tx == 0)
    corrupt_tx_seq = 12'hFFE;
  if (!wrap_starved && corrupted_tx > 0) begin
    for (int c = 0; c < 3; c++) partner.hold_release[c] = 1;
    wrap_starved = 1;
    wrap_starved_cycle = cycle;
    note("switch TLP FFE corrupted, partner holds the switch's credits during the replay");
  end
  if (wrap_starved && partner.hold_release[0] && cycle - wrap_starved_cycle > 3000) begin
    for (int c = 0; c < 3; c++) partner.hold_release[c] = 0;
    note("partner returns credits again");
  end
endfunction

function automatic void check_init();
  for (int c = 0; c < 3; c++) begin
    bit infinite_hdr = (partner.adv_hdr[c] == 0);
    bit infinite_data = (partner.adv_data[c] == 0);
    if (link_egress_fc_limit[c].hdr_infinite != infinite_hdr
        || (!infinite_hdr && link_egress_fc_limit[c].hdr != 12'(partner.adv_hdr[c])))
      fail($sformatf(
           "class %0d header limit %0d (infinite %0d), partner advertised %0d",
           c,
           link_egress_fc_limit[c].hdr,
           link_egress_fc_limit[c].hdr_infinite,
           partner.adv_hdr[c]
           ));
    if (link_egress_fc_limit[c].data_infinite != infinite_data
        || (!infinite_data && link_egress_fc_limit[c].data != 16'(partner.adv_data[c])))
      fail($sformatf(
           "class %0d data limit %0d (infinite %0d), partner advertised %0d",
           c,
           link_egress_fc_limit[c].data,
           link_egress_fc_limit[c].data_infinite,
           partner.adv_data[c]
           ));
    if (!ingress_link_fc_init[c].hdr_infinite && partner.peer_init_hdr[c] != int'(ingress_link_fc_init[c].hdr))
      fail($sformatf(
           "partner saw %0d header credits of class %0d, switch has %0d",
           partner.peer_init_hdr[c],
           c,
           ingress_link_fc_init[c].hdr
           ));
    if (!ingress_link_fc_init[c].data_infinite
        && partner.peer_init_data[c] != int'(ingress_link_fc_init[c].data))
      fail($sformatf(
           "partner saw %0d data credits of class %0d, switch has %0d",
           partner.peer_init_data[c],
           c,
           ingress_link_fc_init[c].data
           ));
  end
  if (check_scaled && !partner.scaled) fail("Scaled Flow Control was not negotiated");
  if (link_ingress_fc_scaled !== partner.scaled)
    fail($sformatf(
         "link_ingress_fc_scaled is %b, the partner negotiated %0d",
         link_ingress_fc_scaled,
         partner.scaled
         ));
endfunction

function automatic void test_finish();
  note($sformatf(
       "delivered %0d of %0d partner TLPs, partner received %0d of %0d switch TLPs",
       delivered,
       partner.sent_log.size(),
       partner.received.size(),
       egress_sent.size()
       ));
  note($sformatf(
       "bad TLPs %0d, bad DLLPs %0d, replay timeouts %0d, rollovers %0d, retrain requests %0d",
       bad_tlps,
       bad_dllps,
       replay_timeouts,
       replay_rollovers,
       retrain_requests
       ));
  note($sformatf(
       "partner: Naks sent %0d received %0d, duplicates %0d, nullified %0d, replays %0d",
       partner.naks_sent,
       partner.naks_received,
       partner.duplicates,
       partner.nullified_received,
       partner.replays
       ));
  note($sformatf(
       "receive beats: up to %0d TLP starts and %0d DLLP starts, ingress up to %0d starts",
       max_rx_tlp_starts,
       max_rx_dllp_starts,
       max_ingress_starts
       ));
  if (!all_done()) fail("traffic did not complete");
  if (dl_protocol_errors != 0) fail($sformatf("%0d Data Link Protocol Errors", dl_protocol_errors));
  // Only the error and framing tests corrupt a DLLP, so any other bad DLLP is the switch's mistake
  if (bad_dllps != expected_bad_dllps)
    fail($sformatf("%0d bad DLLPs reported, %0d expected", bad_dllps, expected_bad_dllps));
  if (!stream_error_test && receiver_errors != expected_receiver_errors)
    fail($sformatf(
         "%0d receiver errors reported, %0d expected", receiver_errors, expected_receiver_errors));
  if (expected_bad_tlps >= 0 && bad_tlps != expected_bad_tlps)
    fail($sformatf("%0d bad TLPs reported, %0d expected", bad_tlps, expected_bad_tlps));
  if (error_counts_test && max_rx_tlp_starts < 5)
    fail($sformatf("the six writes came in beats of %0d TLP starts, not 5", max_rx_tlp_starts));
  if (dllp_framing_test && delivered != 4) fail($sformatf("%0d of 4 TLPs delivered", delivered));
  // The aligned stream toward the ingress carries the same TLPs and bad ends
  if (aligned_delivered != delivered || aligned_bad_ends != bad_ends)
    fail($sformatf(
         "%0d TLPs and %0d bad ends toward the ingress, %0d and %0d at the link output",
         aligned_delivered,
         aligned_bad_ends,
         delivered,
         bad_ends
         ));
  if (start_cut_test && cut_case != CUT_CASES)
    fail($sformatf("%0d of %0d cut cases ran", cut_case, CUT_CASES));
  if (stream_error_test && (receiver_errors == 0 || stream_errors_made == 0))
    fail("a broken receive beat was not reported as a receiver error");
  if (pm_upstream_test && (!pm_enter_seen || !pm_l1_seen || pm_exit_cycle == 0))
    fail("no PM_Enter_L1, L1 and exit on the upstream port");
  if (pm_exit_test && pm_exit_cycle == 0) fail("no return to L0 after PM_Request_Ack");
  if (fc_error_test && (fc_error_index != 4 || fc_protocol_errors != 4))
    fail($sformatf(
         "%0d Flow Control Protocol Errors over %0d bad UpdateFC DLLPs, expected 4 of 4",
         fc_protocol_errors,
         fc_error_index
         ));
  if (!fc_error_test && fc_protocol_errors != 0)
    fail($sformatf("%0d Flow Control Protocol Errors", fc_protocol_errors));
  if (expect_replay_rollover && (replay_timeouts < 4 || replay_rollovers < 1 || retrain_requests != replay_rollovers))
    fail("replay timeouts did not roll REPLAY_NUM over with a retrain request");
  if (expect_bad_tlp && (bad_tlps == 0 || partner.naks_received == 0 || corrupted_tx == 0 || partner.naks_sent == 0))
    fail("LCRC corruption did not lead to Naks in both directions");
  // A nullified TLP from the partner draws no error, Ack or Nak, and its copy is delivered once
  if (partner_nullify_period > 0) begin
    note($sformatf(
         "partner nullified %0d TLPs, %0d reached the ingress with a bad end",
         partner_nullified - int'(partner.nullify_next),
         bad_ends
         ));
    if (partner_nullified - int'(partner.nullify_next) < 5)
      fail("partner nullified fewer than 5 TLPs");
    if (bad_tlps != 0 || partner.naks_received != 0 || partner.replays != 0)
      fail($sformatf(
           "nullified TLPs drew %0d bad TLP reports, %0d Naks and %0d replays",
           bad_tlps,
           partner.naks_received,
           partner.replays
           ));
  end
  if (expect_nullified && (partner.nullified_received != egress_nullified || egress_nullified == 0))
    fail($sformatf(
         "partner saw %0d nullified TLPs, %0d were sent",
         partner.nullified_received,
         egress_nullified
         ));
  if (small_tlps && lanes >= 8 && max_rx_tlp_starts < (lanes + 4) / 5)
    fail($sformatf("no receive beat with %0d TLP starts", (lanes + 4) / 5));
  if (small_tlps && max_rx_dllp_starts < lanes / 2)
    fail($sformatf("no receive beat with %0d DLLPs", lanes / 2));
  if (seq_wrap && (delivered < 4096 || partner.received.size() < 4096 || !wrap_rx_held || corrupted_tx == 0))
    fail("sequence numbers did not wrap with a Nak of the oldest entry in both directions");
  if (test_name == "link_drop" && lost_to_link_down == 0) fail("link never dropped");
  // The egress offers a TLP as soon as DL_Active is seen, and it is taken in the next cycle
  if (test_name == "link_drop" && (relink_accept_cycle == 0 || relink_accept_cycle - relink_active_cycle > 2))
    fail("no TLP taken in the first cycles after the link returned");
  if (test_name == "duplicate" && partner.replays == 0) fail("partner never replayed");
  if (stream_error_test && partner.replays == 0)
    fail("partner never replayed after the broken beat");
  // Duplicates never reach the ingress, not even with a bad end
  if (test_name == "duplicate" && bad_ends != 0)
    fail($sformatf("%0d TLPs reached the ingress with a bad end", bad_ends));
  // Bad LCRCs the channel made on purpose are counted by the partner as errors
  if (pm_test && (!pm_ack_seen || !pm_l1_seen || pm_exit_cycle == 0))
    fail("no PM_Request_Ack, L1 and exit");
  if (partner.errors != expected_partner_errors)
    fail($sformatf(
         "partner found %0d errors, %0d of them expected", partner.errors, expected_partner_errors
         ));
  if (packing_test && pack_index != 3) fail("not every packing batch was measured");
  if (packing_test && packed_boundaries == 0)
    fail("no TLP started in the beat where the one before it ended");
  if (pack_close_test) check_pack_close();
  if (replay_rows_test && (multi_row_replays == 0 || corrupted_tx == 0))
    fail("no TLP of more than one replay row was replayed");
  if (replay_rows_test && (dut.u_tx.rows_free_q != (REPLAY_ADDR_W + 1)'(REPLAY_ROWS)
      || dut.u_tx.head_q != dut.u_tx.tail_q))
    fail($sformatf(
         "replay buffer not drained after the last Ack: %0d rows free, head %0d, tail %0d",
         dut.u_tx.rows_free_q,
         dut.u_tx.head_q,
         dut.u_tx.tail_q
         ));
  if (lone_duplicate_test && (!lone_duplicate_acked || partner.replays != 1 || delivered != 1))
    fail("the lone duplicate was not Acked once and kept from the ingress");
  if (link_up_at_reset && (partner.scaled || delivered == 0 || partner.received.size() == 0))
    fail("traffic did not run unscaled after a reset with the link up");
  if (ack_latency_test) check_ack_latency();
  if (first_tlp_test) check_first_tlp();
  if (replay_num_test) check_replay_num();
  if (errors == 0) $display("PASS %s", test_name);
  else $display("FAIL %s with %0d errors", test_name, errors);
endfunction

// Writes of one payload size with 4-DW headers, queued back to back at the egress
function automatic void queue_large_writes(int count, int payload_dw);
  for (int i = 0; i < count; i++) begin
    bit [31:0] data[$];
    for (int k = 0; k < payload_dw; k++) data.push_back($urandom);
    egress_queue.push_back(pza_tlp::mem_write(
                           64'h1_0000_0000 + 64'($urandom_range(1023)) * 64, data, 16'h0200));
    egress_nullify.push_back(0);
  end
endfunction


// Count the PHY's ready slots from the batch's first TLP start to its last TLP end
function automatic void measure_packing(bit valid, bit ready, beat_t beat);
  bit end_seen = 0;
  if (!pack_armed) return;
  if (valid && ready && !pack_window && beat.tlp_start != 0) pack_window = 1;
  if (!pack_window) return;
  if (ready) pack_slots++;
  if (!(valid && ready)) return;
  for (int k = 0; k < lanes; k++) begin
    if (beat.dllp_start[k]) pack_dllp_dws += 2;
    if (beat.end_flag[k]) pack_ends++;
  end
  for (int k = 0; k < lanes; k++) begin
    if (beat.end_flag[k]) end_seen = 1;
    if (beat.tlp_start[k] && end_seen) packed_boundaries++;
  end
  if (pack_ends >= PACK_COUNT) pack_armed = 0;
endfunction

// Compare with the wire: sequence DW, 4 header DWs, payload and LCRC per TLP, one TLP start a beat
function automatic void check_packing();
  int  wire_dw = 1 + 4 + PACK_PAYLOAD_DW[pack_index] + 1;
  real expected = (real'(wire_dw) / real'(lanes) > 1.0) ? real'(wire_dw) / real'(lanes) : 1.0;
  real measured = real'(pack_slots) / real'(PACK_COUNT);
  real allowed = expected * PACK_COUNT + real'(pack_dllp_dws) / real'(lanes) + 1.0;
  note($sformatf(
       "packing x%0d, %0d-byte writes: %.3f beats per TLP, the wire needs %.3f (%0d slots, %0d DLLP DWs)",
       lanes / 2,
       PACK_PAYLOAD_DW[pack_index] * 4,
       measured,
       expected,
       pack_slots,
       pack_dllp_dws
       ));
  if (real'(pack_slots) > allowed)
    fail($sformatf(
         "%0d-byte writes take %.3f beats per TLP at x%0d, the wire needs %.3f",
         PACK_PAYLOAD_DW[pack_index] * 4,
         measured,
         lanes / 2,
         expected
         ));
endfunction

// Check the packed stream: a TLP start follows DW 0 or a DW inside a packet, never an idle DW
bit pack_rule_in_tlp;
int pack_rule_dllp_rest;

function automatic void check_packed_beat(beat_t beat);
  bit previous_busy = 1;
  for (int k = 0; k < lanes; k++) begin
    bit busy;
    if (beat.tlp_start[k] && k > 0 && !previous_busy)
      fail($sformatf("idle DW ahead of a TLP start at DW %0d", k));
    if (beat.tlp_start[k]) pack_rule_in_tlp = 1;
    busy = pack_rule_in_tlp || pack_rule_dllp_rest > 0 || beat.dllp_start[k];
    if (beat.dllp_start[k]) pack_rule_dllp_rest = 2;
    if (pack_rule_dllp_rest > 0) pack_rule_dllp_rest--;
    if (beat.end_flag[k]) pack_rule_in_tlp = 0;
    previous_busy = busy;
  end
endfunction

// Channel fault: the partner never sees the switch's next Acks
function automatic void drop_acks(ref beat_t beat);
  for (int k = 0; k + 1 < lanes; k++) begin
    if (drop_tx_acks > 0 && beat.dllp_start[k] && beat.data[k][31:24] == 8'h00) begin
      note($sformatf("channel drops the switch's Ack %03x", beat.data[k][11:0]));
      beat.dllp_start[k] = 1'b0;
      beat.data[k] = 32'd0;
      beat.data[k+1] = 32'd0;
      drop_tx_acks--;
      dropped_acks++;
    end
  end
endfunction

// Ack latency against the AckNak latency limits of PCI Express Base Specification, Revision 5.0,
// Section 3.6.3.1, at 32 GT/s, in the Max_Payload_Size column programmed when the TLP ends. A
// symbol time is 0.25 ns at 32 GT/s and a core cycle 1.876 ns at 533 MHz.
localparam int ACK_SINGLE_COUNT = 24;
localparam int ACK_BURST_COUNT = 300;
localparam int ACK_PAYLOAD_DW = 32;
localparam int ACK_IDLE_CYCLES = 100;
localparam int ACK_LOADED_COUNT = 160;
localparam int ACK_LOADED_GAP = 7;
localparam logic [2:0] MPS_128 = 3'd0;
localparam logic [2:0] MPS_256 = 3'd1;
localparam logic [2:0] MPS_512 = 3'd2;

int loaded_payload_dw = 64;
int loaded_sent;
int loaded_idle_cycles;

typedef struct {
  int seq;
  longint end_cycle;
  int limit;
  int kind;
} ack_wait_t;

ack_wait_t ack_waiting[$];
longint ack_idle_since;
bit ack_burst;
int ack_rx_seq = -1;
int ack_expected_seq;
// Kinds: after idle, back to back, and under load at 256 and 512 bytes
int ack_measured[4];
int ack_worst[4];

function automatic pza_tlp ack_latency_write();
  bit [31:0] data[$];
  for (int k = 0; k < ACK_PAYLOAD_DW; k++) data.push_back($urandom);
  return pza_tlp::mem_write(64'h8000_0000 + 64'($urandom_range(1023)) * 64, data, 16'h0200);
endfunction

// Limit in symbol times for the trained width and Max_Payload_Size, then whole core cycles
// rounded down
function automatic int ack_limit_symbols(logic [2:0] size = cfg_link_max_payload_size);
  case (size)
    MPS_128: case (lanes / 2) 16: return 144; 8: return 163; default: return 169;
 endcase
    MPS_256: case (lanes / 2) 16: return 168; 8: return 203; default: return 214;
 endcase
    default: case (lanes / 2) 16: return 182; 8: return 182; default: return 250;
 endcase
  endcase
endfunction

function automatic int ack_limit_cycles(logic [2:0] size = cfg_link_max_payload_size);
  if (trained_lanes != lanes / 2 || trained_rate != 5) return ack_limit_trained(size);
  return (ack_limit_symbols(size) * 533) / 4000;
endfunction

// Limit in cycles for a link trained narrower or slower, from the table of the interface
function automatic int ack_limit_trained(logic [2:0] size);
  int table_cycles[5][3][5] = '{
      '{'{505, 272, 155, 142, 102}, '{886, 462, 251, 228, 153}, '{1191, 616, 328, 183, 183}},
      '{'{307, 190, 132, 125, 105}, '{497, 285, 180, 168, 131}, '{650, 362, 218, 146, 146}},
      '{'{177, 119, 90, 86, 76}, '{272, 166, 114, 108, 89}, '{349, 205, 133, 97, 97}},
      '{'{88, 59, 45, 43, 38}, '{136, 83, 57, 54, 44}, '{174, 102, 66, 48, 48}},
      '{'{44, 29, 22, 21, 19}, '{68, 41, 28, 27, 22}, '{87, 51, 33, 24, 24}}
  };
  int column = trained_lanes >= 16 ? 4 : trained_lanes >= 8 ? 3 : trained_lanes >= 4 ? 2
             : trained_lanes >= 2 ? 1 : 0;
  int row = size >= MPS_512 ? 2 : int'(size);
  return table_cycles[trained_rate-1][row][column];
endfunction

// Note every good TLP end the PHY hands over
function automatic void ack_latency_rx(beat_t beat);
  if (!beat.valid) return;
  for (int k = 0; k < lanes; k++) begin
    if (beat.tlp_start[k]) ack_rx_seq = int'(beat.data[k][11:0]);
    if (beat.end_flag[k] && !beat.bad_end[k] && ack_rx_seq >= 0) begin
      ack_wait_t item;
      if (ack_rx_seq != ack_expected_seq)
        fail($sformatf("partner sent sequence %03x, %03x expected", ack_rx_seq, ack_expected_seq));
      ack_expected_seq = (ack_rx_seq + 1) % 4096;
      item.seq = ack_rx_seq;
      item.end_cycle = cycle;
      item.limit = ack_limit_cycles();
      if (!ack_loaded_test) item.kind = int'(ack_burst);
      else item.kind = (cfg_link_max_payload_size == MPS_256) ? 2 : 3;
      ack_waiting.push_back(item);
      ack_rx_seq = -1;
    end
  end
endfunction

// Time every waiting TLP that an Ack on the transmit stream covers. The end beat is taken at
// the edge after it is driven, and the Ack beat moved at the edge before it is seen here.
function automatic void ack_latency_tx(beat_t beat);
  for (int k = 0; k + 1 < lanes; k++) begin
    if (beat.dllp_start[k] && beat.data[k][31:24] == 8'h00) begin
      int acked = int'(beat.data[k][11:0]);
      while (ack_waiting.size() > 0 && ((acked - ack_waiting[0].seq + 4096) % 4096) < 2048) begin
        ack_wait_t item = ack_waiting.pop_front();
        int latency = int'(cycle - 1 - item.end_cycle);
        int kind = item.kind;
        ack_measured[kind]++;
        if (latency > ack_worst[kind]) ack_worst[kind] = latency;
        if (latency > item.limit)
          fail($sformatf(
               "TLP %03x acknowledged %0d cycles after its end, the limit is %0d cycles (kind %0d)",
               item.seq,
               latency,
               item.limit,
               kind
               ));
      end
    end
  end
endfunction

function automatic void check_ack_latency();
  if (ack_loaded_test) begin
    check_ack_latency_loaded();
    return;
  end
  note($sformatf(
       "Ack latency x%0d: after idle %0d cycles worst over %0d TLPs, back to back %0d cycles worst over %0d TLPs, limit %0d symbol times or %0d cycles",
       lanes / 2,
       ack_worst[0],
       ack_measured[0],
       ack_worst[1],
       ack_measured[1],
       ack_limit_symbols(),
       ack_limit_cycles()
       ));
  if (ack_measured[0] != ACK_SINGLE_COUNT || ack_measured[1] != ACK_BURST_COUNT)
    fail($sformatf(
         "%0d TLPs after idle and %0d back to back were acknowledged, %0d and %0d sent",
         ack_measured[0],
         ack_measured[1],
         ACK_SINGLE_COUNT,
         ACK_BURST_COUNT
         ));
  if (ack_waiting.size() != 0) fail($sformatf("%0d TLPs never acknowledged", ack_waiting.size()));
endfunction

// Every partner TLP is acknowledged within the limit of its column, half of them with the switch
// sending 512-byte writes back to back
function automatic void check_ack_latency_loaded();
  note($sformatf(
       "Ack latency x%0d under load: %0d cycles worst over %0d TLPs at 256 bytes, limit %0d; %0d cycles worst over %0d TLPs at 512 bytes, limit %0d; egress idle %0d cycles",
       trained_lanes,
       ack_worst[2],
       ack_measured[2],
       ack_limit_cycles(
           MPS_256
       ),
       ack_worst[3],
       ack_measured[3],
       ack_limit_cycles(
           MPS_512
       ),
       loaded_idle_cycles
       ));
  if (ack_measured[2] + ack_measured[3] != ACK_LOADED_COUNT || ack_measured[2] == 0
      || ack_measured[3] == 0)
    fail($sformatf(
         "%0d and %0d TLPs acknowledged at 256 and 512 bytes, %0d sent",
         ack_measured[2],
         ack_measured[3],
         ACK_LOADED_COUNT
         ));
  if (loaded_idle_cycles != 0)
    fail($sformatf("the switch's transmit queue ran dry for %0d cycles", loaded_idle_cycles));
  if (ack_waiting.size() != 0) fail($sformatf("%0d TLPs never acknowledged", ack_waiting.size()));
endfunction

// Note the partner's InitFC2 and its first TLP as they are handed to the switch
function automatic void watch_first_tlp(beat_t beat);
  // Count every withdrawal of DL_Active while the link stays up
  if (link_dl_state == DL_ACTIVE) first_active_seen = 1;
  else if (first_active_seen && phy_link_up) first_active_losses++;
  if (!beat.valid || first_tlp_seen) return;
  for (int k = 0; k < lanes; k++) begin
    if (beat.dllp_start[k] && beat.data[k][31:30] == 2'b11) partner_init2_cycle = cycle;
    if (beat.tlp_start[k] && !first_tlp_seen) begin
      first_tlp_seen = 1;
      first_tlp_cycle = cycle;
      first_tlp_dl_state = link_dl_state;
      note($sformatf(
           "partner's first TLP reaches the switch %0d cycles after its last InitFC2, switch in %s",
           cycle - partner_init2_cycle,
           link_dl_state.name()
           ));
    end
  end
endfunction

// The first TLP must arrive in FC_INIT2, be delivered once and be acknowledged in time. With a
// bad LCRC it must draw one Nak and one replay, and DL_Active must stay.
function automatic void check_first_tlp();
  if (first_tlp_bad)
    note($sformatf(
         "first TLP with a bad LCRC: %0d delivered, %0d partner Naks, %0d replays",
         delivered,
         partner.naks_received,
         partner.replays
         ));
  else
    note($sformatf(
         "first TLP: Ack after %0d cycles, limit %0d cycles, %0d delivered, %0d partner replays",
         ack_worst[0],
         ack_limit_cycles(),
         delivered,
         partner.replays
         ));
  if (!first_tlp_seen || partner_init2_cycle < 0) fail("no InitFC2 and TLP from the partner seen");
  else if (first_tlp_dl_state != DL_INIT)
    fail($sformatf(
         "switch was in %s, not FC_INIT2, when the first TLP arrived", first_tlp_dl_state.name()));
  if (first_tlp_seen && first_tlp_cycle - partner_init2_cycle > 2)
    fail("the first TLP did not follow the partner's InitFC2 directly");
  if (first_active_losses != 0)
    fail($sformatf("DL_Active was withdrawn %0d times with the link up", first_active_losses));
  if (delivered != 1 || partner.sent_log.size() != 1)
    fail($sformatf(
         "%0d TLPs delivered of %0d sent, one expected", delivered, partner.sent_log.size()));
  if (first_tlp_bad) begin
    if (partner.naks_received != 1 || partner.replays != 1 || bad_tlps != 1)
      fail($sformatf(
           "bad LCRC drew %0d Naks, %0d replays and %0d bad TLP reports, one each expected",
           partner.naks_received,
           partner.replays,
           bad_tlps
           ));
  end else begin
    if (ack_measured[0] != 1 || ack_waiting.size() != 0)
      fail($sformatf(
           "%0d TLPs acknowledged and %0d waiting, one sent", ack_measured[0], ack_waiting.size()));
    if (partner.replays != 0 || partner.naks_received != 0)
      fail(
          $sformatf(
          "partner replayed %0d times and received %0d Naks", partner.replays, partner.naks_received
          ));
  end
endfunction

// REPLAY_NUM seen from the partner. The oldest TLP that the partner has not acknowledged marks
// a replay each time it is sent again. A replay that starts with REPLAY_NUM at 3 must be
// preceded by exactly one retrain pulse, which comes with the rollover error, and a purge by
// Ack or Nak clears REPLAY_NUM before the replay it starts.
localparam int REPLAY_NUM_TLPS = 4;
localparam int REPLAY_NUM_ACK_AT = 10;
localparam int REPLAY_NUM_NAK_AT = 13;
localparam int REPLAY_NUM_LAST = 17;
localparam int REPLAY_NUM_PULSES = 3;
localparam int REPLAY_NUM_SETTLE = 60;

bit replay_num_sent[int];
int replay_num_oldest;
int replay_num_replays;
int replay_num_expected;
int replay_num_pulses_since;
int replay_num_pulses;
int replay_num_step;
longint replay_num_replay_cycle;

function automatic void replay_num_purged();
  replay_num_oldest   = (replay_num_oldest + 1) % 4096;
  replay_num_expected = 0;
endfunction

// Count retrain pulses every cycle, and replays on the moved transmit beat
function automatic void watch_replay_num(bit moved, beat_t beat);
  if (link_phy_retrain_req !== link_error.replay_rollover)
    fail($sformatf(
         "retrain request %b without the same REPLAY_NUM Rollover event %b",
         link_phy_retrain_req,
         link_error.replay_rollover
         ));
  if (link_phy_retrain_req === 1'b1) begin
    replay_num_pulses_since++;
    replay_num_pulses++;
    note($sformatf("retrain request after %0d replays", replay_num_replays));
  end
  if (!moved) return;
  for (int k = 0; k < lanes; k++) begin
    int seq;
    bit expect_pulse;
    if (!beat.tlp_start[k]) continue;
    seq = int'(beat.data[k][11:0]);
    if (!replay_num_sent.exists(seq)) begin
      replay_num_sent[seq] = 1;
      continue;
    end
    if (seq != replay_num_oldest) continue;
    replay_num_replays++;
    replay_num_replay_cycle = cycle;
    expect_pulse = (replay_num_expected == 3);
    if (replay_num_pulses_since != int'(expect_pulse))
      fail($sformatf(
           "replay %0d started with REPLAY_NUM %0d after %0d retrain pulses, %0d expected",
           replay_num_replays,
           replay_num_expected,
           replay_num_pulses_since,
           int'(expect_pulse)
           ));
    note($sformatf(
         "replay %0d from %03x, REPLAY_NUM %0d at its start",
         replay_num_replays,
         seq,
         replay_num_expected
         ));
    replay_num_expected = (replay_num_expected + 1) % 4;
    replay_num_pulses_since = 0;
  end
endfunction

function automatic void check_replay_num();
  note($sformatf(
       "%0d replays, %0d retrain requests, %0d rollover events, %0d replay timeouts",
       replay_num_replays,
       replay_num_pulses,
       replay_rollovers,
       replay_timeouts
       ));
  if (replay_num_replays < REPLAY_NUM_LAST || replay_num_step != 2)
    fail("the replay sequence did not finish");
  if (replay_num_pulses != REPLAY_NUM_PULSES || replay_rollovers != REPLAY_NUM_PULSES)
    fail($sformatf(
         "%0d retrain requests and %0d rollover events, %0d expected",
         replay_num_pulses,
         replay_rollovers,
         REPLAY_NUM_PULSES
         ));
  if (replay_num_pulses_since != 0) fail("a retrain request came after the last replay");
endfunction

// Error counts and framing tests
localparam logic [31:0] DLLP_NOP_BODY = 32'h3100_0000;

function automatic pza_tlp short_write();
  bit [31:0] data[$];
  data.push_back($urandom);
  return pza_tlp::mem_write(64'h8000_0000 + 64'($urandom_range(1023)) * 4, data, 16'h0200);
endfunction

// Each error bit of the link layer stands for a non-zero count of its kind
function automatic void check_error_counts();
  if (link_error.bad_tlp !== (link_error_count.bad_tlp != 0)
      || link_error.bad_dllp !== (link_error_count.bad_dllp != 0)
      || link_error.receiver_error !== (link_error_count.receiver_error != 0))
    fail("an error bit disagrees with its count");
endfunction

// Put NOP bodies without their CRC DWs ahead of a TLP on the partner's wire. Case 0 starts the
// TLP in the second DW of a NOP, case 1 starts a DLLP there, and case 2 does both in one beat.
// Case 3 starts a whole NOP inside the TLP and sends the rest of the TLP after it.
function automatic void start_inside_dllp(int which);
  wire_dw_t nop = '{
      data: DLLP_NOP_BODY,
      tlp_start: 0,
      dllp_start: 1,
      end_flag: 0,
      bad_end: 0,
      owner: -1
  };
  int at = -1;

  // Find the TLP start on the wire
  partner.send(short_write());
  partner.schedule();
  foreach (partner.wire_queue[i]) begin
    if (partner.wire_queue[i].tlp_start) begin
      at = i;
      break;
    end
  end
  if (at < 0) begin
    fail("the partner did not put its TLP on the wire");
    return;
  end

  // Put a whole NOP inside the TLP. The NOP ends the TLP bad, and the end of the rest of the
  // TLP is then an end outside a TLP.
  if (which == 3) begin
    partner.push_dllp(DLLP_NOP_BODY);
    partner.wire_queue.insert(at + 3, partner.wire_queue.pop_back());
    partner.wire_queue.insert(at + 3, partner.wire_queue.pop_back());
    expected_receiver_errors += 2;
    note("partner starts a NOP DLLP inside a TLP and sends the rest of the TLP after it");
    return;
  end

  // Insert the broken DLLPs ahead of it
  if (which != 1) begin
    partner.wire_queue.insert(at, nop);
    expected_receiver_errors++;
    expected_bad_dllps++;
  end
  if (which != 0) begin
    partner.push_dllp(DLLP_NOP_BODY);
    partner.wire_queue.insert(at, partner.wire_queue.pop_back());
    partner.wire_queue.insert(at, partner.wire_queue.pop_back());
    partner.wire_queue.insert(at, nop);
    expected_receiver_errors++;
    expected_bad_dllps++;
  end
  case (which)
    0: note("partner starts a TLP in the second DW of a NOP DLLP");
    1: note("partner starts a DLLP in the second DW of a NOP DLLP");
    default: note("partner starts a DLLP and a TLP in the second DWs of two NOPs in one beat");
  endcase
endfunction

// Cut cases: the TLP cut, the DW of the beat where the cutting start falls, and whether that
// beat follows the one with the TLP start
function automatic bit cut_by_dllp(int which);
  return which == 0 || which == 1 || which == 4;
endfunction

function automatic int cut_payload_dw(int which);
  return which == 0 ? 16 : 40;
endfunction

function automatic int cut_position(int which);
  case (which)
    1, 2: return 0;
    4, 5: return CUT_LATE_DW;
    default: return CUT_MIDDLE_DW;
  endcase
endfunction

function automatic bit cut_next_beat(int which);
  return which == 1 || which == 2 || which == 4 || which == 5;
endfunction

function automatic pza_tlp cut_write(int payload_dw);
  bit [31:0] data[$];
  for (int i = 0; i < payload_dw; i++) data.push_back($urandom);
  return pza_tlp::mem_write(64'h8000_0000 + 64'($urandom_range(255)) * 256, data, 16'h0200);
endfunction

// Length of the frame that starts at a wire queue index
function automatic int frame_length(int at);
  for (int i = at; i < partner.wire_queue.size(); i++) begin
    if (partner.wire_queue[i].end_flag) return i - at + 1;
  end
  return -1;
endfunction

// Send a write and cut it on the wire with a NOP DLLP or the next write (2 DWs), dropping the
// rest of the write. The partner keeps both in its replay buffer and sends them again whole.
function automatic void cut_tlp(int which);
  int at = -1;
  int length;
  int keep;
  int next_at = -1;
  int next_length;
  wire_dw_t moved[$];

  // Find the TLP start on the wire
  partner.send(cut_write(cut_payload_dw(which)));
  partner.schedule();
  foreach (partner.wire_queue[i]) begin
    if (partner.wire_queue[i].tlp_start) begin
      at = i;
      break;
    end
  end
  if (at < 0) begin
    fail("the partner did not put its TLP on the wire");
    return;
  end
  length = frame_length(at);
  cut_seq = partner.wire_queue[at].data[11:0];

  // Keep the DWs ahead of the chosen beat position, at least the sequence DW and one more.
  // The partner was idle, so wire queue index i goes to DW i mod lanes of a beat.
  keep = ((cut_position(which) - at) % lanes + lanes) % lanes;
  while (keep < 2 || (cut_next_beat(which) && at % lanes + keep < lanes)) keep += lanes;
  if (keep >= length - 1) begin
    fail($sformatf("cut after %0d DWs does not fit a frame of %0d", keep, length));
    return;
  end
  for (int i = 0; i < length - keep; i++) partner.wire_queue.delete(at + keep);

  // Put the cutting start in place of the dropped DWs
  if (cut_by_dllp(which)) begin
    partner.push_dllp(DLLP_NOP_BODY);
    partner.wire_queue.insert(at + keep, partner.wire_queue.pop_back());
    partner.wire_queue.insert(at + keep, partner.wire_queue.pop_back());
  end else begin
    partner.send(cut_write(2));
    partner.schedule();
    for (int i = at + keep; i < partner.wire_queue.size(); i++) begin
      if (partner.wire_queue[i].tlp_start) begin
        next_at = i;
        break;
      end
    end
    if (next_at < 0) begin
      fail("the partner did not put the next TLP on the wire");
      return;
    end
    next_length = frame_length(next_at);
    for (int i = 0; i < next_length; i++) begin
      moved.push_back(partner.wire_queue[next_at]);
      partner.wire_queue.delete(next_at);
    end
    for (int i = next_length - 1; i >= 0; i--) partner.wire_queue.insert(at + keep, moved[i]);
  end
  expected_receiver_errors++;
  if (!cut_by_dllp(which)) expected_bad_tlps++;
  note($sformatf(
       "partner cuts TLP %03x of %0d DWs after %0d DWs with a %0s start at DW %0d of beat %0d",
       cut_seq,
       length,
       keep,
       cut_by_dllp(
           which
       ) ? "DLLP" : "TLP",
       (at + keep) % lanes,
       (at + keep) / lanes - at / lanes
       ));
endfunction

// One Receiver Error, a bad end for the cut TLP on both ingress streams, one Nak, and a
// Bad TLP only for the next write that arrived ahead of its turn
function automatic void check_cut(int which);
  int expected_bad = cut_by_dllp(which) ? 0 : 1;
  note($sformatf(
       "cut case %0d: %0d receiver errors, %0d bad TLPs, %0d and %0d bad ends, %0d Naks, %0d replays",
       which,
       receiver_errors - cut_receiver_errors,
       bad_tlps - cut_bad_tlps,
       bad_ends - cut_bad_ends,
       aligned_bad_ends - cut_aligned_bad_ends,
       partner.naks_received - cut_naks,
       partner.replays - cut_replays
       ));
  if (receiver_errors - cut_receiver_errors != 1)
    fail($sformatf(
         "cut case %0d: %0d receiver errors, 1 expected",
         which,
         receiver_errors - cut_receiver_errors
         ));
  if (bad_tlps - cut_bad_tlps != expected_bad)
    fail($sformatf(
         "cut case %0d: %0d bad TLPs, %0d expected", which, bad_tlps - cut_bad_tlps, expected_bad));
  if (bad_ends - cut_bad_ends != 1)
    fail($sformatf(
         "cut case %0d: %0d bad ends at the link output, 1 expected", which, bad_ends - cut_bad_ends
         ));
  if (aligned_bad_ends - cut_aligned_bad_ends != 1)
    fail($sformatf(
         "cut case %0d: %0d bad ends toward the ingress, 1 expected",
         which,
         aligned_bad_ends - cut_aligned_bad_ends
         ));
  if (partner.naks_received - cut_naks != 1)
    fail($sformatf("cut case %0d: %0d Naks, 1 expected", which, partner.naks_received - cut_naks));
  if (partner.replays == cut_replays)
    fail($sformatf("cut case %0d: the partner never sent the cut TLP again", which));
endfunction

// TLP mix for closed beats: a quarter reads, some vector templates, and writes that mostly fit
// half a beat
function automatic pza_tlp close_mix_tlp();
  bit [31:0] data[$];
  int pick = $urandom_range(99);
  int payload_dw;
  bit [63:0] address = ($urandom_range(
      1
  ) ? 64'h1_0000_0000 : 64'h8000_0000) + 64'($urandom_range(
      1023
  )) * 4;
  if (pick < 25) return pza_tlp::mem_read(address, 1 + $urandom_range(15), 16'h0200, 10'($urandom));
  if (pick < 35 && templates.size() > 0)
    return templates[$urandom_range(templates.size()-1)].copy();
  payload_dw = (pick < 80) ? 1 + $urandom_range(lanes / 2) : 1 + $urandom_range(2 * lanes);
  for (int i = 0; i < payload_dw; i++) data.push_back($urandom);
  return pza_tlp::mem_write(address, data, 16'h0200);
endfunction

function automatic void queue_close_mix(int count);
  for (int i = 0; i < count; i++) begin
    partner.send(random_tlp(16));
    egress_queue.push_back(close_mix_tlp());
    egress_nullify.push_back($urandom_range(99) < nullify_percent);
  end
endfunction

// Withhold the partner's Acks until the switch's replay timer has run out once
function automatic void close_replay_timer();
  if (!close_hold_done && !partner.hold_acks && cycle - phase_cycle == CLOSE_HOLD_AT) begin
    note("partner withholds its Acks until the switch's replay timer runs out");
    partner.hold_acks = 1;
    close_timeouts_before = replay_timeouts;
  end
  if (partner.hold_acks && replay_timeouts > close_timeouts_before) begin
    note($sformatf(
         "replay timer ran out after %0d cycles, partner sends Acks again",
         cycle - phase_cycle - CLOSE_HOLD_AT
         ));
    partner.hold_acks = 0;
    close_hold_done   = 1;
  end
endfunction

// Judge the closed beats: the forms were made, replayed and nullified, and the wire model saw
// every TLP once in order
function automatic void check_pack_close();
  note($sformatf(
       "packing offered in %0d of %0d DL_Active cycles, beats with a close marker %0d (%0d bad), starts at DW 1 or 2 ending there %0d",
       egress_pack_cycles,
       egress_active_cycles,
       egress_close_beats,
       egress_close_bad_beats,
       egress_late_short_beats
       ));
  note($sformatf(
       "wire: %0d TLPs sent first, %0d nullified, %0d replayed (%0d of closed TLPs), %0d beats with two ends",
       wire_first_sent,
       wire_nullified,
       wire_replayed,
       wire_closed_replayed,
       wire_two_end_beats
       ));
  note($sformatf(
       "link_egress_pack low in %0d cycles while a beat with a packed start waited to be taken",
       egress_pack_lost_held
       ));
  if (egress_close_beats < CLOSE_MIN_CLOSES)
    fail(
        $sformatf(
        "%0d beats with a close marker, at least %0d expected", egress_close_beats, CLOSE_MIN_CLOSES
        ));
  if (egress_late_short_beats < CLOSE_MIN_LATE_SHORT)
    fail($sformatf(
         "%0d TLPs started at DW 1 or 2 and ended there, at least %0d expected",
         egress_late_short_beats,
         CLOSE_MIN_LATE_SHORT
         ));
  if (egress_close_bad_beats == 0) fail("no closed TLP ended bad");
  if (wire_two_end_beats == 0) fail("no transmit beat carried two TLP ends");
  if (wire_closed_replayed == 0) fail("no TLP of a closed beat was replayed");
  if (!close_hold_done) fail("the switch's replay timer never ran out while Acks were held");
  if (wire_next_index != egress_handed.size() || wire_first_sent != egress_sent.size()
      || wire_nullified != egress_nullified)
    fail($sformatf(
         "wire model saw %0d of %0d TLPs handed over, %0d sent first of %0d, %0d nullified of %0d",
         wire_next_index,
         egress_handed.size(),
         wire_first_sent,
         egress_sent.size(),
         wire_nullified,
         egress_nullified
         ));
  if (partner.received.size() != egress_sent.size())
    fail($sformatf(
         "partner took %0d TLPs, %0d were sent", partner.received.size(), egress_sent.size()));
endfunction
