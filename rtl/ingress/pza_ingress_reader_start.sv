// Receive buffer reader job intake

module pza_ingress_reader_start
  import pza_pkg::*;
  import pza_ingress_pkg::*;
#(
    parameter int unsigned SLOT = 0,
    parameter int unsigned JOB_LIMIT = 3,
    localparam int unsigned JOB_COUNT_W = $clog2(JOB_LIMIT + 1)
) (
    input logic clk,
    input logic rst_n,

    // Transfers and releases, taken in turn when both wait
    input  logic         queue_ingress_xfer_valid,
    input  desc_t        queue_ingress_xfer_desc,
    output logic         ingress_queue_xfer_ready,
    input  logic         transfer_room,
    input  logic         queue_ingress_free_valid,
    input  desc_t        queue_ingress_free_desc,
    output logic         ingress_queue_free_ready,
    input  logic         drop_valid,
    input  hdr_index_t   drop_hdr_index,
    input  group_index_t drop_group_index,
    output logic         drop_ready,
    input  logic         transfer_accept,
    output logic         transfer_take,
    output logic         job_take,
    output reader_job_t  job_in,

    // Jobs already in the walk queue
    input logic [JOB_COUNT_W-1:0] walk_count,

    // Bridge IDs
    input route_table_t cfg_route_table,

    // Header and start detail reads
    output logic [RX_HDR_BANKS-1:0] reader_hdr_read,
    output logic [RX_HDR_BANKS-1:0] reader_hdr_read_q,
    output hdr_row_t reader_hdr_row_q,
    input tlp_hdr_t [RX_HDR_BANKS-1:0] hdr_read_data,
    output logic [RX_HDR_BANKS-1:0] reader_start_read_q,
    output hdr_row_t [RX_HDR_BANKS-1:0] reader_start_row_q,
    input start_info_t [RX_HDR_BANKS-1:0] store_reader_start_info,

    // Job with its header, two cycles after it was taken, unless it was a
    // transfer whose take was refused
    output logic start_valid,
    output reader_job_t start_job,
    output tlp_hdr_t start_hdr,
    output start_info_t start_info,
    output granule_count_t start_expected
);

  logic [15:0] bridge_id;
  logic [JOB_COUNT_W:0] jobs_held;
  logic job_room;
  logic [HDR_BANK_W-1:0] job_bank;
  logic job_reads;
  logic [1:0] stage_valid_q;
  reader_job_t [1:0] stage_job_q;
  logic [HDR_BANK_W-1:0] start_bank;
  logic transfer_waiting;
  logic release_waiting;
  logic transfer_turn_q;
  logic queue_release_turn_q;
  logic pick_transfer;
  logic pick_queue_release;

  // Bridge ID of this port
  always_comb begin
    if (SLOT == UPSTREAM_PORT) begin
      bridge_id = {cfg_route_table[UPSTREAM_PORT].primary_bus, 8'h00};
    end else begin
      bridge_id = {cfg_route_table[UPSTREAM_PORT].secondary_bus, 5'(SLOT - 1), 3'b000};
    end
  end

  // Header of a switch-generated TLP, from the answer fields only
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic tlp_hdr_t synthesized_hdr(desc_t desc, logic [15:0] own_id);
    tlp_hdr_t hdr;
    if (desc.intx_op == INTX_CLEAR) begin
      hdr = '0;
      hdr[0][31:29] = FMT_4DW_NO_DATA;
      hdr[0][28:24] = {2'b10, MSG_ROUTE_LOCAL};
      hdr[1][31:16] = own_id;
      hdr[1][7:0] = MSG_DEASSERT_INTA + 8'(desc.intx_pin);
    end else begin
      hdr = switch_cpl_header(desc.cpl_info, desc.synth_status, own_id);
    end
    return hdr;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Take one job a cycle while the walk queue has room
  assign jobs_held = (JOB_COUNT_W + 1)'(walk_count) + (JOB_COUNT_W + 1)'(stage_valid_q[0]) +
      (JOB_COUNT_W + 1)'(stage_valid_q[1]);
  assign job_room = jobs_held < (JOB_COUNT_W + 1)'(JOB_LIMIT);
  assign transfer_waiting = queue_ingress_xfer_valid && transfer_room;
  assign release_waiting = queue_ingress_free_valid || drop_valid;

  // Alternate transfers with releases, and queue releases with drops
  assign pick_transfer = transfer_waiting && (transfer_turn_q || !release_waiting);
  assign pick_queue_release = !pick_transfer && queue_ingress_free_valid &&
      (queue_release_turn_q || !drop_valid);
  assign job_take = job_room && (transfer_waiting || release_waiting);
  assign transfer_take = job_room && pick_transfer;
  assign ingress_queue_xfer_ready = job_room && transfer_room &&
      (transfer_turn_q || !release_waiting);
  assign ingress_queue_free_ready = job_room && !pick_transfer &&
      (queue_release_turn_q || !drop_valid);
  assign drop_ready = job_room && !pick_transfer && !pick_queue_release;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      transfer_turn_q <= 1'b1;
      queue_release_turn_q <= 1'b1;
    end else if (job_take) begin
      transfer_turn_q <= !pick_transfer;
      if (!pick_transfer) begin
        queue_release_turn_q <= !pick_queue_release;
      end
    end
  end

  always_comb begin
    job_in = '0;
    if (pick_transfer) begin
      job_in.transfer = 1'b1;
      job_in.release_storage = queue_ingress_xfer_desc.route != ROUTE_BROADCAST &&
          !queue_ingress_xfer_desc.synthesized;
      job_in.desc = queue_ingress_xfer_desc;
    end else if (pick_queue_release) begin
      job_in.release_storage = 1'b1;
      job_in.desc = queue_ingress_free_desc;
    end else begin
      job_in.release_storage = 1'b1;
      job_in.internal = 1'b1;
      job_in.desc.hdr_index = drop_hdr_index;
      job_in.desc.group_index = drop_group_index;
    end
  end

  // Read the header and its start details
  assign job_bank  = hdr_index_bank(job_in.desc.hdr_index);
  assign job_reads = job_take && !job_in.desc.synthesized;

  always_comb begin
    reader_hdr_read = '0;
    reader_hdr_read[job_bank] = job_reads && job_in.transfer;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reader_hdr_read_q <= '0;
      reader_start_read_q <= '0;
      stage_valid_q <= '0;
    end else begin
      reader_hdr_read_q <= reader_hdr_read;
      reader_start_read_q <= '0;
      reader_start_read_q[job_bank] <= job_reads;
      stage_valid_q[0] <= job_take;
      stage_valid_q[1] <= stage_valid_q[0] && (!stage_job_q[0].transfer || transfer_accept);
    end
  end

  always_ff @(posedge clk) begin
    if (job_take) begin
      reader_hdr_row_q <= hdr_index_row(job_in.desc.hdr_index);
      reader_start_row_q[job_bank] <= hdr_index_row(job_in.desc.hdr_index);
    end
    stage_job_q[0] <= job_in;
    stage_job_q[1] <= stage_job_q[0];
  end

  // Pick up the header and start details two cycles later
  assign start_valid = stage_valid_q[1];
  assign start_job   = stage_job_q[1];
  assign start_bank  = hdr_index_bank(start_job.desc.hdr_index);

  always_comb begin
    start_hdr = '0;
    start_info = '0;
    start_expected = '0;
    if (start_job.desc.synthesized) begin
      start_hdr = synthesized_hdr(start_job.desc, bridge_id);
    end else begin
      start_hdr = hdr_read_data[start_bank];
      start_info = store_reader_start_info[start_bank];
      start_expected = granule_count_t'((start_job.desc.payload_dw + 11'd3) >> 2);
    end
  end

endmodule
