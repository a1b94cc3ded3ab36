// Non-posted tracker of one downstream port

module pza_hotplug_tracker
  import pza_pkg::*;
  import pza_hotplug_pkg::*;
#(
    parameter int unsigned ENTRIES = TRACKER_ENTRIES,
    parameter int unsigned GROUP_SIZE = TRACKER_GROUP,
    localparam int unsigned IndexWidth = $clog2(ENTRIES),
    localparam int unsigned CountWidth = IndexWidth + 1
) (
    input logic clk,
    input logic rst_n,

    // Requests reaching the egress
    input logic alloc_valid,
    input cpl_info_t alloc_info,
    input port_t alloc_source,
    input logic release_valid,
    output logic [CountWidth-1:0] free_count,

    // Completions that passed the data link checks
    input logic cpl_valid,
    input logic [15:0] cpl_requester_id,
    input logic [9:0] cpl_tag,
    input logic cpl_last,
    input logic [11:0] cpl_owed_bytes,
    input logic [6:0] cpl_owed_address,

    // Down handling and age-out controls
    input logic sweep,
    input logic upstream_discard,
    input logic [15:0] timeout,
    input logic [EPOCH_W-1:0] epoch,
    input logic [15:0] completer_id,

    // Completer-abort answers toward the ordering queues
    output logic answer_valid,
    output cpl_gen_t answer,
    input logic answer_ready,

    // Events and state
    output logic answer_sent,
    output logic age_out,
    output logic lookup_idle,
    output logic empty,
    output logic sweep_done,
    output logic upstream_pending
);

  localparam int unsigned PrefetchDepth = 4;
  localparam int unsigned AnswerDepth = 4;

  // Registered requests and completions
  logic [EPOCH_W-1:0] epoch_q;
  logic alloc_valid_q1;
  cpl_info_t alloc_info_q1;
  port_t alloc_source_q1;
  logic alloc_valid_q2;
  logic release_valid_q1;
  logic lookup_valid_q1;
  logic [TRACKER_KEY_W-1:0] lookup_key_q1;
  logic lookup_last_q1;
  logic lookup_last_q2;
  logic lookup_last_q3;
  logic lookup_last_q4;
  owed_t lookup_owed_q1;
  owed_t lookup_owed_q2;
  owed_t lookup_owed_q3;
  owed_t lookup_owed_q4;

  // Entry table
  logic [ENTRIES-1:0] entry_valid_q;
  logic [ENTRIES-1:0] entry_busy_q;
  logic [ENTRIES-1:0] entry_upstream_q;
  logic [ENTRIES-1:0][TRACKER_KEY_W-1:0] entry_key_q;
  logic [ENTRIES-1:0] entry_freeing;
  logic [ENTRIES-1:0] entry_alloc;
  logic [ENTRIES-1:0] entry_pick;
  logic [IndexWidth-1:0] last_alloc_index_q;
  logic last_alloc_live_q;

  // Free-entry prefetch
  logic pick_enable;
  logic pick_valid;
  logic [IndexWidth-1:0] pick_index;
  logic prefetch_valid;
  logic [IndexWidth-1:0] alloc_index;
  logic alloc_take;

  // Completion lookup
  logic found_valid;
  logic [IndexWidth-1:0] found_index;
  logic match_busy;

  // Bytes still owed after completions that are not the last
  logic owed_update;
  logic [ENTRIES-1:0] entry_owed_set;
  logic [ENTRIES-1:0] entry_owed_q;
  logic scan_owed_q1;
  owed_t read_owed;

  // Scanner for age-out, upstream discard and the sweep
  logic scan_advance;
  logic [IndexWidth-1:0] scan_index_q;
  logic scan_valid_q1;
  logic [IndexWidth-1:0] scan_index_q1;
  logic scan_stale_q1;
  logic scan_valid_q2;
  logic [IndexWidth-1:0] scan_index_q2;
  logic scan_stale_q2;
  logic [EPOCH_W-1:0] scan_age_q2;
  port_t scan_source_q2;
  cpl_info_t scan_info_q2;
  logic scan_valid_q3;
  logic [IndexWidth-1:0] scan_index_q3;
  logic scan_stale_q3;
  logic scan_aged_q3;
  port_t scan_source_q3;
  cpl_info_t scan_info_q3;
  tracker_payload_t read_payload;
  tracker_payload_t write_payload;
  logic scan_live;

  // Frees of this cycle
  logic free_release;
  logic free_complete;
  logic free_scan;
  logic scan_answer;
  logic scan_age_out;
  logic [1:0] free_number;
  logic [1:0] free_number_q1;
  logic [1:0] free_number_q2;
  logic [CountWidth-1:0] free_count_q;
  logic prefetch_ready_q;

  // Answers
  logic answer_push_ready;
  cpl_gen_t answer_push;
  logic any_valid_q;
  logic any_upstream_q;
  logic sweep_done_q;
  logic answer_sent_q;
  logic age_out_q;

  // Keep a local copy of the epoch for timing. The shared counter drives
  // every tracker, and stamps and ages both use this copy, so ages are exact.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q <= '0;
    end else begin
      epoch_q <= epoch;
    end
  end

  // Register the egress and ingress events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_valid_q1   <= 1'b0;
      alloc_valid_q2   <= 1'b0;
      release_valid_q1 <= 1'b0;
      lookup_valid_q1  <= 1'b0;
    end else begin
      alloc_valid_q1   <= alloc_valid;
      alloc_valid_q2   <= alloc_valid_q1;
      release_valid_q1 <= release_valid;
      lookup_valid_q1  <= cpl_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_info_q1   <= '0;
      alloc_source_q1 <= '0;
    end else if (alloc_valid) begin
      alloc_info_q1   <= alloc_info;
      alloc_source_q1 <= alloc_source;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_key_q1  <= '0;
      lookup_last_q1 <= 1'b0;
      lookup_owed_q1 <= '0;
    end else if (cpl_valid) begin
      lookup_key_q1  <= {cpl_requester_id, cpl_tag};
      lookup_last_q1 <= cpl_last;
      lookup_owed_q1 <= '{byte_count: cpl_owed_bytes, lower_address: cpl_owed_address};
    end
  end

  // Carry each completion's fields along the match
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_last_q2 <= 1'b0;
      lookup_last_q3 <= 1'b0;
      lookup_last_q4 <= 1'b0;
      lookup_owed_q2 <= '0;
      lookup_owed_q3 <= '0;
      lookup_owed_q4 <= '0;
    end else begin
      lookup_last_q2 <= lookup_last_q1;
      lookup_last_q3 <= lookup_last_q2;
      lookup_last_q4 <= lookup_last_q3;
      lookup_owed_q2 <= lookup_owed_q1;
      lookup_owed_q3 <= lookup_owed_q2;
      lookup_owed_q4 <= lookup_owed_q3;
    end
  end

  // Keep free indexes ready for allocation
  pza_hotplug_pick #(
      .ENTRIES(ENTRIES),
      .GROUP_SIZE(GROUP_SIZE)
  ) u_pick (
      .clk(clk),
      .rst_n(rst_n),
      .busy(entry_busy_q),
      .pick_enable(pick_enable),
      .pick_valid(pick_valid),
      .pick_index(pick_index)
  );

  pza_fifo #(
      .WIDTH(IndexWidth),
      .DEPTH(PrefetchDepth)
  ) u_prefetch (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(pick_valid),
      .push_ready(pick_enable),
      .push_data(pick_index),
      .pop_valid(prefetch_valid),
      .pop_ready(alloc_take),
      .pop_data(alloc_index)
  );

  // Drop an allocation that finds no free entry, which the egress never causes
  assign alloc_take = alloc_valid_q1 && prefetch_valid;

  // Find the entry a completion frees
  pza_hotplug_match #(
      .ENTRIES(ENTRIES),
      .GROUP_SIZE(GROUP_SIZE),
      .KEY_W(TRACKER_KEY_W)
  ) u_match (
      .clk(clk),
      .rst_n(rst_n),
      .entry_valid(entry_valid_q),
      .entry_key(entry_key_q),
      .entry_freeing(entry_freeing),
      .lookup_valid(lookup_valid_q1),
      .lookup_key(lookup_key_q1),
      .found_valid(found_valid),
      .found_index(found_index),
      .busy(match_busy)
  );

  // Order the frees of one cycle: release, completion, then the scanner
  assign free_release = release_valid_q1 && last_alloc_live_q && entry_valid_q[last_alloc_index_q];
  assign free_complete = found_valid && lookup_last_q4 && entry_valid_q[found_index]
      && !(free_release && found_index == last_alloc_index_q);
  assign scan_live = scan_advance && scan_valid_q3 && !scan_stale_q3
      && entry_valid_q[scan_index_q3]
      && !(free_release && scan_index_q3 == last_alloc_index_q)
      && !(free_complete && scan_index_q3 == found_index);
  assign scan_answer = scan_live && sweep && !(upstream_discard && entry_upstream_q[scan_index_q3]);
  assign scan_age_out = scan_live && !sweep && !(upstream_discard && entry_upstream_q[scan_index_q3])
      && scan_aged_q3;
  assign free_scan = scan_live && (sweep || (upstream_discard && entry_upstream_q[scan_index_q3])
      || scan_aged_q3);
  assign free_number = 2'(free_release) + 2'(free_complete) + 2'(free_scan);

  always_comb begin
    entry_freeing = '0;
    entry_alloc = '0;
    entry_pick = '0;
    if (free_release) entry_freeing[last_alloc_index_q] = 1'b1;
    if (free_complete) entry_freeing[found_index] = 1'b1;
    if (free_scan) entry_freeing[scan_index_q3] = 1'b1;
    if (alloc_take) entry_alloc[alloc_index] = 1'b1;
    if (pick_valid) entry_pick[pick_index] = 1'b1;
  end

  // Update the entry table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
      entry_busy_q  <= '0;
    end else begin
      entry_valid_q <= (entry_valid_q | entry_alloc) & ~entry_freeing;
      entry_busy_q  <= (entry_busy_q | entry_pick) & ~entry_freeing;
    end
  end

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_key_q[entry] <= '0;
        entry_upstream_q[entry] <= 1'b0;
      end else if (entry_alloc[entry]) begin
        entry_key_q[entry] <= {alloc_info_q1.requester_id, alloc_info_q1.tag};
        entry_upstream_q[entry] <= alloc_source_q1 == port_t'(UPSTREAM_PORT);
      end
    end
  end

  // Remember the entry a release refers to
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_alloc_index_q <= '0;
    end else if (alloc_take) begin
      last_alloc_index_q <= alloc_index;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_alloc_live_q <= 1'b0;
    end else if (alloc_valid_q1 || release_valid_q1) begin
      last_alloc_live_q <= alloc_take;
    end
  end

  // Store the payload of each entry
  assign write_payload = '{stamp: epoch_q, source: alloc_source_q1, info: alloc_info_q1};

  pza_ram_2p #(
      .WIDTH($bits(tracker_payload_t)),
      .DEPTH(ENTRIES)
  ) u_payload (
      .clk(clk),
      .read_enable(scan_advance),
      .read_address(scan_index_q),
      .read_data(read_payload),
      .write_enable(alloc_take),
      .write_address(alloc_index),
      .write_data(write_payload)
  );

  // Note what a read still owes after each completion that is not its last
  assign owed_update = found_valid && !lookup_last_q4 && entry_valid_q[found_index]
      && !entry_freeing[found_index];

  always_comb begin
    entry_owed_set = '0;
    if (owed_update) entry_owed_set[found_index] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_owed_q <= '0;
    end else begin
      entry_owed_q <= (entry_owed_q & ~entry_alloc) | entry_owed_set;
    end
  end

  pza_ram_2p #(
      .WIDTH($bits(owed_t)),
      .DEPTH(ENTRIES)
  ) u_owed (
      .clk(clk),
      .read_enable(scan_advance),
      .read_address(scan_index_q),
      .read_data(read_owed),
      .write_enable(owed_update),
      .write_address(found_index),
      .write_data(lookup_owed_q4)
  );

  // Walk the entries one a cycle, and hold while the answers back up
  assign scan_advance = !sweep || answer_push_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_index_q  <= '0;
      scan_valid_q1 <= 1'b0;
      scan_index_q1 <= '0;
      scan_valid_q2 <= 1'b0;
      scan_index_q2 <= '0;
      scan_valid_q3 <= 1'b0;
      scan_index_q3 <= '0;
    end else if (scan_advance) begin
      scan_index_q  <= scan_index_q + 1'b1;
      scan_valid_q1 <= 1'b1;
      scan_index_q1 <= scan_index_q;
      scan_valid_q2 <= scan_valid_q1;
      scan_index_q2 <= scan_index_q1;
      scan_valid_q3 <= scan_valid_q2;
      scan_index_q3 <= scan_index_q2;
    end
  end

  // An allocation over a scanned entry makes its read stale
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_stale_q1 <= 1'b0;
      scan_stale_q2 <= 1'b0;
      scan_stale_q3 <= 1'b0;
    end else if (scan_advance) begin
      scan_stale_q1 <= alloc_take && alloc_index == scan_index_q;
      scan_stale_q2 <= scan_stale_q1 || (alloc_take && alloc_index == scan_index_q1);
      scan_stale_q3 <= scan_stale_q2 || (alloc_take && alloc_index == scan_index_q2);
    end else begin
      scan_stale_q1 <= scan_stale_q1 || (alloc_take && alloc_index == scan_index_q1);
      scan_stale_q2 <= scan_stale_q2 || (alloc_take && alloc_index == scan_index_q2);
      scan_stale_q3 <= scan_stale_q3 || (alloc_take && alloc_index == scan_index_q3);
    end
  end

  // Sample the owed flag with the RAM read, so both see the same updates
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_owed_q1 <= 1'b0;
    end else if (scan_advance) begin
      scan_owed_q1 <= entry_owed_q[scan_index_q];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_age_q2 <= '0;
      scan_source_q2 <= '0;
      scan_info_q2 <= '0;
    end else if (scan_advance && scan_valid_q1) begin
      scan_age_q2 <= epoch_q - read_payload.stamp;
      scan_source_q2 <= read_payload.source;
      scan_info_q2 <= read_payload.info;
      if (scan_owed_q1) begin
        scan_info_q2.byte_count <= read_owed.byte_count;
        scan_info_q2.lower_address <= read_owed.lower_address;
      end
    end
  end

  // Compare the age in its own stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_aged_q3   <= 1'b0;
      scan_source_q3 <= '0;
      scan_info_q3   <= '0;
    end else if (scan_advance && scan_valid_q2) begin
      scan_aged_q3   <= timeout != '0 && scan_age_q2 > {{(EPOCH_W - 18) {1'b0}}, timeout, 2'b00};
      scan_source_q3 <= scan_source_q2;
      scan_info_q3   <= scan_info_q2;
    end
  end

  // Queue completer-abort answers
  always_comb begin
    answer_push = '0;
    answer_push.egress = scan_source_q3;
    answer_push.status = CPL_CA;
    answer_push.completer_id = completer_id;
    answer_push.info = scan_info_q3;
  end

  pza_fifo #(
      .WIDTH($bits(cpl_gen_t)),
      .DEPTH(AnswerDepth)
  ) u_answer (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(scan_answer),
      .push_ready(answer_push_ready),
      .push_data(answer_push),
      .pop_valid(answer_valid),
      .pop_ready(answer_ready),
      .pop_data(answer)
  );

  // Count free entries, taking a free once the picker can hand it out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_number_q1 <= '0;
      free_number_q2 <= '0;
      free_count_q   <= CountWidth'(ENTRIES);
    end else begin
      free_number_q1 <= free_number;
      free_number_q2 <= free_number_q1;
      free_count_q   <= free_count_q - CountWidth'(alloc_take) + CountWidth'(free_number_q2);
    end
  end

  // Report no entry until the prefetch has filled after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefetch_ready_q <= 1'b0;
    end else if (prefetch_valid) begin
      prefetch_ready_q <= 1'b1;
    end
  end

  assign free_count = prefetch_ready_q ? free_count_q : '0;

  // Summarize the table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      any_valid_q <= 1'b0;
      any_upstream_q <= 1'b0;
      sweep_done_q <= 1'b0;
      answer_sent_q <= 1'b0;
      age_out_q <= 1'b0;
    end else begin
      any_valid_q <= entry_valid_q != '0;
      any_upstream_q <= (entry_valid_q & entry_upstream_q) != '0;
      sweep_done_q <= sweep && !any_valid_q && !answer_valid && !scan_answer && !alloc_valid_q1
          && !alloc_valid_q2;
      answer_sent_q <= answer_valid && answer_ready;
      age_out_q <= scan_age_out;
    end
  end

  assign answer_sent = answer_sent_q;
  assign age_out = age_out_q;
  assign lookup_idle = !lookup_valid_q1 && !match_busy;
  assign empty = !any_valid_q && !alloc_valid_q1 && !alloc_valid_q2;
  assign sweep_done = sweep_done_q;
  assign upstream_pending = any_upstream_q;

endmodule
