// Advanced Error Reporting of one bridge

module pza_cfg_aer
  import pza_pkg::*;
  import pza_cfg_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic clk,
    input logic rst_n,

    // Register access
    input reg_write_t bridge_aer_write,
    input reg_index_t bridge_aer_read_index,
    output logic [31:0] aer_bridge_read_data,

    // Errors seen by the port
    input error_event_t link_error,
    input error_event_t ingress_error,
    input header_log_t  ingress_header_log,

    // Reporting controls
    input logic [3:0] bridge_aer_error_reporting,
    input logic bridge_aer_serr_enable,

    // Status and signaling
    output logic [3:0] aer_bridge_device_status_set,
    output logic aer_bridge_parity_error,
    output logic aer_bridge_poisoned_completion,
    output logic aer_bridge_completer_abort,
    output err_signal_t aer_bridge_signal
);

  localparam bit Upstream = (PORT == 0);
  localparam logic [31:0] UncorrectableMask = Upstream ? 32'h0017_B010 : 32'h0017_B030;
  localparam logic [31:0] UncorrectableControlMask = Upstream ? 32'h0457_B010 : 32'h0457_B030;
  localparam logic [31:0] UncorrectableMaskValue = 32'h0440_0000;
  localparam logic [31:0] SeverityValue = 32'h0046_2030 & UncorrectableControlMask;
  localparam logic [31:0] CorrectableMask = 32'h0000_31C1;
  localparam logic [31:0] CorrectableControlMask = 32'h0000_F1C1;
  localparam logic [31:0] CorrectableMaskValue = 32'h0000_E000;
  localparam logic [31:0] UnsupportedBit = 32'h0010_0000;
  localparam logic [31:0] AdvisoryBit = 32'h0000_2000;
  localparam logic [31:0] AdvisoryCases = 32'h0001_9000;
  localparam logic [31:0] AerHeaderValue = {12'h000, 4'h2, EXT_CAP_ID_AER};

  error_event_t error_events;
  logic [31:0] uncorrectable_event_q;
  logic [31:0] correctable_event_q;
  logic non_posted_q;
  logic completion_q;
  logic [31:0] advisory_candidates;
  logic [31:0] advisory;
  logic [31:0] plain;
  header_log_t header_log_q;
  logic [31:0] uncorrectable_status;
  logic [31:0] uncorrectable_mask;
  logic [31:0] uncorrectable_severity;
  logic [31:0] correctable_status;
  logic [31:0] correctable_mask;
  logic [31:0] uncorrectable_set;
  logic [31:0] correctable_set;
  logic [31:0] uncorrectable_unmasked;
  logic [31:0] reportable;
  logic [31:0] correctable_unmasked;
  logic [4:0] first_error_q;
  logic [4:0] first_error_next;
  logic first_error_valid;
  logic log_first_error;
  tlp_hdr_t header_q;
  logic report_fatal;
  logic report_nonfatal;
  logic report_correctable;
  logic unsupported_reporting;

  // Tell posted requests from the rest
  function automatic logic non_posted(tlp_hdr_t hdr);
    return !(hdr_type(hdr) [4:3] == 2'b10) && !(hdr_type(hdr) == TYPE_MEM && hdr_has_data(hdr)) &&
        !(hdr_type(hdr) == TYPE_CPL || hdr_type(hdr) == TYPE_CPL_LOCKED);
  endfunction

  // Register the error events
  assign error_events = link_error | ingress_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      uncorrectable_event_q <= '0;
      correctable_event_q <= '0;
      non_posted_q <= 1'b0;
      completion_q <= 1'b0;
      header_log_q <= '0;
    end else begin
      uncorrectable_event_q <= uncorrectable_bits(error_events) & UncorrectableMask;
      correctable_event_q <= correctable_bits(error_events);
      non_posted_q <= ingress_header_log.valid && non_posted(ingress_header_log.hdr);
      completion_q <= ingress_header_log.valid && (hdr_type(
          ingress_header_log.hdr
      ) == TYPE_CPL || hdr_type(
          ingress_header_log.hdr
      ) == TYPE_CPL_LOCKED);
      header_log_q <= ingress_header_log;
    end
  end

  // Classify against severities and masks
  // Non-fatal Completer Abort, Unexpected Completion, Poisoned TLP Received
  // and Unsupported Request of a non-posted request are advisory: they are
  // reported as correctable, whatever the uncorrectable mask says.
  assign advisory_candidates = (non_posted_q ? UnsupportedBit : 32'h0) | AdvisoryCases;
  assign advisory = uncorrectable_event_q & advisory_candidates & ~uncorrectable_severity;
  assign plain = uncorrectable_event_q & ~advisory;
  assign uncorrectable_unmasked = uncorrectable_event_q & ~uncorrectable_mask;
  assign reportable = plain & ~uncorrectable_mask &
      ~(unsupported_reporting ? 32'h0 : UnsupportedBit);
  assign correctable_set = correctable_event_q | ((advisory != '0) ? AdvisoryBit : 32'h0);
  assign correctable_unmasked = correctable_set & ~correctable_mask;
  assign uncorrectable_set = uncorrectable_event_q;
  assign unsupported_reporting = bridge_aer_error_reporting[3];

  // Uncorrectable Error Status, Mask and Severity
  // Every AER field is sticky, so only rst_n clears it.
  pza_cfg_reg #(
      .CLEAR_MASK(UncorrectableMask)
  ) u_uncorrectable_status (
      .clk(clk),
      .rst_n(rst_n),
      .config_reset(1'b0),
      .write_enable(bridge_aer_write.valid && bridge_aer_write.index == REG_UNCORRECTABLE_STATUS),
      .write_byte_enable(bridge_aer_write.byte_enable),
      .write_data(bridge_aer_write.data),
      .set_bits(uncorrectable_set),
      .value(uncorrectable_status)
  );

  pza_cfg_reg #(
      .RESET_VALUE(UncorrectableMaskValue),
      .WRITE_MASK (UncorrectableControlMask)
  ) u_uncorrectable_mask (
      .clk(clk),
      .rst_n(rst_n),
      .config_reset(1'b0),
      .write_enable(bridge_aer_write.valid && bridge_aer_write.index == REG_UNCORRECTABLE_MASK),
      .write_byte_enable(bridge_aer_write.byte_enable),
      .write_data(bridge_aer_write.data),
      .set_bits('0),
      .value(uncorrectable_mask)
  );

  pza_cfg_reg #(
      .RESET_VALUE(SeverityValue),
      .WRITE_MASK (UncorrectableControlMask)
  ) u_uncorrectable_severity (
      .clk(clk),
      .rst_n(rst_n),
      .config_reset(1'b0),
      .write_enable(bridge_aer_write.valid && bridge_aer_write.index == REG_UNCORRECTABLE_SEVERITY),
      .write_byte_enable(bridge_aer_write.byte_enable),
      .write_data(bridge_aer_write.data),
      .set_bits('0),
      .value(uncorrectable_severity)
  );

  // Correctable Error Status and Mask
  pza_cfg_reg #(
      .CLEAR_MASK(CorrectableMask)
  ) u_correctable_status (
      .clk(clk),
      .rst_n(rst_n),
      .config_reset(1'b0),
      .write_enable(bridge_aer_write.valid && bridge_aer_write.index == REG_CORRECTABLE_STATUS),
      .write_byte_enable(bridge_aer_write.byte_enable),
      .write_data(bridge_aer_write.data),
      .set_bits(correctable_set),
      .value(correctable_status)
  );

  pza_cfg_reg #(
      .RESET_VALUE(CorrectableMaskValue),
      .WRITE_MASK (CorrectableControlMask)
  ) u_correctable_mask (
      .clk              (clk),
      .rst_n            (rst_n),
      .config_reset     (1'b0),
      .write_enable     (bridge_aer_write.valid && bridge_aer_write.index == REG_CORRECTABLE_MASK),
      .write_byte_enable(bridge_aer_write.byte_enable),
      .write_data       (bridge_aer_write.data),
      .set_bits         ('0),
      .value            (correctable_mask)
  );

  // First Error Pointer and Header Log
  // The pointer stays valid while the status bit it names is set, so the log
  // is taken again only after software clears that bit.
  assign first_error_valid = uncorrectable_status[first_error_q];

  always_comb begin
    first_error_next = '0;
    for (int index = 31; index >= 0; index--) begin
      if (uncorrectable_unmasked[index]) first_error_next = 5'(index);
    end
  end
  assign log_first_error = !first_error_valid && uncorrectable_unmasked != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_error_q <= '0;
      header_q <= '0;
    end else if (log_first_error) begin
      first_error_q <= first_error_next;
      header_q <= header_log_q.valid ? header_log_q.hdr : '0;
    end
  end

  // Report through Device Status and messages
  assign report_fatal = (reportable & uncorrectable_severity) != '0;
  assign report_nonfatal = (reportable & ~uncorrectable_severity) != '0;
  assign report_correctable = correctable_unmasked != '0;

  // Device Status is set before the masks are looked at
  assign aer_bridge_device_status_set = {
    uncorrectable_event_q[UE_UNSUPPORTED],
    (plain & uncorrectable_severity) != '0,
    (plain & ~uncorrectable_severity) != '0,
    correctable_set != '0
  };

  assign aer_bridge_signal.fatal = report_fatal &&
      (bridge_aer_error_reporting[2] || bridge_aer_serr_enable);
  assign aer_bridge_signal.nonfatal = report_nonfatal &&
      (bridge_aer_error_reporting[1] || bridge_aer_serr_enable);
  assign aer_bridge_signal.correctable = report_correctable && bridge_aer_error_reporting[0];
  assign aer_bridge_parity_error = uncorrectable_event_q[UE_POISONED];
  assign aer_bridge_poisoned_completion = uncorrectable_event_q[UE_POISONED] && completion_q;
  assign aer_bridge_completer_abort = uncorrectable_event_q[UE_COMPLETER_ABORT];

  // Read the selected register
  always_comb begin
    case (bridge_aer_read_index)
      REG_AER_HEADER: aer_bridge_read_data = AerHeaderValue;
      REG_UNCORRECTABLE_STATUS: aer_bridge_read_data = uncorrectable_status;
      REG_UNCORRECTABLE_MASK: aer_bridge_read_data = uncorrectable_mask;
      REG_UNCORRECTABLE_SEVERITY: aer_bridge_read_data = uncorrectable_severity;
      REG_CORRECTABLE_STATUS: aer_bridge_read_data = correctable_status;
      REG_CORRECTABLE_MASK: aer_bridge_read_data = correctable_mask;
      REG_AER_CONTROL: aer_bridge_read_data = {27'h0000000, first_error_q};
      REG_HEADER_LOG: aer_bridge_read_data = swap_bytes(header_q[0]);
      REG_HEADER_LOG + 10'd1: aer_bridge_read_data = swap_bytes(header_q[1]);
      REG_HEADER_LOG + 10'd2: aer_bridge_read_data = swap_bytes(header_q[2]);
      REG_HEADER_LOG + 10'd3: aer_bridge_read_data = swap_bytes(header_q[3]);
      default: aer_bridge_read_data = '0;
    endcase
  end

endmodule
