// Link flow control and DLLP scheduling

module pza_link_fc
  import pza_pkg::*;
#(
    parameter bit UPSTREAM = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic link_up,
    input logic [5:0] lane_dw,
    input link_width_t link_width,
    input link_rate_t link_rate,
    input logic [2:0] max_payload_size,

    // DLLPs received
    input logic [NUM_CLASSES-1:0] rx_dllp_fc_valid,
    input logic [NUM_CLASSES-1:0][31:0] rx_dllp_fc,
    input logic rx_dllp_feature_valid,
    // Only Feature Ack and Scaled Flow Control are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [31:0] rx_dllp_feature,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic rx_dllp_pm_enter_l1,
    input logic rx_dllp_pm_request_ack,
    input logic rx_tlp_received,
    input logic phy_rx_valid,

    // Ack and Nak owed
    input  logic rx_acknak_request,
    input  logic rx_acknak_is_nak,
    input  seq_t rx_next_rcv_seq,
    output logic tx_acknak_sent,

    // Credits
    input fc_credit_set_t ingress_link_fc_init,
    input fc_credit_set_t ingress_link_fc_allocated,
    output fc_credit_set_t link_egress_fc_limit,
    output logic link_egress_fc_valid,
    output logic link_ingress_fc_scaled,
    input fc_credit_set_t egress_link_fc_room,

    // DLLPs toward the packer
    output logic [1:0] dllp_valid,
    output logic [1:0][31:0] dllp_body,
    input logic [1:0] dllp_sent,

    // State and power management
    input logic cfg_link_d3hot,
    input logic egress_link_pending,
    input logic tx_all_acked,
    output dl_state_e link_dl_state,
    output logic dl_active,
    output logic dl_active_next,
    output logic dl_up_next,
    output logic block_new,
    output logic link_l1_active,
    output logic pm_retrain_req,
    output logic [9:0] ack_coalesce_cycles,
    output logic [15:0] replay_timer_limit,
    output logic fc_protocol_error
);

  localparam int unsigned SOURCES = 5;
  localparam int unsigned SOURCE_ACKNAK = 0;
  localparam int unsigned SOURCE_CONTROL = 1;
  localparam int unsigned SOURCE_UPDATE = 2;
  localparam logic [22:0] LOCAL_FEATURES = 23'h000001;  // Scaled Flow Control
  localparam int unsigned CONTROL_PERIOD = 8;
  localparam int unsigned PM_PERIOD = 64;
  localparam int unsigned FC_COALESCE = 16;
  localparam int unsigned DRAIN_IDLE = 32;
  localparam int unsigned RX_QUIET_BASE = 16;
  localparam int unsigned PM_COUNT_W = 13;

  // Link states inside DL_Init
  typedef enum logic [2:0] {
    LINK_INACTIVE = 3'd0,
    LINK_FEATURE = 3'd1,
    LINK_INIT1 = 3'd2,
    LINK_INIT2 = 3'd3,
    LINK_ACTIVE = 3'd4
  } link_state_e;

  typedef enum logic [2:0] {
    PM_NONE = 3'd0,
    PM_DRAIN_ENTER = 3'd1,
    PM_SEND_ENTER = 3'd2,
    PM_DRAIN_ACK = 3'd3,
    PM_SEND_ACK = 3'd4,
    PM_L1 = 3'd5
  } pm_state_e;

  link_state_e state_q;
  link_state_e state_d;
  pm_state_e pm_state_q;
  pm_state_e pm_state_d;
  logic remote_feature_seen_q;
  logic remote_feature_seen_d;
  logic scaled_q;
  logic [NUM_CLASSES-1:0] init_seen_q;
  logic [1:0] control_class_q;
  logic [1:0] control_class_d;
  logic [6:0] control_timer_q;
  logic [6:0] control_timer_d;
  logic enter_active;

  // AckNak latency limits in symbol times, by Max_Payload_Size (128, 256 and 512 bytes) and
  // trained width (x1, x2, x4, x8, x16), from the tables of PCI Express Base Specification,
  // Revision 5.0, Section 3.6.3.1. The 8.0 GT/s table also holds at 16.0 and 32.0 GT/s. Values
  // of Max_Payload_Size above 512 bytes act as 512 bytes in this switch.
  localparam int unsigned RATES = 5;
  localparam int unsigned PAYLOAD_SIZES = 3;
  localparam int unsigned WIDTHS = 5;

  typedef int unsigned symbol_table_t[PAYLOAD_SIZES][WIDTHS];
  typedef logic [RATES-1:0][PAYLOAD_SIZES-1:0][WIDTHS-1:0][9:0] cycle_table_t;

  localparam symbol_table_t ACK_SYMBOLS_2G5 = '{
      '{237, 128, 73, 67, 48},
      '{416, 217, 118, 107, 72},
      '{559, 289, 154, 86, 86}
  };
  localparam symbol_table_t ACK_SYMBOLS_5G0 = '{
      '{288, 179, 124, 118, 99},
      '{467, 268, 169, 158, 123},
      '{610, 340, 205, 137, 137}
  };
  localparam symbol_table_t ACK_SYMBOLS_8G0 = '{
      '{333, 224, 169, 163, 144},
      '{512, 313, 214, 203, 168},
      '{655, 385, 250, 182, 182}
  };

  // Convert to whole core cycles of 1,876 ps, rounded down
  // A limit past 1,023 cycles is held there, because the coalescing timer is 10 bits wide and
  // an earlier Ack is always allowed.
  function automatic cycle_table_t ack_limit_table();
    cycle_table_t table_out;
    int unsigned  symbols;
    int unsigned  cycles;
    for (int rate = 0; rate < RATES; rate++) begin
      for (int size = 0; size < PAYLOAD_SIZES; size++) begin
        for (int width = 0; width < WIDTHS; width++) begin
          case (rate)
            0: symbols = ACK_SYMBOLS_2G5[size][width];
            1: symbols = ACK_SYMBOLS_5G0[size][width];
            default: symbols = ACK_SYMBOLS_8G0[size][width];
          endcase
          cycles = (symbols * (4000 >> rate)) / 1876;
          table_out[rate][size][width] = (cycles > 1023) ? 10'd1023 : 10'(cycles);
        end
      end
    end
    return table_out;
  endfunction

  // Cycles to send a TLP of Max_Payload_Size with its 28 bytes of overhead, rounded up, and one
  // more for a rate-matching slot. An Ack that falls due just after such a TLP has started
  // waits for its end, so the coalescing time leaves room for it.
  function automatic cycle_table_t tlp_time_table();
    cycle_table_t table_out;
    int unsigned  picoseconds;
    int unsigned  cycles;
    for (int rate = 0; rate < RATES; rate++) begin
      for (int size = 0; size < PAYLOAD_SIZES; size++) begin
        for (int width = 0; width < WIDTHS; width++) begin
          picoseconds = ((128 << size) + 28) * (4000 >> rate) / (1 << width);
          cycles = (picoseconds + 1875) / 1876 + 1;
          table_out[rate][size][width] = (cycles > 1023) ? 10'd1023 : 10'(cycles);
        end
      end
    end
    return table_out;
  endfunction

  localparam cycle_table_t ACK_LIMIT_CYCLES = ack_limit_table();
  localparam cycle_table_t TLP_TIME_CYCLES = tlp_time_table();

  // Read one entry, with no index past the table's end
  function automatic logic [9:0] table_entry(cycle_table_t cycles, logic [2:0] rate_index,
                                             logic [1:0] size_index, logic [2:0] width_index);
    logic [9:0] entry;
    entry = '0;
    for (int rate = 0; rate < RATES; rate++) begin
      for (int size = 0; size < PAYLOAD_SIZES; size++) begin
        for (int width = 0; width < WIDTHS; width++) begin
          if (rate_index == 3'(rate) && size_index == 2'(size) && width_index == 3'(width)) begin
            entry = cycles[rate][size][width];
          end
        end
      end
    end
    return entry;
  endfunction

  // From a good TLP end to its Ack leaving, with the PHY's rate-matching slot
  localparam int unsigned ACK_PIPELINE_CYCLES = 8;

  // Timer limits from the trained width and rate, in core cycles
  logic [15:0] replay_unit;
  logic [9:0] ack_coalesce_cycles_d;
  logic [15:0] replay_timer_limit_d;
  logic [PM_COUNT_W-1:0] rx_quiet_limit;
  logic [PM_COUNT_W-1:0] rx_quiet_limit_d;
  always_comb begin
    logic [ 2:0] width_index;
    logic [ 2:0] strap_index;
    logic [ 2:0] rate_index;
    logic [ 1:0] size_index;
    logic [ 4:0] rate_shift;
    logic [ 4:0] width_shift;
    logic [ 2:0] narrow_shift;
    logic [ 9:0] slot_wait;
    logic [10:0] ack_spare;
    logic [ 9:0] ack_limit;
    logic [ 9:0] tlp_time;

    // Map the trained link to table indices
    case (link_width)
      5'd1: width_index = 3'd0;
      5'd2: width_index = 3'd1;
      5'd4: width_index = 3'd2;
      5'd8: width_index = 3'd3;
      default: width_index = 3'd4;
    endcase
    strap_index = (lane_dw >= 6'd32) ? 3'd4 : (lane_dw >= 6'd16) ? 3'd3 : 3'd2;
    case (link_rate)
      3'd1: rate_index = 3'd0;
      3'd2: rate_index = 3'd1;
      3'd3: rate_index = 3'd2;
      3'd4: rate_index = 3'd3;
      default: rate_index = 3'd4;
    endcase
    size_index = (max_payload_size >= 3'd2) ? 2'd2 : 2'(max_payload_size);
    rate_shift = 5'(3'd4 - rate_index);
    width_shift = (width_index >= 3'd3) ? 5'd0 : 5'(3'd3 - width_index);
    ack_limit = table_entry(ACK_LIMIT_CYCLES, rate_index, size_index, width_index);
    tlp_time = table_entry(TLP_TIME_CYCLES, rate_index, size_index, width_index);

    // Leave room for the wait on a PHY transmit slot, which grows as the trained link
    // takes a smaller share of the strap's beats
    narrow_shift = (strap_index > width_index) ? strap_index - width_index : 3'd0;
    slot_wait = 10'd1 << (rate_shift + 5'(narrow_shift));
    ack_spare = 11'(ACK_PIPELINE_CYCLES) + 11'(slot_wait) + 11'(tlp_time);
    ack_coalesce_cycles_d = (11'(ack_limit) > ack_spare) ? 10'(11'(ack_limit) - ack_spare) : '0;

    // Receive gaps in L0 grow with the same share of beats
    rx_quiet_limit_d = PM_COUNT_W'(RX_QUIET_BASE) << (rate_shift + 5'(narrow_shift));

    replay_unit = 16'd128 << (rate_shift + width_shift);
    replay_timer_limit_d = 16'(replay_unit * 3) + 16'd64;
  end

  // Register the limits
  // Max_Payload_Size can change while the link is active, so the limits load in every cycle.
  // Width and rate are static while the link is up.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_coalesce_cycles <= '0;
      replay_timer_limit  <= '0;
      rx_quiet_limit      <= '0;
    end else begin
      ack_coalesce_cycles <= ack_coalesce_cycles_d;
      replay_timer_limit  <= replay_timer_limit_d;
      rx_quiet_limit      <= rx_quiet_limit_d;
    end
  end

  // Scale of an advertised count
  // With Scaled Flow Control every class is advertised with a scale of 4
  function automatic logic [1:0] scale_code(logic scaled);
    return scaled ? 2'd2 : 2'd0;
  endfunction

  function automatic logic [2:0] scale_shift(logic [1:0] code);
    case (code)
      2'd2: return 3'd2;
      2'd3: return 3'd4;
      default: return 3'd0;
    endcase
  endfunction

  // Advertised fields per class
  logic [NUM_CLASSES-1:0][ 1:0] hdr_scale;
  logic [NUM_CLASSES-1:0][ 1:0] data_scale;
  logic [NUM_CLASSES-1:0][ 7:0] hdr_field_init;
  logic [NUM_CLASSES-1:0][11:0] data_field_init;
  logic [NUM_CLASSES-1:0][ 7:0] hdr_field_now;
  logic [NUM_CLASSES-1:0][11:0] data_field_now;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      logic [15:0] hdr_value;
      logic [15:0] data_value;
      logic [15:0] hdr_advertised;
      logic [15:0] data_advertised;
      logic [15:0] hdr_now;
      logic [15:0] data_now;
      hdr_value = 16'(ingress_link_fc_init[c].hdr);
      data_value = ingress_link_fc_init[c].data;
      hdr_scale[c] = scale_code(scaled_q);
      data_scale[c] = scale_code(scaled_q);
      hdr_advertised = hdr_value >> scale_shift(hdr_scale[c]);
      data_advertised = data_value >> scale_shift(data_scale[c]);
      if (hdr_advertised > 16'd127) hdr_advertised = 16'd127;
      if (data_advertised > 16'd2047) data_advertised = 16'd2047;
      hdr_field_init[c] = ingress_link_fc_init[c].hdr_infinite ? 8'd0 : hdr_advertised[7:0];
      data_field_init[c] = ingress_link_fc_init[c].data_infinite ? 12'd0 : data_advertised[11:0];

      // Allocated less what was held back by clamping, in the advertised scale
      hdr_now = 16'(ingress_link_fc_allocated[c].hdr) -
          (hdr_value - (hdr_advertised << scale_shift(hdr_scale[c])));
      data_now = ingress_link_fc_allocated[c].data -
          (data_value - (data_advertised << scale_shift(data_scale[c])));
      hdr_now = hdr_now >> scale_shift(hdr_scale[c]);
      data_now = data_now >> scale_shift(data_scale[c]);
      hdr_field_now[c] = ingress_link_fc_init[c].hdr_infinite ? 8'd0 : hdr_now[7:0];
      data_field_now[c] = ingress_link_fc_init[c].data_infinite ? 12'd0 : data_now[11:0];
    end
  end

  function automatic logic [31:0] fc_body(logic [3:0] kind, logic [1:0] hdr_code, logic [7:0] hdr,
                                          logic [1:0] data_code, logic [11:0] data);
    return {kind, 4'd0, hdr_code, hdr, data_code, data};
  endfunction

  // Partner credits as 12-bit and 16-bit counters extended from the DLLP fields
  fc_credit_set_t limit_q;
  logic [NUM_CLASSES-1:0][2:0] partner_hdr_shift_q;
  logic [NUM_CLASSES-1:0][2:0] partner_data_shift_q;
  logic [NUM_CLASSES-1:0][15:0] partner_hdr_raw_q;
  logic [NUM_CLASSES-1:0][15:0] partner_data_raw_q;

  logic [NUM_CLASSES-1:0] fc_is_init1;
  logic [NUM_CLASSES-1:0] fc_is_init2;
  logic [NUM_CLASSES-1:0] fc_is_update;
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      fc_is_init1[c]  = rx_dllp_fc_valid[c] & (rx_dllp_fc[c][31:28] == DLLP_INITFC1_P + 4'(c));
      fc_is_init2[c]  = rx_dllp_fc_valid[c] & (rx_dllp_fc[c][31:28] == DLLP_INITFC2_P + 4'(c));
      fc_is_update[c] = rx_dllp_fc_valid[c] & (rx_dllp_fc[c][31:28] == DLLP_UPDATEFC_P + 4'(c));
    end
  end

  // Update credit fields
  logic [NUM_CLASSES-1:0][7:0] update_hdr_sent_q;
  logic [NUM_CLASSES-1:0][11:0] update_data_sent_q;
  logic [NUM_CLASSES-1:0][4:0] update_timer_q;
  logic [NUM_CLASSES-1:0] update_force_q;
  logic [11:0] refresh_timer_q;
  logic [NUM_CLASSES-1:0] update_request;
  logic [NUM_CLASSES-1:0] class_infinite;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      class_infinite[c] = ingress_link_fc_init[c].hdr_infinite & ingress_link_fc_init[c].data_infinite;
      update_request[c] = (state_q == LINK_ACTIVE) & !class_infinite[c]
                        & (update_force_q[c] | (update_timer_q[c] >= 5'(FC_COALESCE)));
    end
  end

  // Pick the InitFC fields of the class being sent
  logic [ 1:0] control_hdr_scale;
  logic [ 7:0] control_hdr_field;
  logic [ 1:0] control_data_scale;
  logic [11:0] control_data_field;
  always_comb begin
    case (control_class_q)
      2'd1: begin
        control_hdr_scale  = hdr_scale[1];
        control_hdr_field  = hdr_field_init[1];
        control_data_scale = data_scale[1];
        control_data_field = data_field_init[1];
      end
      2'd2: begin
        control_hdr_scale  = hdr_scale[2];
        control_hdr_field  = hdr_field_init[2];
        control_data_scale = data_scale[2];
        control_data_field = data_field_init[2];
      end
      default: begin
        control_hdr_scale  = hdr_scale[0];
        control_hdr_field  = hdr_field_init[0];
        control_data_scale = data_scale[0];
        control_data_field = data_field_init[0];
      end
    endcase
  end

  // Tell whether a control DLLP is due, from the link and power state and the pacing timer
  function automatic logic control_wanted(link_state_e state, pm_state_e pm_state,
                                          logic [6:0] timer);
    case (state)
      LINK_FEATURE, LINK_INIT1, LINK_INIT2: return timer == '0;
      LINK_ACTIVE: return (pm_state == PM_SEND_ENTER || pm_state == PM_SEND_ACK) && timer == '0;
      default: return 1'b0;
    endcase
  endfunction

  // Control DLLP of the current state
  logic control_request;
  logic [31:0] control_body;
  always_comb begin
    control_request = control_wanted(state_q, pm_state_q, control_timer_q);
    control_body = '0;
    case (state_q)
      LINK_FEATURE: begin
        control_body = {DLLP_DATA_LINK_FEATURE, remote_feature_seen_q, LOCAL_FEATURES};
      end
      LINK_INIT1, LINK_INIT2: begin
        control_body = fc_body(
          (state_q == LINK_INIT1 ? DLLP_INITFC1_P : DLLP_INITFC2_P) + 4'(control_class_q),
          control_hdr_scale,
          control_hdr_field,
          control_data_scale,
          control_data_field
        );
      end
      LINK_ACTIVE: begin
        control_body = {
          (pm_state_q == PM_SEND_ENTER) ? DLLP_PM_ENTER_L1 : DLLP_PM_REQUEST_ACK, 24'd0
        };
      end
      default: ;
    endcase
  end

  // Offer the two most urgent DLLPs from a register
  typedef logic [$clog2(SOURCES)-1:0] source_index_t;

  typedef struct packed {
    logic [1:0] valid;
    logic [1:0][31:0] body;
    source_index_t [1:0] source;
  } dllp_offer_t;

  logic [SOURCES-1:0] source_valid;
  logic [SOURCES-1:0][31:0] source_body;

  always_comb begin
    source_valid[SOURCE_ACKNAK] = rx_acknak_request & (state_q == LINK_ACTIVE);
    source_body[SOURCE_ACKNAK] = {
      rx_acknak_is_nak ? DLLP_NAK : DLLP_ACK, 12'd0, rx_next_rcv_seq - 1'b1
    };
    source_valid[SOURCE_CONTROL] = control_request;
    source_body[SOURCE_CONTROL] = control_body;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      source_valid[SOURCE_UPDATE+c] = update_request[c];
      source_body[SOURCE_UPDATE+c] = fc_body(DLLP_UPDATEFC_P + 4'(c), hdr_scale[c],
                                             hdr_field_now[c], data_scale[c], data_field_now[c]);
    end
  end

  dllp_offer_t offer_q;
  logic [SOURCES-1:0] source_sent;

  // Name the sources sent from the offer
  always_comb begin
    source_sent = '0;
    for (int d = 0; d < 2; d++) begin
      if (dllp_sent[d]) source_sent[offer_q.source[d]] = 1'b1;
    end
  end
  assign tx_acknak_sent = source_sent[SOURCE_ACKNAK];

  // Step the link state and pace control DLLPs
  always_comb begin
    state_d = state_q;
    remote_feature_seen_d = remote_feature_seen_q;
    control_class_d = control_class_q;
    control_timer_d = control_timer_q;
    if (!link_up) begin
      state_d = LINK_INACTIVE;
      remote_feature_seen_d = 1'b0;
      control_class_d = '0;
      control_timer_d = '0;
    end else begin
      if (source_sent[SOURCE_CONTROL]) begin
        control_timer_d = (state_q == LINK_ACTIVE) ? 7'(PM_PERIOD - 1) : 7'(CONTROL_PERIOD - 1);
        control_class_d = (control_class_q == 2'd2) ? 2'd0 : control_class_q + 1'b1;
      end else if (control_timer_q != '0) begin
        control_timer_d = control_timer_q - 1'b1;
      end

      case (state_q)
        LINK_INACTIVE: begin
          state_d = LINK_FEATURE;
        end
        LINK_FEATURE: begin
          // Hold InitFC1 back for a control period, so the ingress has its credits for the
          // negotiated scale before they are advertised.
          if ((rx_dllp_feature_valid & rx_dllp_feature[23]) | (|fc_is_init1)) begin
            control_timer_d = 7'(CONTROL_PERIOD - 1);
          end
          if (rx_dllp_feature_valid) begin
            remote_feature_seen_d = 1'b1;
            if (rx_dllp_feature[23]) state_d = LINK_INIT1;
          end
          if (|fc_is_init1) state_d = LINK_INIT1;
        end
        default: ;
      endcase
      if (state_q == LINK_INIT1 && (&init_seen_q)) state_d = LINK_INIT2;
      if (enter_active) state_d = LINK_ACTIVE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= LINK_INACTIVE;
      remote_feature_seen_q <= 1'b0;
      control_class_q <= '0;
      control_timer_q <= '0;
    end else begin
      state_q <= state_d;
      remote_feature_seen_q <= remote_feature_seen_d;
      control_class_q <= control_class_d;
      control_timer_q <= control_timer_d;
    end
  end

  // Judge each UpdateFC before it is taken
  // The egress room is the limit less what it has booked, so the room after the update is the
  // room now plus the increment. Past half the counter range the DLLP is ignored.
  logic [NUM_CLASSES-1:0][15:0] update_hdr_raw;
  logic [NUM_CLASSES-1:0][15:0] update_data_raw;
  logic [NUM_CLASSES-1:0][15:0] update_hdr_step;
  logic [NUM_CLASSES-1:0][15:0] update_data_step;
  logic [NUM_CLASSES-1:0] update_error;
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      logic [15:0] hdr_mask;
      logic [15:0] data_mask;
      logic [15:0] hdr_half;
      logic [15:0] data_half;
      logic [15:0] hdr_outstanding;
      logic [15:0] data_outstanding;
      logic infinite_error;
      logic hdr_error;
      logic data_error;

      update_hdr_raw[c] = 16'(rx_dllp_fc[c][21:14]) << partner_hdr_shift_q[c];
      update_data_raw[c] = 16'(rx_dllp_fc[c][11:0]) << partner_data_shift_q[c];
      hdr_mask = (16'd1 << (8 + partner_hdr_shift_q[c])) - 1'b1;
      data_mask = 16'((17'd1 << (12 + partner_data_shift_q[c])) - 1'b1);
      hdr_half = 16'd128 << partner_hdr_shift_q[c];
      data_half = 16'd2048 << partner_data_shift_q[c];
      update_hdr_step[c] = (update_hdr_raw[c] - partner_hdr_raw_q[c]) & hdr_mask;
      update_data_step[c] = (update_data_raw[c] - partner_data_raw_q[c]) & data_mask;
      hdr_outstanding = (16'(egress_link_fc_room[c].hdr) + update_hdr_step[c]) & hdr_mask;
      data_outstanding = (egress_link_fc_room[c].data + update_data_step[c]) & data_mask;

      infinite_error = (limit_q[c].hdr_infinite && rx_dllp_fc[c][21:14] != '0)
                     || (limit_q[c].data_infinite && rx_dllp_fc[c][11:0] != '0);
      hdr_error = !limit_q[c].hdr_infinite && (hdr_outstanding > hdr_half);
      data_error = !limit_q[c].data_infinite && (data_outstanding > data_half);
      update_error[c] = infinite_error | hdr_error | data_error;
    end
  end

  // Take the partner's credits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scaled_q <= 1'b0;
      init_seen_q <= '0;
      limit_q <= '0;
      partner_hdr_shift_q <= '0;
      partner_data_shift_q <= '0;
      partner_hdr_raw_q <= '0;
      partner_data_raw_q <= '0;
      fc_protocol_error <= 1'b0;
    end else if (!link_up) begin
      scaled_q <= 1'b0;
      init_seen_q <= '0;
      limit_q <= '0;
      fc_protocol_error <= 1'b0;
    end else begin
      fc_protocol_error <= 1'b0;
      if (state_q == LINK_FEATURE && rx_dllp_feature_valid) begin
        scaled_q <= rx_dllp_feature[0] & LOCAL_FEATURES[0];
      end

      // Partner's initial credits from InitFC1 or InitFC2 while in DL_Init
      if (state_q == LINK_FEATURE || state_q == LINK_INIT1) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          if (fc_is_init1[c] | fc_is_init2[c]) begin
            logic [2:0] hdr_shift;
            logic [2:0] data_shift;
            hdr_shift  = scale_shift(scaled_q ? rx_dllp_fc[c][23:22] : 2'd0);
            data_shift = scale_shift(scaled_q ? rx_dllp_fc[c][13:12] : 2'd0);
            init_seen_q[c] <= 1'b1;
            partner_hdr_shift_q[c] <= hdr_shift;
            partner_data_shift_q[c] <= data_shift;
            partner_hdr_raw_q[c] <= 16'(rx_dllp_fc[c][21:14]) << hdr_shift;
            partner_data_raw_q[c] <= 16'(rx_dllp_fc[c][11:0]) << data_shift;
            limit_q[c].hdr_infinite <= (rx_dllp_fc[c][21:14] == '0);
            limit_q[c].data_infinite <= (rx_dllp_fc[c][11:0] == '0);
            limit_q[c].hdr <= HDR_CREDIT_W'(16'(rx_dllp_fc[c][21:14]) << hdr_shift);
            limit_q[c].data <= 16'(rx_dllp_fc[c][11:0]) << data_shift;
          end
        end
      end
      // UpdateFC raises the limit by the field's modular increment
      if (state_q == LINK_ACTIVE) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          if (fc_is_update[c]) begin
            if (update_error[c]) begin
              fc_protocol_error <= 1'b1;
            end else begin
              partner_hdr_raw_q[c]  <= update_hdr_raw[c];
              partner_data_raw_q[c] <= update_data_raw[c];
              if (!limit_q[c].hdr_infinite) begin
                limit_q[c].hdr <= limit_q[c].hdr + HDR_CREDIT_W'(update_hdr_step[c]);
              end
              if (!limit_q[c].data_infinite) begin
                limit_q[c].data <= limit_q[c].data + update_data_step[c];
              end
            end
          end
        end
      end
    end
  end

  // Take the two most urgent sources, lowest index first
  function automatic dllp_offer_t pick_two(logic [SOURCES-1:0] valid,
                                           logic [SOURCES-1:0][31:0] body);
    dllp_offer_t offer;
    offer = '0;
    for (int s = SOURCES - 1; s >= 0; s--) begin
      if (valid[s]) begin
        offer.valid[1]  = offer.valid[0];
        offer.body[1]   = offer.body[0];
        offer.source[1] = offer.source[0];
        offer.valid[0]  = 1'b1;
        offer.body[0]   = body[s];
        offer.source[0] = source_index_t'(s);
      end
    end
    return offer;
  endfunction

  // Next offer for each way the current one can be sent
  // The sources being sent still look valid this cycle, so they are masked. The choice is
  // prepared for every outcome and selected late, to keep the packer off the picker.
  logic [1:0][SOURCES-1:0] offered_onehot;
  dllp_offer_t offer_none_sent;
  dllp_offer_t offer_first_sent;
  dllp_offer_t offer_second_sent;
  dllp_offer_t offer_both_sent;
  dllp_offer_t offer_d;
  always_comb begin
    for (int d = 0; d < 2; d++) begin
      offered_onehot[d] = offer_q.valid[d] ? (SOURCES'(1) << offer_q.source[d]) : '0;
    end
    offer_none_sent = pick_two(source_valid, source_body);
    offer_first_sent = pick_two(source_valid & ~offered_onehot[0], source_body);
    offer_second_sent = pick_two(source_valid & ~offered_onehot[1], source_body);
    offer_both_sent = pick_two(source_valid & ~offered_onehot[0] & ~offered_onehot[1], source_body);
    case (dllp_sent)
      2'b01:   offer_d = offer_first_sent;
      2'b10:   offer_d = offer_second_sent;
      2'b11:   offer_d = offer_both_sent;
      default: offer_d = offer_none_sent;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_q <= '0;
    end else if (!link_up) begin
      offer_q <= '0;
    end else begin
      offer_q <= offer_d;
    end
  end

  // Withdraw an offer that its source no longer matches
  // An Ack sent where a Nak has become due, or the reverse, would clear the wrong request,
  // and a control DLLP is stale once the state it was built from moves on. An Ack or UpdateFC
  // may carry values one cycle old, because TLPs accepted and credits freed since then are
  // still owed and go in the next one. The scale is left out of the key, because it changes
  // only in LINK_FEATURE, whose DLLP does not carry it.
  logic [8:0] control_key;
  logic [8:0] control_key_d;
  logic control_request_d;
  logic control_current_q;
  logic [1:0] offer_current;

  assign control_key = {state_q, pm_state_q, control_class_q, remote_feature_seen_q};
  assign control_key_d = {state_d, pm_state_d, control_class_d, remote_feature_seen_d};

  assign control_request_d = control_wanted(state_d, pm_state_d, control_timer_d);

  // Judge the control offer a cycle ahead from the next state, so that dllp_valid leaves a
  // register. The packer's dllp_sent comes back through the offer and the Ack timer in the
  // same cycle, and the wide fan-out of state_q left no time for it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      control_current_q <= 1'b0;
    end else begin
      control_current_q <= control_request_d && control_key_d == control_key;
    end
  end

  always_comb begin
    for (int d = 0; d < 2; d++) begin
      case (offer_q.source[d])
        source_index_t'(SOURCE_ACKNAK):
        offer_current[d] = ((offer_q.body[d][31:24] == DLLP_NAK) == rx_acknak_is_nak);
        source_index_t'(SOURCE_CONTROL): offer_current[d] = control_current_q;
        default: offer_current[d] = 1'b1;
      endcase
    end
  end

  assign dllp_valid = offer_q.valid & offer_current;
  assign dllp_body  = offer_q.body;

  // Credit fields carried by the UpdateFC being sent
  logic [NUM_CLASSES-1:0][ 7:0] update_hdr_sending;
  logic [NUM_CLASSES-1:0][11:0] update_data_sending;
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      update_hdr_sending[c]  = offer_q.body[0][21:14];
      update_data_sending[c] = offer_q.body[0][11:0];
      if (!(dllp_sent[0] && offer_q.source[0] == source_index_t'(SOURCE_UPDATE + c))) begin
        update_hdr_sending[c]  = offer_q.body[1][21:14];
        update_data_sending[c] = offer_q.body[1][11:0];
      end
    end
  end

  // UpdateFC coalescing and refresh
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_hdr_sent_q <= '0;
      update_data_sent_q <= '0;
      update_timer_q <= '0;
      update_force_q <= '0;
      refresh_timer_q <= '0;
    end else if (state_q != LINK_ACTIVE) begin
      update_hdr_sent_q <= hdr_field_init;
      update_data_sent_q <= data_field_init;
      update_timer_q <= '0;
      update_force_q <= '0;
      refresh_timer_q <= '0;
    end else begin
      refresh_timer_q <= refresh_timer_q + 1'b1;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (source_sent[SOURCE_UPDATE+c]) begin
          update_hdr_sent_q[c] <= update_hdr_sending[c];
          update_data_sent_q[c] <= update_data_sending[c];
          update_timer_q[c] <= '0;
          update_force_q[c] <= 1'b0;
        end else begin
          if (hdr_field_now[c] != update_hdr_sent_q[c] || data_field_now[c] != update_data_sent_q[c]) begin
            if (update_timer_q[c] != '1) update_timer_q[c] <= update_timer_q[c] + 1'b1;
          end
          if (refresh_timer_q == '1) update_force_q[c] <= 1'b1;
        end
      end
    end
  end

  // Power management: L1 entry for the upstream port in D3hot, answers on downstream ports
  logic [PM_COUNT_W-1:0] pm_count_q;
  logic [PM_COUNT_W-1:0] pm_count_d;
  logic rx_valid_q;
  logic drain_idle;
  logic pm_retrain_done_q;

  always_comb begin
    pm_state_d = pm_state_q;
    if (state_q != LINK_ACTIVE) begin
      pm_state_d = PM_NONE;
    end else begin
      case (pm_state_q)
        PM_NONE: begin
          if (UPSTREAM & cfg_link_d3hot) pm_state_d = PM_DRAIN_ENTER;
          else if (!UPSTREAM & rx_dllp_pm_enter_l1) pm_state_d = PM_DRAIN_ACK;
        end
        PM_DRAIN_ENTER: begin
          if (!cfg_link_d3hot) pm_state_d = PM_NONE;
          else if (pm_count_q == PM_COUNT_W'(DRAIN_IDLE - 1) && drain_idle) begin
            pm_state_d = PM_SEND_ENTER;
          end
        end
        PM_SEND_ENTER: begin
          if (!cfg_link_d3hot) pm_state_d = PM_NONE;
          else if (rx_dllp_pm_request_ack) pm_state_d = PM_L1;
        end
        PM_DRAIN_ACK: begin
          if (tx_all_acked) pm_state_d = PM_SEND_ACK;
        end
        PM_SEND_ACK: begin
          if (pm_count_q == rx_quiet_limit && !rx_valid_q) pm_state_d = PM_L1;
        end
        PM_L1: begin
          if (UPSTREAM ? !cfg_link_d3hot : rx_valid_q) pm_state_d = PM_NONE;
        end
        default: pm_state_d = PM_NONE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pm_state_q <= PM_NONE;
    end else begin
      pm_state_q <= pm_state_d;
    end
  end

  // Count idle cycles in the drain and quiet receive cycles after PM_Request_Ack
  always_comb begin
    pm_count_d = '0;
    if (pm_state_d == pm_state_q) begin
      case (pm_state_q)
        PM_DRAIN_ENTER: begin
          if (drain_idle && pm_count_q != PM_COUNT_W'(DRAIN_IDLE - 1))
            pm_count_d = pm_count_q + 1'b1;
        end
        PM_SEND_ACK: begin
          if (!rx_valid_q) pm_count_d = pm_count_q + 1'b1;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pm_count_q <= '0;
      rx_valid_q <= 1'b0;
    end else begin
      pm_count_q <= pm_count_d;
      rx_valid_q <= phy_rx_valid;
    end
  end

  // Ask the PHY once per L1 stay to retrain when a TLP waits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pm_retrain_req <= 1'b0;
      pm_retrain_done_q <= 1'b0;
    end else begin
      pm_retrain_req <= 1'b0;
      if (pm_state_q != PM_L1) begin
        pm_retrain_done_q <= 1'b0;
      end else if (!UPSTREAM && egress_link_pending && !pm_retrain_done_q) begin
        pm_retrain_req <= 1'b1;
        pm_retrain_done_q <= 1'b1;
      end
    end
  end

  assign drain_idle = tx_all_acked & !egress_link_pending;
  assign block_new = (pm_state_q != PM_NONE) & (pm_state_q != PM_DRAIN_ENTER);
  assign link_l1_active = (pm_state_q == PM_L1) | (pm_state_q == PM_SEND_ACK);
  // The link state falls with phy_link_up in the same cycle
  assign enter_active = (state_q == LINK_INIT2)
                      & ((|fc_is_init2) | (|fc_is_update) | rx_tlp_received);
  assign dl_up_next = link_up
                    & ((state_q == LINK_INIT2) | (state_q == LINK_ACTIVE)
                       | ((state_q == LINK_INIT1) & (&init_seen_q)));

  // Report DL_Active in the cycle a TLP taken in FC_INIT2 reaches the ingress
  // The state register follows one cycle later, and the ingress drops any beat it sees outside
  // DL_Active.
  assign dl_active = link_up
                   & ((state_q == LINK_ACTIVE) | ((state_q == LINK_INIT2) & rx_tlp_received));
  assign dl_active_next = link_up & ((state_q == LINK_ACTIVE) | enter_active);
  assign link_dl_state = (state_q == LINK_INACTIVE || !link_up) ? DL_INACTIVE
                       : dl_active ? DL_ACTIVE : DL_INIT;
  assign link_egress_fc_limit = limit_q;
  assign link_egress_fc_valid = dl_active;
  assign link_ingress_fc_scaled = scaled_q;

endmodule
