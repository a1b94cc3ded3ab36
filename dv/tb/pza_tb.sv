// Switch testbench top

`timescale 1ps / 1ps

module pza_tb;
  import pza_pkg::*;
  import pza_dv_pkg::*;

  localparam int unsigned CLK_HALF_PS = 938;
  localparam int unsigned PCLK_HALF_PS = 5000;

  // Clocks and resets
  logic clk = 1'b0;
  logic pclk = 1'b0;
  logic rst_n = 1'b0;
  logic presetn = 1'b0;
  lane_mode_e strap_lane_mode;

  always #(CLK_HALF_PS) clk = ~clk;
  always #(PCLK_HALF_PS) pclk = ~pclk;

  // Quad streams of the switch
  logic [NUM_QUADS-1:0] phy_rx_valid;
  logic [NUM_QUADS-1:0][QUAD_BITS-1:0] phy_rx_data;
  logic [NUM_QUADS-1:0][QUAD_DW-1:0] phy_rx_tlp_start;
  logic [NUM_QUADS-1:0][QUAD_DW-1:0] phy_rx_dllp_start;
  logic [NUM_QUADS-1:0][QUAD_DW-1:0] phy_rx_end;
  logic [NUM_QUADS-1:0][QUAD_DW-1:0] phy_rx_bad_end;
  logic [NUM_QUADS-1:0] phy_tx_valid;
  logic [NUM_QUADS-1:0][QUAD_BITS-1:0] phy_tx_data;
  logic [NUM_QUADS-1:0][QUAD_DW-1:0] phy_tx_tlp_start;
  logic [NUM_QUADS-1:0][QUAD_DW-1:0] phy_tx_dllp_start;
  logic [NUM_QUADS-1:0][QUAD_DW-1:0] phy_tx_end;
  logic [NUM_QUADS-1:0][QUAD_DW-1:0] phy_tx_bad_end;
  logic [NUM_QUADS-1:0] phy_tx_ready;
  logic [NUM_QUADS-1:0] phy_link_up;
  link_width_t [NUM_QUADS-1:0] phy_link_width;
  link_rate_t [NUM_QUADS-1:0] phy_link_rate;
  logic [NUM_QUADS-1:0] phy_hot_reset;
  logic [NUM_QUADS-1:0] phy_retrain_req;
  logic [NUM_QUADS-1:0] phy_link_disable_req;
  logic [NUM_QUADS-1:0] phy_hot_reset_req;

  // Hot-plug sideband and management
  logic [NUM_DOWN_PORTS-1:0] hp_presence;
  logic [NUM_DOWN_PORTS-1:0] hp_attention_button;
  logic [NUM_DOWN_PORTS-1:0] hp_power_fault;
  logic [NUM_DOWN_PORTS-1:0] hp_power_enable;
  logic [NUM_DOWN_PORTS-1:0][1:0] hp_attention_led;
  logic [NUM_DOWN_PORTS-1:0][1:0] hp_power_led;
  logic mgmt_irq;

  pza_apb_if apb_bus (.pclk(pclk));

  pza_top dut (
      .clk(clk),
      .rst_n(rst_n),
      .strap_lane_mode(strap_lane_mode),
      .phy_rx_valid(phy_rx_valid),
      .phy_rx_data(phy_rx_data),
      .phy_rx_tlp_start(phy_rx_tlp_start),
      .phy_rx_dllp_start(phy_rx_dllp_start),
      .phy_rx_end(phy_rx_end),
      .phy_rx_bad_end(phy_rx_bad_end),
      .phy_tx_valid(phy_tx_valid),
      .phy_tx_data(phy_tx_data),
      .phy_tx_tlp_start(phy_tx_tlp_start),
      .phy_tx_dllp_start(phy_tx_dllp_start),
      .phy_tx_end(phy_tx_end),
      .phy_tx_bad_end(phy_tx_bad_end),
      .phy_tx_ready(phy_tx_ready),
      .phy_link_up(phy_link_up),
      .phy_link_width(phy_link_width),
      .phy_link_rate(phy_link_rate),
      .phy_hot_reset(phy_hot_reset),
      .phy_retrain_req(phy_retrain_req),
      .phy_link_disable_req(phy_link_disable_req),
      .phy_hot_reset_req(phy_hot_reset_req),
      .hp_presence(hp_presence),
      .hp_attention_button(hp_attention_button),
      .hp_power_fault(hp_power_fault),
      .hp_power_enable(hp_power_enable),
      .hp_attention_led(hp_attention_led),
      .hp_power_led(hp_power_led),
      .pclk(pclk),
      .presetn(presetn),
      .apb_psel(apb_bus.psel),
      .apb_penable(apb_bus.penable),
      .apb_pwrite(apb_bus.pwrite),
      .apb_paddr(apb_bus.paddr),
      .apb_pwdata(apb_bus.pwdata),
      .apb_pstrb(apb_bus.pstrb),
      .apb_prdata(apb_bus.prdata),
      .apb_pready(apb_bus.pready),
      .apb_pslverr(apb_bus.pslverr),
      .mgmt_irq(mgmt_irq)
  );

  // Trained width and rate of each port, and its share of beat slots
  int port_lanes [9] = '{16, 16, 16, 16, 16, 16, 16, 16, 16};
  int port_rate  [9] = '{5, 5, 5, 5, 5, 5, 5, 5, 5};
  int rate_credit[9];
  bit rate_slot  [9];

  // Lane rate in units of 0.5 GT/s
  function automatic int rate_weight(int rate);
    case (rate)
      1: return 5;
      2: return 10;
      3: return 16;
      4: return 32;
      default: return 64;
    endcase
  endfunction

  // Port-level streams of the PHY models
  logic [8:0] port_rx_valid;
  logic [31:0] port_rx_dw[9][32];
  logic [31:0] port_rx_tlp_start[9];
  logic [31:0] port_rx_dllp_start[9];
  logic [31:0] port_rx_end[9];
  logic [31:0] port_rx_bad_end[9];
  logic [8:0] port_tx_ready;
  bit next_tx_ready[9];
  logic [8:0] port_link_up;
  logic [8:0] port_hot_reset;
  logic [8:0] port_tx_valid;
  logic [31:0] port_tx_dw[9][32];
  logic [31:0] port_tx_tlp_start[9];
  logic [31:0] port_tx_dllp_start[9];
  logic [31:0] port_tx_end[9];
  logic [31:0] port_tx_bad_end[9];

  // Map quads to ports by the strap
  function automatic void quad_place(int mode, int quad, output int port, output int offset);
    if (quad < 4) begin
      port   = 0;
      offset = 8 * quad;
    end else if (mode == 0) begin
      port   = (quad < 12) ? 1 + (quad - 4) / 4 : -1;
      offset = 8 * ((quad - 4) % 4);
    end else if (mode == 1) begin
      port   = 1 + (quad - 4) / 2;
      offset = 8 * ((quad - 4) % 2);
    end else begin
      port   = 1 + (quad - 4);
      offset = 0;
    end
  endfunction

  function automatic int first_quad(int mode, int port);
    if (port == 0) return 0;
    if (mode == 0) return 4 + 4 * (port - 1);
    if (mode == 1) return 4 + 2 * (port - 1);
    return 4 + port - 1;
  endfunction

  int mode_index;
  always_comb mode_index = (int'(strap_lane_mode) > 2) ? 2 : int'(strap_lane_mode);

  always_comb begin
    for (int q = 0; q < NUM_QUADS; q++) begin
      int port, offset;
      quad_place(mode_index, q, port, offset);
      phy_rx_valid[q] = port_rx_valid[port];
      phy_tx_ready[q] = port_tx_ready[port];
      phy_link_up[q] = port_link_up[port];
      phy_link_width[q] = port < 0 ? link_width_t'(16) : link_width_t'(port_lanes[port]);
      phy_link_rate[q] = port < 0 ? link_rate_t'(5) : link_rate_t'(port_rate[port]);
      phy_hot_reset[q] = port_hot_reset[port];
      for (int k = 0; k < QUAD_DW; k++) begin
        phy_rx_data[q][32*k+:32] = port_rx_dw[port][offset+k];
        phy_rx_tlp_start[q][k] = port_rx_tlp_start[port][offset+k];
        phy_rx_dllp_start[q][k] = port_rx_dllp_start[port][offset+k];
        phy_rx_end[q][k] = port_rx_end[port][offset+k];
        phy_rx_bad_end[q][k] = port_rx_bad_end[port][offset+k];
      end
    end
  end

  always_comb begin
    for (int p = 0; p < 9; p++) begin
      port_tx_valid[p] = 1'b0;
      port_tx_tlp_start[p] = '0;
      port_tx_dllp_start[p] = '0;
      port_tx_end[p] = '0;
      port_tx_bad_end[p] = '0;
      for (int k = 0; k < 32; k++) port_tx_dw[p][k] = '0;
    end
    for (int q = 0; q < NUM_QUADS; q++) begin
      int port, offset;
      quad_place(mode_index, q, port, offset);
      if (q == first_quad(mode_index, port)) port_tx_valid[port] = phy_tx_valid[q];
      for (int k = 0; k < QUAD_DW; k++) begin
        port_tx_dw[port][offset+k] = phy_tx_data[q][32*k+:32];
        port_tx_tlp_start[port][offset+k] = phy_tx_tlp_start[q][k];
        port_tx_dllp_start[port][offset+k] = phy_tx_dllp_start[q][k];
        port_tx_end[port][offset+k] = phy_tx_end[q][k];
        port_tx_bad_end[port][offset+k] = phy_tx_bad_end[q][k];
      end
    end
  end

  // Environment and test selection
  pza_env env;
  pza_apb apb;
  string test_name;
  bit use_model_switch;
  longint cycle;
  longint max_cycles = 400000;
  int tx_stall_percent;
  bit finished;
  longint link_down_since[9];
  bit dropped_by_phy[9];
  int drop_requested_cycles[9];
  bit started;

  initial begin
    int mode = 0;
    string dut_kind = "rtl";
    if (!$value$plusargs("test=%s", test_name)) test_name = "tb_main_x16";
    void'($value$plusargs("lane_mode=%d", mode));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("tx_stall=%d", tx_stall_percent));
    void'($value$plusargs("dut=%s", dut_kind));
    use_model_switch = dut_kind == "model";
    strap_lane_mode = lane_mode_e'(mode);
    env = new(mode, "dv/tests/cases", use_model_switch);
    apb = new(apb_bus);
    env.switch_unused = test_name == "tb_dv_selftest";
    apb_bus.psel = 0;
    apb_bus.penable = 0;
    apb_bus.pwrite = 0;
    apb_bus.paddr = 0;
    apb_bus.pwdata = 0;
    apb_bus.pstrb = 0;
    for (int p = 1; p < 9; p++) env.hp_presence[p-1] = env.model.active(p);
    hp_presence = env.hp_presence;
    hp_attention_button = '0;
    hp_power_fault = '0;
    if (use_model_switch)
      $display("[0] %s: lane mode %0d, behavioral model switch", test_name, mode);
    else $display("[0] %s: lane mode %0d, RTL switch", test_name, mode);
  end

  // Reset the APB side when the test asks
  always @(negedge pclk) if (env != null && rst_n === 1'b1) presetn <= !env.apb_reset_request;

  // Hold reset, then release core and APB resets
  initial begin
    port_rx_valid  = '0;
    port_tx_ready  = '0;
    port_link_up   = '0;
    port_hot_reset = '0;
    for (int p = 0; p < 9; p++) begin
      port_rx_tlp_start[p] = '0;
      port_rx_dllp_start[p] = '0;
      port_rx_end[p] = '0;
      port_rx_bad_end[p] = '0;
      for (int k = 0; k < 32; k++) port_rx_dw[p][k] = '0;
    end
    repeat (20) @(posedge clk);
    presetn = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;
  end

  // Run the selected test once reset is released
  initial begin
    int result;
    wait (rst_n === 1'b1);
    repeat (8) @(negedge clk);
    $display("[%0d] %s: checking the testbench packing against the cocotbext-pcie vectors", cycle,
             test_name);
    void'(env.vectors.check_all());
    case (test_name)
      "tb_dv_selftest": begin
        tb_dv_selftest test;
        test = new(env, apb);
        test.run();
      end
      "tb_main_x16": begin
        tb_main_x16 test;
        test = new(env, apb);
        test.run();
      end
      "tb_main_x8", "tb_main_x4": begin
        tb_main_x16 test;
        test = new(env, apb, test_name);
        test.run();
      end
      "tb_link_faults": begin
        tb_link_faults test;
        test = new(env, apb);
        test.run();
      end
      "tb_ordering": begin
        tb_ordering test;
        test = new(env, apb);
        test.run();
      end
      "tb_broadcast": begin
        tb_broadcast test;
        test = new(env, apb);
        test.run();
      end
      "tb_containment": begin
        tb_containment test;
        test = new(env, apb);
        test.run();
      end
      "tb_contain_cut_through": begin
        tb_contain_cut_through test;
        test = new(env, apb);
        test.run();
      end
      "tb_contain_link_up": begin
        tb_contain_link_up test;
        test = new(env, apb);
        test.run();
      end
      "tb_resets": begin
        tb_resets test;
        test = new(env, apb);
        test.run();
      end
      "tb_window_move": begin
        tb_window_move test;
        test = new(env, apb);
        test.run();
      end
      "tb_surprise_down": begin
        tb_surprise_down test;
        test = new(env, apb);
        test.run();
      end
      "tb_intx": begin
        tb_intx test;
        test = new(env, apb);
        test.run();
      end
      "tb_hotplug": begin
        tb_hotplug test;
        test = new(env, apb);
        test.run();
      end
      "tb_lost_request": begin
        tb_lost_request test;
        test = new(env, apb);
        test.run();
      end
      "tb_intx_order": begin
        tb_intx_order test;
        test = new(env, apb);
        test.run();
      end
      "tb_throughput": begin
        tb_throughput test;
        test = new(env, apb);
        test.run();
      end
      "tb_latency": begin
        tb_latency test;
        test = new(env, apb);
        test.run();
      end
      "tb_credit_rate": begin
        tb_credit_rate test;
        test = new(env, apb);
        test.run();
      end
      "tb_routing": begin
        tb_routing test;
        test = new(env, apb);
        test.run();
      end
      "tb_fabric": begin
        tb_fabric test;
        test = new(env, apb);
        test.run();
      end
      "tb_header_banks": begin
        tb_header_banks test;
        test = new(env, apb);
        test.run();
      end
      "tb_port_down_writes": begin
        tb_port_down_writes test;
        test = new(env, apb);
        test.run();
      end
      "tb_config": begin
        tb_config test;
        test = new(env, apb);
        test.run();
      end
      "tb_pme_gather": begin
        tb_pme_gather test;
        test = new(env, apb);
        test.run();
      end
      "tb_broadcast_data": begin
        tb_broadcast_data test;
        test = new(env, apb);
        test.run();
      end
      "tb_port_down_drain": begin
        tb_port_down_drain test;
        test = new(env, apb);
        test.run();
      end
      "tb_rate_128": begin
        tb_rate_128 test;
        test = new(env, apb);
        test.run();
      end
      "tb_cover_replay": begin
        tb_cover_replay test;
        test = new(env, apb);
        test.run();
      end
      "tb_replay_rollover": begin
        tb_replay_rollover test;
        test = new(env, apb);
        test.run();
      end
      "tb_cover_tracker": begin
        tb_cover_tracker test;
        test = new(env, apb);
        test.run();
      end
      "tb_cover_port_down": begin
        tb_cover_port_down test;
        test = new(env, apb);
        test.run();
      end
      "tb_cover_forwarding": begin
        tb_cover_forwarding test;
        test = new(env, apb);
        test.run();
      end
      "tb_corner_errors": begin
        tb_corner_errors test;
        test = new(env, apb);
        test.run();
      end
      "tb_corner_intx": begin
        tb_corner_intx test;
        test = new(env, apb);
        test.run();
      end
      "tb_corner_routing": begin
        tb_corner_routing test;
        test = new(env, apb);
        test.run();
      end
      "tb_corner_ordering": begin
        tb_corner_ordering test;
        test = new(env, apb);
        test.run();
      end
      "tb_corner_bus_reset": begin
        tb_corner_bus_reset test;
        test = new(env, apb);
        test.run();
      end
      "tb_broadcast_release": begin
        tb_broadcast_release test;
        test = new(env, apb);
        test.run();
      end
      "tb_d3hot_entry": begin
        tb_d3hot_entry test;
        test = new(env, apb);
        test.run();
      end
      "tb_transmit_packing": begin
        tb_transmit_packing test;
        test = new(env, apb);
        test.run();
      end
      "tb_transmit_mixed": begin
        tb_transmit_mixed test;
        test = new(env, apb);
        test.run();
      end
      "tb_transmit_local": begin
        tb_transmit_local test;
        test = new(env, apb);
        test.run();
      end
      "tb_digest_credits": begin
        tb_digest_credits test;
        test = new(env, apb);
        test.run();
      end
      "tb_digest_overflow": begin
        tb_digest_overflow test;
        test = new(env, apb);
        test.run();
      end
      "tb_intx_short_credits": begin
        tb_intx_short_credits test;
        test = new(env, apb);
        test.run();
      end
      "tb_route_claims": begin
        tb_route_claims test;
        test = new(env, apb);
        test.run();
      end
      "tb_header_rules": begin
        tb_header_rules test;
        test = new(env, apb);
        test.run();
      end
      "tb_release_early": begin
        tb_release_early test;
        test = new(env, apb);
        test.run();
      end
      "tb_lost_read_byte_count": begin
        tb_lost_read_byte_count test;
        test = new(env, apb);
        test.run();
      end
      "tb_receive_cut_x16", "tb_receive_cut_x8", "tb_receive_cut_x4": begin
        tb_receive_cut test;
        test = new(env, apb, test_name);
        test.run();
      end
      default: env.fail($sformatf("unknown test %s", test_name));
    endcase
    env.errors += apb.errors;
    result   = env.finish(test_name);
    finished = 1;
    $finish;
  end

  // Cycle loop: step the models, take transmit beats, present receive beats
  always @(negedge clk) begin
    if (rst_n === 1'b1) started <= 1'b1;
    if (started && !finished && env != null && env.core_reset_request) rst_n <= 1'b0;
    else if (started && !finished) rst_n <= 1'b1;
    if (started && env != null) begin
      cycle++;
      env.step(cycle);

      // Give a link trained narrower or slower its share of beat slots, spread evenly
      for (int p = 0; p < 9; p++) begin
        int full;
        full = env.model.port_width(p) * rate_weight(5);
        port_lanes[p] = env.trained_lanes[p];
        port_rate[p] = env.trained_rate[p];
        rate_credit[p] += env.trained_lanes[p] * rate_weight(env.trained_rate[p]);
        rate_slot[p] = rate_credit[p] >= full;
        if (rate_slot[p]) rate_credit[p] -= full;
      end

      // Draw the ready the switch sees at the next edge, with the beat it shows now
      for (int p = 0; p < 9; p++) begin
        next_tx_ready[p] = ((cycle + 5 * p + 1) % 13 != 12) && rate_slot[p] &&
            ($urandom_range(99) >= tx_stall_percent) && !env.hold_tx_ready[p];
      end

      for (int p = 0; p < 9; p++) begin
        beat_t beat;
        bit ready;
        if (!env.model.active(p)) continue;
        ready = next_tx_ready[p];
        if (port_link_up[p]) env.partners[p].switch_link_low_cycles = 0;
        else env.partners[p].switch_link_low_cycles++;
        if (use_model_switch) begin
          beat_t switch_beat;
          if (ready && env.model_switch.links[p].link_up) begin
            env.model_switch.links[p].make_beat(switch_beat);
            env.partners[p].take_beat(1, 1, switch_beat);
          end
        end else if (!env.switch_unused) begin
          beat.valid = port_tx_valid[p];
          for (int k = 0; k < 32; k++) beat.data[k] = port_tx_dw[p][k];
          beat.tlp_start = port_tx_tlp_start[p];
          beat.dllp_start = port_tx_dllp_start[p];
          beat.end_flag = port_tx_end[p];
          beat.bad_end = port_tx_bad_end[p];
          // A PHY whose link is down passes nothing on, although the switch may still send
          env.partners[p].take_beat(port_tx_valid[p] === 1'b1, ready && env.partners[p].link_up,
                                    beat);
        end
      end

      // Drop a link while the switch requests link disable or hot reset, or the test holds it down
      for (int p = 0; p < 9; p++) begin
        int quad;
        bit down_request;
        // Assign in the loop: an initializer of a static variable would run once
        quad = first_quad(mode_index, p);
        if (!env.model.active(p)) continue;
        down_request = env.hold_link_down[p] || env.hot_reset[p];
        if (phy_link_disable_req[quad] === 1'b1 && !env.link_disable_requested[p])
          env.link_disable_rise[p] = cycle;
        env.link_disable_requested[p] = phy_link_disable_req[quad] === 1'b1;
        env.hot_reset_requested[p] = phy_hot_reset_req[quad] === 1'b1;

        // Follow the switch's request once it has lasted the port's PHY delay
        if (p != 0 && !use_model_switch) begin
          if (phy_link_disable_req[quad] === 1'b1 || phy_hot_reset_req[quad] === 1'b1)
            drop_requested_cycles[p]++;
          else drop_requested_cycles[p] = 0;
          down_request |= drop_requested_cycles[p] > env.phy_down_delay[p];
        end
        if (env.partners[p].drop_link_now) begin
          down_request = 1;
          env.partners[p].drop_link_now = 0;
          $display("[%0d] PHY model: port %0d surprise down in the middle of a TLP", cycle, p);
        end
        if (down_request) begin
          if (env.partners[p].link_up) begin
            $display("[%0d] PHY model: port %0d link down", cycle, p);
            env.link_dropped(p);
            dropped_by_phy[p] = 1;
          end
          link_down_since[p] = cycle;
        end else if (dropped_by_phy[p] && cycle - link_down_since[p] > env.relink_delay && rst_n === 1'b1) begin
          $display("[%0d] PHY model: port %0d link up", cycle, p);
          env.partners[p].set_link(1);
          dropped_by_phy[p] = 0;
        end
      end

      for (int p = 0; p < 9; p++) begin
        beat_t beat;
        bit slot;
        if (!env.model.active(p)) continue;
        port_link_up[p]   <= env.partners[p].link_up;
        port_hot_reset[p] <= env.hot_reset[p] && !use_model_switch;
        if (use_model_switch) env.model_switch.links[p].set_link(env.partners[p].link_up);
        slot = (cycle + p) % 13 != 12 && rate_slot[p];
        port_tx_ready[p] <= next_tx_ready[p];
        if (slot && env.partners[p].link_up) begin
          env.partners[p].make_beat(beat);
          if (use_model_switch) env.model_switch.links[p].take_beat(1, 1, beat);
        end else begin
          beat.valid = 0;
          beat.tlp_start = 0;
          beat.dllp_start = 0;
          beat.end_flag = 0;
          beat.bad_end = 0;
          for (int k = 0; k < 32; k++) beat.data[k] = 0;
        end
        port_rx_valid[p] <= beat.valid;
        for (int k = 0; k < 32; k++) port_rx_dw[p][k] <= beat.data[k];
        port_rx_tlp_start[p] <= beat.tlp_start;
        port_rx_dllp_start[p] <= beat.dllp_start;
        port_rx_end[p] <= beat.end_flag;
        port_rx_bad_end[p] <= beat.bad_end;
      end

      // Show each partner the retrain requests of its port
      if (!use_model_switch && !env.switch_unused)
        for (int p = 0; p < 9; p++)
        if (env.model.active(p))
          env.partners[p].take_retrain(phy_retrain_req[first_quad(mode_index, p)] === 1'b1);

      // Count cycles in core reset with an output of the clk domain high
      if (rst_n === 1'b0 && (phy_tx_valid !== '0 || phy_tx_data !== '0 ||
          phy_tx_tlp_start !== '0 || phy_tx_dllp_start !== '0 || phy_tx_end !== '0 ||
          phy_tx_bad_end !== '0 || phy_retrain_req !== '0 || phy_link_disable_req !== '0 ||
          phy_hot_reset_req !== '0 || hp_power_enable !== '0 || hp_attention_led !== '0 ||
          hp_power_led !== '0 || mgmt_irq !== 1'b0))
        env.outputs_high_in_reset++;

      // Drive and sample the hot-plug sideband
      hp_presence <= env.hp_presence;
      hp_attention_button <= env.hp_attention_button;
      hp_power_fault <= env.hp_power_fault;
      env.hp_power_enable = hp_power_enable;
      env.hp_attention_led = hp_attention_led;
      env.hp_power_led = hp_power_led;
      env.mgmt_irq = mgmt_irq;

      ->env.cycle_done;

      // Fail on the watchdog
      if (cycle >= max_cycles && !finished) begin
        env.fail($sformatf("watchdog: %s still running after %0d cycles", test_name, cycle));
        void'(env.finish(test_name));
        $finish;
      end
    end
  end
endmodule
