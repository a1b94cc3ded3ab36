// Egress netlist reset test

`timescale 1ns / 10ps

module pza_egress_gate_tb;
  import pza_pkg::*;

  parameter int unsigned SLOT = 0;

  // Strap that gives this slot its full width
  function automatic lane_mode_e full_width_mode();
    if (SLOT <= 2) return LANE_MODE_X16;
    if (SLOT <= 4) return LANE_MODE_X8;
    return LANE_MODE_X4;
  endfunction

  localparam int unsigned DW = slot_dw(SLOT);
  localparam int unsigned BITS = DW * DW_BITS;
  localparam int unsigned DW_INDEX_W = $clog2(DW);
  localparam int unsigned JOIN_BITS = next_beat_dw(DW) * DW_BITS;
  localparam int ResetCycles = 8;
  localparam int CheckCycles = 32;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   errors = 0;

  always #0.938 clk = ~clk;

  // Idle inputs with a trained link
  lane_mode_e strap_lane_mode = full_width_mode();
  logic xbar_egress_valid = 1'b0;
  logic [BITS-1:0] xbar_egress_data = '0;
  logic xbar_egress_first = 1'b0;
  logic xbar_egress_last = 1'b0;
  logic xbar_egress_bad_end = 1'b0;
  xbar_side_t xbar_egress_side = '0;
  logic xbar_egress_next_valid = 1'b0;
  logic [JOIN_BITS-1:0] xbar_egress_next_data = '0;
  xbar_side_t xbar_egress_next_side = '0;
  logic xbar_egress_discard_valid = 1'b0;
  tlp_class_e xbar_egress_discard_class = CLASS_P;
  logic [DATA_CREDIT_W-1:0] xbar_egress_discard_credits = '0;
  logic link_egress_ready = 1'b1;
  logic link_egress_pack = 1'b0;
  fc_credit_set_t link_egress_fc_limit = '0;
  logic link_egress_fc_valid = 1'b0;
  dl_state_e link_dl_state = DL_ACTIVE;
  logic sched_egress_local_accept = 1'b0;
  sched_book_t sched_book = '0;
  logic queue_egress_ur_valid = 1'b0;
  cpl_gen_t queue_egress_ur = '0;
  logic cfg_egress_valid = 1'b0;
  local_tlp_t cfg_egress_tlp = '0;
  logic [15:0] cfg_egress_completer_id = 16'h0100 + 16'(SLOT);
  logic [8:0] tracker_egress_free_count = 9'd0;
  logic hotplug_port_down = 1'b0;
  logic hotplug_upstream_discard = 1'b0;

  // Outputs
  logic egress_xbar_ready;
  logic egress_xbar_next_ready;
  logic egress_link_valid;
  logic [BITS-1:0] egress_link_data;
  logic egress_link_start;
  logic [DW_INDEX_W-1:0] egress_link_start_dw;
  logic egress_link_end;
  logic [DW_INDEX_W-1:0] egress_link_end_dw;
  logic egress_link_bad_end;
  logic egress_link_close;
  logic egress_link_close_bad;
  fc_credit_set_t egress_sched_credit;
  logic [NUM_CLASSES-1:0] egress_sched_class_open;
  sched_req_t egress_sched_local_req;
  logic egress_queue_ur_ready;
  logic egress_cfg_ready;
  logic egress_tracker_alloc_valid;
  logic egress_tracker_release_valid;
  cpl_info_t egress_tracker_info;
  port_t egress_tracker_source;
  logic egress_hotplug_stopped;
  logic egress_cfg_pme_turn_off_sent;
  logic egress_cfg_poisoned_request;
  count_event_t egress_count;

  pza_egress u_dut (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .strap_lane_mode             (strap_lane_mode),
      .xbar_egress_valid           (xbar_egress_valid),
      .xbar_egress_data            (xbar_egress_data),
      .xbar_egress_first           (xbar_egress_first),
      .xbar_egress_last            (xbar_egress_last),
      .xbar_egress_bad_end         (xbar_egress_bad_end),
      .xbar_egress_side            (xbar_egress_side),
      .egress_xbar_ready           (egress_xbar_ready),
      .xbar_egress_next_valid      (xbar_egress_next_valid),
      .xbar_egress_next_data       (xbar_egress_next_data),
      .xbar_egress_next_side       (xbar_egress_next_side),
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
      .cfg_egress_completer_id     (cfg_egress_completer_id),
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

  // Flag one unknown control output
  task automatic check_known(string name, logic [127:0] value, int width, string when);
    logic [127:0] mask;
    mask = (128'd1 << width) - 128'd1;
    if ($isunknown(value & mask)) begin
      $display("FAIL pza_egress_gate_tb: %s is %h %s", name, value & mask, when);
      errors++;
    end
  endtask

  // Check every control output. Data buses and the fields that a valid
  // qualifies are left out, because they follow RAM contents.
  task automatic check_outputs(string when);
    check_known("egress_xbar_ready", 128'(egress_xbar_ready), 1, when);
    check_known("egress_xbar_next_ready", 128'(egress_xbar_next_ready), 1, when);
    check_known("egress_link_valid", 128'(egress_link_valid), 1, when);
    check_known("egress_link_start", 128'(egress_link_start), 1, when);
    check_known("egress_link_end", 128'(egress_link_end), 1, when);
    check_known("egress_link_bad_end", 128'(egress_link_bad_end), 1, when);
    check_known("egress_link_close", 128'(egress_link_close), 1, when);
    check_known("egress_link_close_bad", 128'(egress_link_close_bad), 1, when);
    check_known("egress_sched_credit", 128'(egress_sched_credit), $bits(egress_sched_credit), when);
    check_known("egress_sched_class_open", 128'(egress_sched_class_open), NUM_CLASSES, when);
    check_known("egress_sched_local_req.valid", 128'(egress_sched_local_req.valid), 1, when);
    check_known("egress_queue_ur_ready", 128'(egress_queue_ur_ready), 1, when);
    check_known("egress_cfg_ready", 128'(egress_cfg_ready), 1, when);
    check_known("egress_tracker_alloc_valid", 128'(egress_tracker_alloc_valid), 1, when);
    check_known("egress_tracker_release_valid", 128'(egress_tracker_release_valid), 1, when);
    check_known("egress_hotplug_stopped", 128'(egress_hotplug_stopped), 1, when);
    check_known("egress_cfg_pme_turn_off_sent", 128'(egress_cfg_pme_turn_off_sent), 1, when);
    check_known("egress_cfg_poisoned_request", 128'(egress_cfg_poisoned_request), 1, when);
    check_known("egress_count", 128'(egress_count), $bits(egress_count), when);
  endtask

  initial begin
    $display("pza_egress_gate_tb: slot %0d netlist from unknown state, %0d cycles in reset", SLOT,
             ResetCycles);

    // Hold reset from time zero
    repeat (ResetCycles) @(posedge clk);

    // Check the outputs in reset, then release it away from the clock edge
    @(negedge clk);
    check_outputs("in reset");
    rst_n = 1'b1;
    $display("pza_egress_gate_tb: reset released at %0t", $time);

    // Check the idle outputs after each edge
    for (int cycle = 0; cycle < CheckCycles; cycle++) begin
      @(negedge clk);
      check_outputs($sformatf("in cycle %0d after reset", cycle));
    end

    if (errors == 0) begin
      $display("PASS pza_egress_gate_tb: every control output known for %0d cycles after reset",
               CheckCycles);
    end else begin
      $display("FAIL pza_egress_gate_tb: %0d unknown control outputs", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
