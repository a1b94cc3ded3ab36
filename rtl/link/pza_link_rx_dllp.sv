// Link receive DLLPs

module pza_link_rx_dllp
  import pza_pkg::*;
  import pza_link_crc_pkg::*;
#(
    parameter int unsigned DW = 32
) (
    input logic clk,
    input logic rst_n,
    input logic [5:0] lane_dw,
    input logic link_up,

    // Registered receive beat
    input logic valid_q1,
    input logic [DW-1:0][31:0] data_q1,
    input logic [DW-1:0] dllp_start_q1,

    // Newest DLLPs of the beat
    output logic rx_dllp_valid,
    output seq_t rx_dllp_acknak_seq,
    output logic rx_dllp_acknak_valid,
    output logic rx_dllp_nak_seen,
    output logic [NUM_CLASSES-1:0] rx_dllp_fc_valid,
    output logic [NUM_CLASSES-1:0][31:0] rx_dllp_fc,
    output logic rx_dllp_feature_valid,
    output logic [31:0] rx_dllp_feature,
    output logic rx_dllp_pm_enter_l1,
    output logic rx_dllp_pm_request_ack,
    output error_count_t rx_bad_dllp
);

  localparam int unsigned DLLP_SLOTS = DW;

  logic [DW-1:0] lane_mask;
  always_comb begin
    for (int i = 0; i < DW; i++) lane_mask[i] = (i < int'(lane_dw));
  end

  // DLLP path: CRC-16 per DLLP position, the body one DW before its CRC DW
  logic dllp_carry_q;
  logic [31:0] dllp_carry_body_q;
  logic [DLLP_SLOTS-1:0] dllp_here_d2;
  logic [DLLP_SLOTS-1:0][31:0] dllp_body_d2;
  logic [DLLP_SLOTS-1:0] dllp_crc_ok_d2;

  always_comb begin
    for (int j = 0; j < DLLP_SLOTS; j++) begin
      if (j == 0) begin
        dllp_here_d2[j] = valid_q1 & dllp_carry_q;
        dllp_body_d2[j] = dllp_carry_body_q;
      end else begin
        dllp_here_d2[j] = valid_q1 & dllp_start_q1[j-1] & lane_mask[j];
        dllp_body_d2[j] = data_q1[j-1];
      end
      dllp_crc_ok_d2[j] = (data_q1[j][31:16] == dllp_crc(dllp_body_d2[j]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dllp_carry_q <= 1'b0;
    end else if (!link_up) begin
      dllp_carry_q <= 1'b0;
    end else if (valid_q1) begin
      dllp_carry_q <= |(dllp_start_q1 & (lane_mask ^ (lane_mask >> 1)));
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q1) begin
      for (int i = 0; i < DW; i++) begin
        if (i == int'(lane_dw) - 1) dllp_carry_body_q <= data_q1[i];
      end
    end
  end

  logic [DLLP_SLOTS-1:0] dllp_good_q2;
  logic [DLLP_SLOTS-1:0] dllp_bad_q2;
  logic [DLLP_SLOTS-1:0][31:0] dllp_body_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dllp_good_q2 <= '0;
      dllp_bad_q2  <= '0;
    end else begin
      dllp_good_q2 <= link_up ? dllp_here_d2 & dllp_crc_ok_d2 : '0;
      dllp_bad_q2  <= link_up ? dllp_here_d2 & ~dllp_crc_ok_d2 : '0;
    end
  end

  always_ff @(posedge clk) begin
    dllp_body_q2 <= dllp_body_d2;
  end

  // Newest DLLP of each kind, found by a tree so the latest position wins
  typedef struct packed {
    logic valid;
    logic [31:0] body;
  } dllp_pick_t;

  localparam int unsigned KINDS = 7;
  localparam int unsigned KIND_ACKNAK = 0;
  localparam int unsigned KIND_FC_P = 1;
  localparam int unsigned KIND_FC_NP = 2;
  localparam int unsigned KIND_FC_CPL = 3;
  localparam int unsigned KIND_FEATURE = 4;
  localparam int unsigned KIND_PM_ENTER_L1 = 5;
  localparam int unsigned KIND_PM_REQUEST_ACK = 6;

  function automatic logic [KINDS-1:0] dllp_kind(logic [7:0] type_byte);
    logic [KINDS-1:0] kind = '0;
    kind[KIND_ACKNAK] = (type_byte == DLLP_ACK) | (type_byte == DLLP_NAK);
    kind[KIND_FEATURE] = (type_byte == DLLP_DATA_LINK_FEATURE);
    kind[KIND_PM_ENTER_L1] = (type_byte == DLLP_PM_ENTER_L1);
    kind[KIND_PM_REQUEST_ACK] = (type_byte == DLLP_PM_REQUEST_ACK);
    // Flow control DLLPs of VC0 only
    if (type_byte[2:0] == 3'd0) begin
      case (type_byte[7:4])
        DLLP_INITFC1_P, DLLP_INITFC2_P, DLLP_UPDATEFC_P: kind[KIND_FC_P] = 1'b1;
        DLLP_INITFC1_NP, DLLP_INITFC2_NP, DLLP_UPDATEFC_NP: kind[KIND_FC_NP] = 1'b1;
        DLLP_INITFC1_CPL, DLLP_INITFC2_CPL, DLLP_UPDATEFC_CPL: kind[KIND_FC_CPL] = 1'b1;
        default: ;
      endcase
    end
    return kind;
  endfunction

  dllp_pick_t [KINDS-1:0] newest_d3;
  logic nak_seen_d3;

  always_comb begin
    dllp_pick_t [DLLP_SLOTS-1:0] node;
    logic [KINDS-1:0] kind;
    nak_seen_d3 = 1'b0;
    for (int k = 0; k < KINDS; k++) begin
      for (int j = 0; j < DLLP_SLOTS; j++) begin
        kind = dllp_kind(dllp_body_q2[j][31:24]);
        node[j].valid = dllp_good_q2[j] & kind[k];
        node[j].body = dllp_body_q2[j];
      end
      for (int distance = 1; distance < DLLP_SLOTS; distance = distance * 2) begin
        for (int j = 0; j + distance < DLLP_SLOTS; j = j + 2 * distance) begin
          if (node[j+distance].valid) node[j] = node[j+distance];
        end
      end
      newest_d3[k] = node[0];
    end
    for (int j = 0; j < DLLP_SLOTS; j++) begin
      if (dllp_good_q2[j] & dllp_body_q2[j][31:24] == DLLP_NAK) nak_seen_d3 = 1'b1;
    end
  end

  logic dllp_valid_q3;
  dllp_pick_t [KINDS-1:0] newest_q3;
  logic nak_seen_q3;
  error_count_t bad_dllp_q3;
  error_count_t bad_dllp_d3;

  // Count the DLLPs of the beat that failed their CRC
  always_comb begin
    bad_dllp_d3 = '0;
    for (int j = 0; j < DLLP_SLOTS; j++) bad_dllp_d3 = bad_dllp_d3 + error_count_t'(dllp_bad_q2[j]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dllp_valid_q3 <= 1'b0;
      newest_q3 <= '0;
      nak_seen_q3 <= 1'b0;
      bad_dllp_q3 <= '0;
    end else begin
      dllp_valid_q3 <= link_up & (|dllp_good_q2);
      for (int k = 0; k < KINDS; k++) begin
        newest_q3[k].valid <= link_up & newest_d3[k].valid;
        if (newest_d3[k].valid) newest_q3[k].body <= newest_d3[k].body;
      end
      nak_seen_q3 <= link_up & nak_seen_d3;
      bad_dllp_q3 <= link_up ? bad_dllp_d3 : '0;
    end
  end

  assign rx_dllp_valid = dllp_valid_q3;
  assign rx_dllp_acknak_valid = newest_q3[KIND_ACKNAK].valid;
  assign rx_dllp_acknak_seq = newest_q3[KIND_ACKNAK].body[SEQ_W-1:0];
  assign rx_dllp_nak_seen = nak_seen_q3;
  assign rx_dllp_fc_valid = {
    newest_q3[KIND_FC_CPL].valid, newest_q3[KIND_FC_NP].valid, newest_q3[KIND_FC_P].valid
  };
  assign rx_dllp_fc = {
    newest_q3[KIND_FC_CPL].body, newest_q3[KIND_FC_NP].body, newest_q3[KIND_FC_P].body
  };
  assign rx_dllp_feature_valid = newest_q3[KIND_FEATURE].valid;
  assign rx_dllp_feature = newest_q3[KIND_FEATURE].body;
  assign rx_dllp_pm_enter_l1 = newest_q3[KIND_PM_ENTER_L1].valid;
  assign rx_dllp_pm_request_ack = newest_q3[KIND_PM_REQUEST_ACK].valid;

  assign rx_bad_dllp = bad_dllp_q3;

endmodule
