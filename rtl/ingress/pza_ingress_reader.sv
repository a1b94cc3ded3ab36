// Receive buffer reader

module pza_ingress_reader
  import pza_pkg::*;
  import pza_ingress_pkg::*;
#(
    parameter int unsigned SLOT = 0,
    parameter int unsigned QUADS = 4,
    localparam int unsigned HEADERS = QUADS * RX_HDR_ROWS * RX_HDR_BANKS,
    localparam int unsigned GROUP_ROWS = QUADS * RX_GROUP_ROWS,
    localparam int unsigned WRITE_QUEUE = 4
) (
    input logic clk,
    input logic rst_n,

    // Transfers of accepted bookings
    input  logic  queue_ingress_xfer_valid,
    input  desc_t queue_ingress_xfer_desc,
    output logic  ingress_queue_xfer_ready,
    output logic  ingress_queue_xfer_lead,

    // Storage released by the ordering queues and by the check stage
    input logic queue_ingress_free_valid,
    input desc_t queue_ingress_free_desc,
    output logic ingress_queue_free_ready,
    input logic check_reader_free_valid,
    input hdr_index_t check_reader_free_hdr_index,
    input group_index_t check_reader_free_group_index,

    // Bridge IDs and this port's trained bandwidth
    input route_table_t cfg_route_table,
    input bandwidth_t   source_bandwidth,

    // Write side state
    input end_status_t [2**$clog2(HEADERS)-1:0] store_end_status,
    input logic [RX_HDR_BANKS-1:0] store_status_write,
    input logic [RX_HDR_BANKS-1:0][$clog2(HEADERS)-4:0] store_status_row,
    input end_status_t [RX_HDR_BANKS-1:0] store_status_next,
    input logic store_open_valid,
    input hdr_index_t store_open_index,
    input granule_count_t store_open_placed,
    input group_index_t store_active_row,
    input group_row_t store_active_entries,
    input logic [WRITE_QUEUE-1:0] store_pending_valid,
    input group_write_t [WRITE_QUEUE-1:0] store_pending,
    input logic store_group_write_q5,
    input group_index_t store_group_index_q5,
    input group_index_t store_link_next_q5,

    // Start details and final counts per header bank
    output logic [RX_HDR_BANKS-1:0] reader_start_read_q,
    output hdr_row_t [RX_HDR_BANKS-1:0] reader_start_row_q,
    input start_info_t [RX_HDR_BANKS-1:0] store_reader_start_info,
    output logic [RX_HDR_BANKS-1:0] reader_count_read_q,
    output hdr_row_t [RX_HDR_BANKS-1:0] reader_count_row_q,
    input granule_count_t [RX_HDR_BANKS-1:0] store_reader_count,

    // Bank reads
    output logic [RX_HDR_BANKS-1:0] reader_hdr_read,
    output logic [RX_HDR_BANKS-1:0] reader_hdr_read_q,
    output hdr_row_t reader_hdr_row_q,
    input tlp_hdr_t [RX_HDR_BANKS-1:0] hdr_read_data,
    output logic reader_group_read_q,
    output group_index_t reader_group_index_q,
    input logic [RX_GROUP_BITS-1:0] group_read_data,
    output logic [SUB_BANKS-1:0] reader_payload_read_q,
    output granule_addr_t [SUB_BANKS-1:0] reader_payload_addr_q,
    input logic [SUB_BANKS-1:0][RX_GRANULE_BITS-1:0] payload_read_data,

    // Storage returned to the free lists
    output logic reader_hdr_free_valid,
    output hdr_index_t reader_hdr_free_index,
    output logic [SUB_BANKS-1:0] reader_granule_free_valid,
    output granule_addr_t [SUB_BANKS-1:0] reader_granule_free_addr,
    output logic reader_group_free_valid,
    output group_index_t reader_group_free_index,

    // Credits returned
    output logic reader_release_valid,
    output tlp_class_e reader_release_class,
    output granule_count_t reader_release_credits,

    // Crossbar input
    output logic ingress_xbar_valid,
    output logic [MAX_BITS-1:0] ingress_xbar_data,
    output logic ingress_xbar_first,
    output logic ingress_xbar_last,
    output logic ingress_xbar_bad_end,
    output xbar_side_t ingress_xbar_side,
    input logic xbar_ingress_ready,
    input logic xbar_ingress_discard,

    // Takes of bookings
    output xbar_take_t ingress_xbar_take,
    input logic xbar_ingress_take_accept,
    input xbar_pending_t [NUM_PORTS-1:0] xbar_ingress_pending,

    // Non-posted requests discarded at a down output
    output logic  ingress_queue_ur_valid,
    output desc_t ingress_queue_ur_desc,
    input  logic  queue_ingress_ur_ready,

    // Activity of this cycle
    output reader_state_e ingress_reader_state
);

  // Bookings are split between the queue hand-over and the reader. Two walk
  // entries beyond the reader's bookings keep releases moving past a full list.
  localparam int unsigned READER_BOOKINGS = slot_bookings(SLOT) - handover_bookings(SLOT);
  localparam int unsigned JOBS = READER_BOOKINGS + 2;
  localparam int unsigned JOB_W = $clog2(JOBS);
  localparam int unsigned JOB_COUNT_W = $clog2(JOBS + 1);
  localparam int unsigned HEADER_INDEX_W = $clog2(HEADERS);
  localparam int unsigned RELEASE_QUEUE = 2 ** HEADER_INDEX_W;

  // Job in the walk queue
  typedef struct packed {
    reader_job_t job;
    tlp_hdr_t hdr;
    logic [SUB_BANK_W-1:0] first_bank;
    tlp_class_e tlp_class;
    granule_count_t credits;
    granule_count_t expected;
    granule_count_t actual;
    logic actual_valid;
    logic count_asked;
    logic started;
    logic skipped;
    end_status_t status;
  } walk_t;

  // Walk queue occupancy
  walk_t [JOBS-1:0] walk_q;
  logic [JOB_W-1:0] walk_tail_q;
  logic [JOB_W-1:0] walk_fetch_q;
  logic [JOB_W-1:0] walk_head_q;
  logic [JOB_COUNT_W-1:0] walk_count_q;
  logic [JOB_COUNT_W-1:0] fetch_pending_q;
  logic walk_push;
  logic walk_pop;
  logic fetch_next_job;
  logic transfer_take;
  logic take_candidate;
  desc_t take_desc;
  logic take_allowed;
  logic take_accepted;
  logic job_take;
  // Only the index and kind of a taken job are used here
  /* verilator lint_off UNUSEDSIGNAL */
  reader_job_t taken_job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] take_count_q;

  // Queue the storage of TLPs dropped at the check stage. It holds every
  // header, so the check stage never waits for it.
  typedef struct packed {
    hdr_index_t   hdr_index;
    group_index_t group_index;
  } drop_t;

  drop_t drop_push;
  drop_t drop_head;
  logic  drop_valid;
  logic  drop_ready;
  // The queue holds every header, so it never refuses a push
  /* verilator lint_off UNUSEDSIGNAL */
  logic  drop_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign drop_push = '{
          hdr_index: check_reader_free_hdr_index,
          group_index: check_reader_free_group_index
      };

  pza_fifo_ram #(
      .WIDTH($bits(drop_t)),
      .DEPTH(RELEASE_QUEUE)
  ) u_drops (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(check_reader_free_valid),
      .push_ready(drop_push_ready),
      .push_data (drop_push),
      .pop_valid (drop_valid),
      .pop_ready (drop_ready),
      .pop_data  (drop_head)
  );

  // Count broadcast copies handed over and not yet read. The queue sends a
  // broadcast's release once every copy is handed over, but the copies are
  // taken out of order among the releases. Hold the release until every copy
  // has left stage A, so that no copy reads its header or granules after they
  // are freed.
  localparam int unsigned COPY_COUNT_W = $clog2(READER_BOOKINGS + 1);
  logic [COPY_COUNT_W-1:0] copies_reading_q;
  logic copy_handover;
  logic copy_read;
  logic release_held;
  logic start_free_valid;
  logic start_free_ready;

  assign release_held = queue_ingress_free_desc.route == ROUTE_BROADCAST && copies_reading_q != '0;
  assign start_free_valid = queue_ingress_free_valid && !release_held;
  assign ingress_queue_free_ready = start_free_ready && !release_held;

  // Take jobs and read their headers
  reader_job_t start_job;
  tlp_hdr_t start_hdr;
  start_info_t start_info;
  granule_count_t start_expected;

  pza_ingress_reader_start #(
      .SLOT     (SLOT),
      .JOB_LIMIT(JOBS)
  ) u_start (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .queue_ingress_xfer_valid(take_candidate),
      .queue_ingress_xfer_desc (take_desc),
      .ingress_queue_xfer_ready(take_allowed),
      .transfer_room           (1'b1),
      .transfer_accept         (take_accepted),
      .queue_ingress_free_valid(start_free_valid),
      .queue_ingress_free_desc (queue_ingress_free_desc),
      .ingress_queue_free_ready(start_free_ready),
      .drop_valid              (drop_valid),
      .drop_hdr_index          (drop_head.hdr_index),
      .drop_group_index        (drop_head.group_index),
      .drop_ready              (drop_ready),
      .transfer_take           (transfer_take),
      .job_take                (job_take),
      .job_in                  (taken_job),
      .walk_count              (walk_count_q),
      .cfg_route_table         (cfg_route_table),
      .reader_hdr_read         (reader_hdr_read),
      .reader_hdr_read_q       (reader_hdr_read_q),
      .reader_hdr_row_q        (reader_hdr_row_q),
      .hdr_read_data           (hdr_read_data),
      .reader_start_read_q     (reader_start_read_q),
      .reader_start_row_q      (reader_start_row_q),
      .store_reader_start_info (store_reader_start_info),
      .start_valid             (walk_push),
      .start_job               (start_job),
      .start_hdr               (start_hdr),
      .start_info              (start_info),
      .start_expected          (start_expected)
  );

  walk_t walk_in;
  logic start_fetched_q;
  logic start_skipped_q;
  end_status_t start_status;

  always_comb begin
    walk_in = '0;
    walk_in.job = start_job;
    walk_in.hdr = start_hdr;
    walk_in.first_bank = start_info.first_bank;
    walk_in.tlp_class = start_info.tlp_class;
    walk_in.credits = start_info.credits;
    walk_in.expected = start_expected;
    walk_in.actual = store_reader_count[hdr_index_bank(start_job.desc.hdr_index)];
    walk_in.actual_valid = take_count_q[1];
    walk_in.count_asked = take_count_q[1];
    walk_in.started = start_fetched_q;
    walk_in.skipped = start_skipped_q;
    walk_in.status = start_status;
  end

  // End status of the fetch and head jobs
  // Each stage looks at the fields of its own job only
  /* verilator lint_off UNUSEDSIGNAL */
  walk_t fetch_job;
  walk_t head_job;
  end_status_t fetch_status;
  end_status_t head_status;
  logic fetch_valid;
  logic head_valid;

  // Select an entry with a mux over the entries that exist, because the
  // walk queue need not be a power of two deep
  function automatic walk_t walk_entry(walk_t [JOBS-1:0] queue, logic [JOB_W-1:0] index);
    walk_t entry_data;
    entry_data = '0;
    for (int unsigned entry = 0; entry < JOBS; entry++) begin
      if (index == JOB_W'(entry)) entry_data = queue[entry];
    end
    return entry_data;
  endfunction

  assign fetch_job = walk_entry(walk_q, walk_fetch_q);
  assign head_job = walk_entry(walk_q, walk_head_q);
  assign fetch_valid = (fetch_pending_q != '0);
  assign head_valid = (walk_count_q != '0);
  // Pad the end status to the whole index range, so an index never reads outside it
  end_status_t [2**HEADER_INDEX_W-1:0] end_status;

  assign end_status   = (2 ** HEADER_INDEX_W * $bits(end_status_t))'(store_end_status);

  assign fetch_status = fetch_job.status;
  assign head_status  = head_job.status;

  function automatic logic status_bad(end_status_t status);
    return status.done && !(status.link_good && status.length_ok && !status.overflow);
  endfunction

  // Ask for the final granule count once a dropped or bad TLP has ended
  logic count_wanted;
  logic count_ask;
  logic [JOB_W-1:0] count_ask_job;
  logic [1:0] count_stage_valid_q;
  logic [1:0][JOB_W-1:0] count_stage_job_q;

  walk_t count_job;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    count_wanted  = 1'b0;
    count_ask_job = walk_fetch_q;
    if (head_valid && !head_job.job.desc.synthesized && !head_job.count_asked &&
        head_status.done && (!head_job.job.transfer || status_bad(
            head_status
        ))) begin
      count_wanted  = 1'b1;
      count_ask_job = walk_head_q;
    end else if (fetch_valid && !fetch_job.job.desc.synthesized && !fetch_job.count_asked &&
                 fetch_status.done && (!fetch_job.job.transfer || status_bad(
            fetch_status
        ))) begin
      count_wanted = 1'b1;
    end
    count_job = walk_entry(walk_q, count_ask_job);
  end

  // Read the count of a release whose TLP has ended as the release is taken,
  // so the count lands with its walk entry. It goes first, and a count wanted
  // by the walk waits a cycle.
  logic taken_done;
  logic take_count;

  assign taken_done = end_status[HEADER_INDEX_W'(taken_job.desc.hdr_index)].done;
  assign take_count = job_take && !taken_job.transfer && !taken_job.desc.synthesized && taken_done;
  assign count_ask  = count_wanted && !take_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reader_count_read_q <= '0;
      count_stage_valid_q <= '0;
      take_count_q <= '0;
    end else begin
      reader_count_read_q <= '0;
      if (take_count) begin
        reader_count_read_q[hdr_index_bank(taken_job.desc.hdr_index)] <= 1'b1;
      end else begin
        reader_count_read_q[hdr_index_bank(count_job.job.desc.hdr_index)] <= count_ask;
      end
      count_stage_valid_q <= {count_stage_valid_q[0], count_ask};
      take_count_q <= {take_count_q[0], take_count};
    end
  end

  always_ff @(posedge clk) begin
    if (take_count) begin
      reader_count_row_q[hdr_index_bank(taken_job.desc.hdr_index)] <=
          hdr_index_row(taken_job.desc.hdr_index);
    end else if (count_ask) begin
      reader_count_row_q[hdr_index_bank(count_job.job.desc.hdr_index)] <=
          hdr_index_row(count_job.job.desc.hdr_index);
    end
    count_stage_job_q <= {count_stage_job_q[0], count_ask_job};
  end

  // Look up the end status of a job a cycle before it is pushed, and take a
  // status written in that cycle from the store. The lookup does not fit in
  // the cycle of the push, which also issues the job's first group row.
  hdr_index_t stage_index_q;
  end_status_t start_held_q;
  end_status_t start_next_q;
  logic start_update_q;

  // The status table is laid out row above bank, so the low index bits are the bank
  function automatic logic status_written(logic [RX_HDR_BANKS-1:0] write,
                                          logic [RX_HDR_BANKS-1:0][HEADER_INDEX_W-4:0] row,
                                          logic [HEADER_INDEX_W-1:0] index);
    return write[index[2:0]] && (row[index[2:0]] == index[HEADER_INDEX_W-1:3]);
  endfunction

  always_ff @(posedge clk) begin
    stage_index_q <= taken_job.desc.hdr_index;
    start_held_q <= end_status[HEADER_INDEX_W'(stage_index_q)];
    start_next_q <= store_status_next[hdr_index_bank(stage_index_q)];
    start_update_q <= status_written(
        store_status_write, store_status_row, HEADER_INDEX_W'(stage_index_q)
    );
  end

  // Fetch a job entering an empty fetch stage in the cycle it is pushed
  logic target_bypass;
  logic target_valid;
  // The fetch uses only the row fields of its job
  /* verilator lint_off UNUSEDSIGNAL */
  walk_t target_job;
  /* verilator lint_on UNUSEDSIGNAL */
  end_status_t target_status;

  assign start_status = start_update_q ? start_next_q : start_held_q;
  assign target_bypass = (fetch_pending_q == '0);
  assign target_valid = fetch_valid || walk_push;
  assign target_job = target_bypass ? walk_in : fetch_job;
  assign target_status = target_bypass ? start_status : fetch_status;

  // Granules the fetch may use
  logic fetch_known;
  granule_count_t fetch_granules;
  logic fetch_aborted;

  always_comb begin
    fetch_aborted = target_job.job.transfer && status_bad(target_status);
    if (target_job.job.desc.synthesized) begin
      fetch_known = 1'b1;
      fetch_granules = '0;
    end else if (!target_job.job.transfer || fetch_aborted) begin
      fetch_known = target_job.actual_valid;
      fetch_granules = target_job.actual;
    end else begin
      fetch_known = 1'b1;
      fetch_granules = target_job.expected;
    end
  end

  // Fetch the first group row of a stored transfer ahead of its walk entry, in
  // the cycle after it is taken, once its take is known to be accepted. Every
  // older job must have all its rows fetched by then, because rows reach stage
  // A in job order.
  logic stage_valid_q;
  logic stage_rows_q;
  logic stage_many_rows_q;
  group_index_t stage_group_index_q;
  end_status_t stage_status;
  logic early_skip;
  logic fetch_free;
  logic fetch_clear;
  logic stage_early;
  logic early_issue;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q   <= 1'b0;
      start_fetched_q <= 1'b0;
      start_skipped_q <= 1'b0;
    end else begin
      stage_valid_q   <= job_take;
      start_fetched_q <= stage_early && early_issue;
      start_skipped_q <= stage_early && early_issue && early_skip;
    end
  end

  always_ff @(posedge clk) begin
    if (job_take) begin
      stage_rows_q <= transfer_take && !take_desc.synthesized && take_desc.payload_dw != '0;
      stage_many_rows_q <= take_desc.payload_dw > 11'd32;
      stage_group_index_q <= take_desc.group_index;
    end
  end

  assign stage_status = end_status[HEADER_INDEX_W'(stage_index_q)];
  assign fetch_clear = fetch_free &&
      (fetch_pending_q == '0 || (fetch_pending_q == JOB_COUNT_W'(1) && !walk_push));
  assign stage_early = fetch_clear && stage_valid_q && stage_rows_q && take_accepted &&
      stage_status.done && !status_bad(
      stage_status
  );

  // Stage F: fetch group rows in order, one per cycle
  logic [1:0] row_pop_count;
  logic [2:0] row_fifo_count_q;
  group_index_t [1:0] row_head_index;
  group_row_t [1:0] row_head_entries;
  logic [1:0] row_head_complete;
  logic [1:0] row_free_valid;
  group_index_t [1:0] row_free_index;

  pza_ingress_reader_fetch #(
      .GROUP_ROWS (GROUP_ROWS),
      .WRITE_QUEUE(WRITE_QUEUE)
  ) u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .fetch_valid(target_valid),
      .fetch_known(fetch_known),
      .fetch_granules(fetch_granules),
      .fetch_done(target_status.done),
      .fetch_transfer(target_job.job.transfer),
      .fetch_hdr_index(target_job.job.desc.hdr_index),
      .fetch_group_index(target_job.job.desc.group_index),
      .fetch_first_bank(target_job.first_bank),
      .fetch_expected(target_job.expected),
      .fetch_started(target_job.started),
      .fetch_skipped(target_job.skipped),
      .fetch_next_job(fetch_next_job),
      .fetch_free(fetch_free),
      .early_valid(stage_early),
      .early_group_index(stage_group_index_q),
      .early_many_rows(stage_many_rows_q),
      .early_issue(early_issue),
      .early_skip(early_skip),
      .row_free_valid(row_free_valid),
      .row_free_index(row_free_index),
      .store_open_valid(store_open_valid),
      .store_open_index(store_open_index),
      .store_open_placed(store_open_placed),
      .store_active_row(store_active_row),
      .store_active_entries(store_active_entries),
      .store_pending_valid(store_pending_valid),
      .store_pending(store_pending),
      .store_group_write_q5(store_group_write_q5),
      .store_group_index_q5(store_group_index_q5),
      .store_link_next_q5(store_link_next_q5),
      .reader_group_read_q(reader_group_read_q),
      .reader_group_index_q(reader_group_index_q),
      .group_read_data(group_read_data),
      .row_pop_count(row_pop_count),
      .row_count(row_fifo_count_q),
      .row_head_index(row_head_index),
      .row_head_entries(row_head_entries),
      .row_head_complete(row_head_complete)
  );

  // Stage A: one crossbar row or one free step per cycle
  logic output_room;
  logic output_moved_last;
  logic step_output;
  logic step_free;
  logic step_abort;
  logic step_header_only;
  logic job_done;
  logic head_bad;
  logic head_sent_q;
  logic release_now;
  granule_count_t head_granules;
  granule_count_t out_index_q;
  logic [GRANULE_COUNT_W+1:0] out_start;
  logic last_output;
  logic lo_needed;
  group_index_t hi_index;
  group_index_t lo_index;
  logic [SUB_BANKS-1:0] granule_used;
  granule_addr_t [SUB_BANKS-1:0] granule_address;

  pza_ingress_reader_step u_step (
      .clk                 (clk),
      .rst_n               (rst_n),
      .head_valid          (head_valid),
      .head_is_transfer    (head_job.job.transfer),
      .head_synthesized    (head_job.job.desc.synthesized),
      .head_release_storage(head_job.job.release_storage),
      .head_group_index    (head_job.job.desc.group_index),
      .head_first_bank     (head_job.first_bank),
      .head_expected       (head_job.expected),
      .head_actual         (head_job.actual),
      .head_actual_valid   (head_job.actual_valid),
      .head_done           (head_status.done),
      .head_status_bad     (status_bad(head_status)),
      .row_count           (row_fifo_count_q),
      .row_head_index      (row_head_index),
      .row_head_entries    (row_head_entries),
      .row_head_complete   (row_head_complete),
      .row_pop_count       (row_pop_count),
      .row_free_valid      (row_free_valid),
      .row_free_index      (row_free_index),
      .output_room         (output_room),
      .step_output         (step_output),
      .step_free           (step_free),
      .step_abort          (step_abort),
      .step_header_only    (step_header_only),
      .job_done            (job_done),
      .head_bad            (head_bad),
      .head_sent_q         (head_sent_q),
      .head_granules       (head_granules),
      .out_index_q         (out_index_q),
      .out_start           (out_start),
      .last_output         (last_output),
      .lo_needed           (lo_needed),
      .hi_index            (hi_index),
      .lo_index            (lo_index),
      .granule_used        (granule_used),
      .granule_address     (granule_address)
  );

  assign release_now = head_job.job.release_storage;
  assign walk_pop = job_done;

  // Count a copy read once its last step has left stage A
  assign copy_handover = queue_ingress_xfer_valid && ingress_queue_xfer_ready &&
      queue_ingress_xfer_desc.route == ROUTE_BROADCAST;
  assign copy_read = job_done && head_job.job.transfer &&
      head_job.job.desc.route == ROUTE_BROADCAST;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copies_reading_q <= '0;
    end else if (copy_handover != copy_read) begin
      copies_reading_q <= copies_reading_q + COPY_COUNT_W'(copy_handover) -
          COPY_COUNT_W'(copy_read);
    end
  end

  // Read payload of crossbar rows
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reader_payload_read_q <= '0;
    end else begin
      reader_payload_read_q <= step_output ? granule_used : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (step_output) begin
      reader_payload_addr_q <= granule_address;
    end
  end

  // Free granules and rows behind the read
  pza_ingress_reader_release #(
      .GROUP_ROWS(GROUP_ROWS)
  ) u_release (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .step_release             ((step_output || step_free) && release_now),
      .granule_used             (granule_used),
      .granule_address          (granule_address),
      .hi_index                 (hi_index),
      .lo_index                 (lo_index),
      .lo_needed                (lo_needed),
      .last_output              (last_output),
      .first_bank               (head_job.first_bank),
      .granules                 (head_granules),
      .out_index                (out_index_q),
      .out_start                (out_start),
      .reader_granule_free_valid(reader_granule_free_valid),
      .reader_granule_free_addr (reader_granule_free_addr),
      .row_free_valid           (row_free_valid),
      .row_free_index           (row_free_index),
      .reader_group_free_valid  (reader_group_free_valid),
      .reader_group_free_index  (reader_group_free_index)
  );

  // Return the header and the credits at the end of the job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reader_hdr_free_valid <= 1'b0;
      reader_release_valid  <= 1'b0;
    end else begin
      reader_hdr_free_valid <= job_done && release_now;
      reader_release_valid  <= job_done && release_now && head_status.link_good;
    end
  end

  always_ff @(posedge clk) begin
    reader_hdr_free_index  <= head_job.job.desc.hdr_index;
    reader_release_class   <= head_job.tlp_class;
    reader_release_credits <= head_job.credits;
  end

  // Walk queue bookkeeping
  function automatic logic [JOB_W-1:0] next_job(logic [JOB_W-1:0] entry);
    return (entry == JOB_W'(JOBS - 1)) ? '0 : entry + 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_tail_q <= '0;
      walk_fetch_q <= '0;
      walk_head_q <= '0;
      walk_count_q <= '0;
      fetch_pending_q <= '0;
    end else begin
      if (walk_push) begin
        walk_tail_q <= next_job(walk_tail_q);
      end
      if (fetch_next_job) begin
        walk_fetch_q <= next_job(walk_fetch_q);
      end
      if (walk_pop) begin
        walk_head_q <= next_job(walk_head_q);
      end
      walk_count_q <= walk_count_q + JOB_COUNT_W'(walk_push) - JOB_COUNT_W'(walk_pop);
      fetch_pending_q <= fetch_pending_q + JOB_COUNT_W'(walk_push) - JOB_COUNT_W'(fetch_next_job);
    end
  end

  // Final counts land on their own entry; the count's bank is the job's header bank
  granule_count_t count_arrival;

  always_comb begin
    count_arrival = '0;
    for (int unsigned entry = 0; entry < JOBS; entry++) begin
      if (count_stage_job_q[1] == JOB_W'(entry)) begin
        count_arrival = store_reader_count[hdr_index_bank(walk_q[entry].job.desc.hdr_index)];
      end
    end
  end

  // Each entry keeps its own copy of the end status, so the fetch and stage A
  // never select from the whole table
  for (genvar entry = 0; entry < JOBS; entry++) begin : g_walk
    always_ff @(posedge clk) begin
      if (walk_push && walk_tail_q == JOB_W'(entry)) begin
        walk_q[entry] <= walk_in;
        if (status_written(
                store_status_write, store_status_row, HEADER_INDEX_W'(walk_in.job.desc.hdr_index)
            )) begin
          walk_q[entry].status <= store_status_next[hdr_index_bank(walk_in.job.desc.hdr_index)];
        end
      end else begin
        if (status_written(
                store_status_write,
                store_status_row,
                HEADER_INDEX_W'(walk_q[entry].job.desc.hdr_index)
            )) begin
          walk_q[entry].status <=
              store_status_next[hdr_index_bank(walk_q[entry].job.desc.hdr_index)];
        end
        if (count_ask && count_ask_job == JOB_W'(entry)) begin
          walk_q[entry].count_asked <= 1'b1;
        end
        if (count_stage_valid_q[1] && count_stage_job_q[1] == JOB_W'(entry)) begin
          walk_q[entry].actual <= count_arrival;
          walk_q[entry].actual_valid <= 1'b1;
        end
      end
    end
  end

  // Stage D: rows wait for the crossbar behind the payload read
  xbar_side_t step_side;

  always_comb begin
    step_side = '0;
    step_side.hdr = head_job.hdr;
    step_side.source = port_t'(SLOT);
    step_side.payload_dw = head_job.job.desc.payload_dw;
    step_side.convert_type0 = head_job.job.desc.convert_type0;
    step_side.intx_op = head_job.job.desc.intx_op;
    step_side.intx_pin = head_job.job.desc.intx_pin;
  end

  pza_ingress_reader_output u_output (
      .clk(clk),
      .rst_n(rst_n),
      .step_valid(step_output || step_abort || step_header_only),
      .step_first(!head_sent_q),
      .step_last(step_abort || step_header_only || (step_output && last_output)),
      .step_bad_end(step_abort || ((step_output && last_output) || step_header_only) && head_bad),
      .step_first_bank(head_job.first_bank),
      .step_side(step_side),
      .step_answer(head_job.job.transfer && head_job.job.desc.tlp_class == CLASS_NP &&
                   !head_job.job.desc.synthesized),
      .step_desc(head_job.job.desc),
      .output_room(output_room),
      .output_moved_last(output_moved_last),
      .payload_read_data(payload_read_data),
      .ingress_xbar_valid(ingress_xbar_valid),
      .ingress_xbar_data(ingress_xbar_data),
      .ingress_xbar_first(ingress_xbar_first),
      .ingress_xbar_last(ingress_xbar_last),
      .ingress_xbar_bad_end(ingress_xbar_bad_end),
      .ingress_xbar_side(ingress_xbar_side),
      .xbar_ingress_ready(xbar_ingress_ready),
      .xbar_ingress_discard(xbar_ingress_discard),
      .ingress_queue_ur_valid(ingress_queue_ur_valid),
      .ingress_queue_ur_desc(ingress_queue_ur_desc),
      .queue_ingress_ur_ready(queue_ingress_ur_ready)
  );

  // Keep bookings per egress and take them toward their outputs
  logic row_move;
  logic bookings_waiting;
  logic takes_ahead;

  pza_ingress_reader_take #(
      .SLOT          (SLOT),
      .HEADER_INDEX_W(HEADER_INDEX_W)
  ) u_take (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .queue_ingress_xfer_valid(queue_ingress_xfer_valid),
      .queue_ingress_xfer_desc (queue_ingress_xfer_desc),
      .ingress_queue_xfer_ready(ingress_queue_xfer_ready),
      .ingress_queue_xfer_lead (ingress_queue_xfer_lead),
      .end_status              (end_status),
      .source_bandwidth        (source_bandwidth),
      .ingress_xbar_take       (ingress_xbar_take),
      .xbar_ingress_take_accept(xbar_ingress_take_accept),
      .xbar_ingress_pending    (xbar_ingress_pending),
      .row_move                (row_move),
      .output_moved_last       (output_moved_last),
      .take_candidate          (take_candidate),
      .take_desc               (take_desc),
      .take_allowed            (take_allowed),
      .take_accepted           (take_accepted),
      .bookings_waiting        (bookings_waiting),
      .takes_ahead             (takes_ahead)
  );

  // Report this cycle's activity
  logic release_step;
  logic work_inside;

  assign row_move = ingress_xbar_valid && xbar_ingress_ready;
  assign release_step = step_free || (job_done && !head_job.job.transfer);
  assign work_inside = takes_ahead || head_valid || drop_valid || queue_ingress_free_valid;

  always_comb begin
    if (row_move) begin
      ingress_reader_state = READER_CROSSING;
    end else if (release_step) begin
      ingress_reader_state = READER_RELEASING;
    end else if (ingress_xbar_valid || (bookings_waiting && !work_inside)) begin
      ingress_reader_state = READER_WAIT_OUTPUT;
    end else if (work_inside || bookings_waiting) begin
      ingress_reader_state = READER_WAIT_INSIDE;
    end else begin
      ingress_reader_state = READER_IDLE;
    end
  end

endmodule
