// Tracker single-free proof

module pza_hotplug_tracker_formal
  import pza_pkg::*;
  import pza_hotplug_pkg::*;
#(
    parameter int unsigned ENTRIES = 8,
    parameter int unsigned GROUP_SIZE = 4
) (
    input logic clk,
    input logic alloc_valid,
    input logic [1:0] alloc_requester,
    input logic [1:0] alloc_tag,
    input logic [1:0] alloc_source,
    input logic release_valid,
    input logic cpl_valid,
    input logic [1:0] cpl_requester,
    input logic [1:0] cpl_tag,
    input logic cpl_last,
    input logic sweep,
    input logic upstream_discard,
    input logic [1:0] timeout,
    input logic [EPOCH_W-1:0] epoch,
    input logic answer_ready
);

  localparam int unsigned CountWidth = $clog2(ENTRIES) + 1;

  logic rst_n = 1'b0;
  logic [CountWidth-1:0] free_count;
  logic alloc_valid_q1;
  logic release_allowed_q;
  cpl_info_t alloc_info;
  logic answer_valid;
  cpl_gen_t answer;
  logic answer_sent;
  logic age_out;
  logic lookup_idle;
  logic empty;
  logic sweep_done;
  logic upstream_pending;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // The egress allocates only within the free count it sees, as pza_egress_credit does,
  // and releases at most once per allocation, never with one
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_valid_q1 <= 1'b0;
      release_allowed_q <= 1'b0;
    end else begin
      alloc_valid_q1 <= alloc_valid;
      if (alloc_valid) release_allowed_q <= 1'b1;
      else if (release_valid) release_allowed_q <= 1'b0;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!alloc_valid || int'(free_count) > int'(alloc_valid_q1));
      assume (!(alloc_valid && release_valid));
      assume (!release_valid || release_allowed_q);
    end else begin
      assume (!alloc_valid && !release_valid && !cpl_valid);
    end
  end

  always_comb begin
    alloc_info = '0;
    alloc_info.requester_id = 16'(alloc_requester);
    alloc_info.tag = 10'(alloc_tag);
  end

  pza_hotplug_tracker #(
      .ENTRIES(ENTRIES),
      .GROUP_SIZE(GROUP_SIZE)
  ) u_tracker (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(alloc_valid),
      .alloc_info(alloc_info),
      .alloc_source(port_t'(alloc_source)),
      .release_valid(release_valid),
      .free_count(free_count),
      .cpl_valid(cpl_valid),
      .cpl_requester_id(16'(cpl_requester)),
      .cpl_tag(10'(cpl_tag)),
      .cpl_last(cpl_last),
      .cpl_owed_bytes('0),
      .cpl_owed_address('0),
      .sweep(sweep),
      .upstream_discard(upstream_discard),
      .timeout(16'(timeout)),
      .epoch(epoch),
      .completer_id(16'h0100),
      .answer_valid(answer_valid),
      .answer(answer),
      .answer_ready(answer_ready),
      .answer_sent(answer_sent),
      .age_out(age_out),
      .lookup_idle(lookup_idle),
      .empty(empty),
      .sweep_done(sweep_done),
      .upstream_pending(upstream_pending)
  );

endmodule

// Properties checked inside the tracker
module pza_hotplug_tracker_properties #(
    parameter int unsigned ENTRIES = 8,
    parameter int unsigned INDEX_W = 3,
    parameter int unsigned GROUP_SIZE = 4,
    parameter int unsigned PREFETCH = 4,
    localparam int unsigned GROUPS = ENTRIES / GROUP_SIZE
) (
    input logic clk,
    input logic rst_n,
    input logic alloc_valid_q1,
    input logic prefetch_valid,
    input logic alloc_take,
    input logic [INDEX_W-1:0] alloc_index,
    input logic [ENTRIES-1:0] entry_valid_q,
    input logic [ENTRIES-1:0] entry_busy_q,
    input logic [ENTRIES-1:0] entry_freeing,
    input logic [1:0] free_number,
    input logic [1:0] free_number_q1,
    input logic [1:0] free_number_q2,
    input logic [INDEX_W:0] free_count_q,
    input logic pick_valid,
    input logic [INDEX_W-1:0] pick_index,
    input logic [PREFETCH-1:0][INDEX_W-1:0] prefetch_entry,
    input logic [$clog2(PREFETCH)-1:0] prefetch_read,
    input logic [$clog2(PREFETCH)-1:0] prefetch_write,
    input logic [$clog2(PREFETCH+1)-1:0] prefetch_count,
    input logic [GROUPS-1:0] first_found,
    input logic [GROUPS-1:0][$clog2(GROUP_SIZE)-1:0] first_offset,
    input logic [GROUPS-1:0] second_found,
    input logic [GROUPS-1:0][$clog2(GROUP_SIZE)-1:0] second_offset,
    input logic last_pick_valid,
    input logic [INDEX_W-1:0] last_pick_index
);

  int unsigned valid_entries;
  int unsigned freeing_entries;

  always_comb begin
    valid_entries   = 0;
    freeing_entries = 0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      valid_entries += int'(entry_valid_q[entry]);
      freeing_entries += int'(entry_freeing[entry]);
    end
  end

`ifndef TRACKER_INDUCTION
  // Track allocations into a table that was full, the case a_alloc_served guards
  logic full_seen_q;
  logic alloc_take_q;
  logic [2:0] count_empty_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      full_seen_q <= 1'b0;
      alloc_take_q <= 1'b0;
      count_empty_q <= '0;
    end else begin
      if (valid_entries == ENTRIES) full_seen_q <= 1'b1;
      alloc_take_q <= alloc_take;
      count_empty_q <= {count_empty_q[1:0], free_count_q == '0};
    end
  end

  // Require the bounded depth to reach one and two allocations as soon as frees show
  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_refill_one : cover (full_seen_q && alloc_take && count_empty_q[1]);
      c_refill_two : cover (full_seen_q && alloc_take && alloc_take_q && count_empty_q[2]);
    end
  end
`endif

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // An entry is freed only while valid, by one event, and is never overwritten
      a_free_valid : assert ((entry_freeing & ~entry_valid_q) == '0);
      a_free_single : assert (freeing_entries == int'(free_number));
      a_alloc_free_entry : assert (!alloc_take || !entry_valid_q[alloc_index]);
`ifndef TRACKER_INDUCTION
      // Holds for every allowed input sequence, but is not inductive, so only the bounded run checks it
      a_alloc_served : assert (!alloc_valid_q1 || prefetch_valid);
`endif
      a_valid_reserved : assert ((entry_valid_q & ~entry_busy_q) == '0);

      // The free count stays in bounds and matches the table
      a_count_bound : assert (free_count_q <= (INDEX_W + 1)'(ENTRIES));
      a_count_exact :
      assert (int'(free_count_q) + int'(free_number_q1) + int'(free_number_q2)
          == int'(ENTRIES) - int'(valid_entries));

      // A pick reserves an entry nobody holds
      a_pick_free : assert (!pick_valid || !entry_busy_q[pick_index]);
      a_last_pick_reserved : assert (!last_pick_valid || entry_busy_q[last_pick_index]);

      // Prefetch pointers
      a_prefetch_count : assert (int'(prefetch_count) <= int'(PREFETCH));
      a_prefetch_pointers :
      assert ((int'(prefetch_read) + int'(prefetch_count)) % PREFETCH == int'(prefetch_write));
    end
  end

  // Group summaries point at free entries, or at the pick they have not seen
  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    localparam int unsigned Base = group * GROUP_SIZE;

    always_ff @(posedge clk) begin
      if (rst_n) begin
        a_first_free :
        assert (!first_found[group] || !entry_busy_q[Base+int'(first_offset[group])]
            || (last_pick_valid && last_pick_index == INDEX_W'(Base + int'(first_offset[group]))));
        a_second_free :
        assert (!second_found[group] || (first_found[group]
            && second_offset[group] > first_offset[group]
            && (!entry_busy_q[Base+int'(second_offset[group])]
            || (last_pick_valid
            && last_pick_index == INDEX_W'(Base + int'(second_offset[group]))))));
      end
    end
  end

  // Prefetched entries are reserved, not valid and distinct
  for (genvar slot = 0; slot < PREFETCH; slot++) begin : g_prefetch
    logic [INDEX_W-1:0] slot_entry;

    assign slot_entry = prefetch_entry[(int'(prefetch_read)+slot)%PREFETCH];

    always_ff @(posedge clk) begin
      if (rst_n && slot < int'(prefetch_count)) begin
        a_prefetch_reserved : assert (entry_busy_q[slot_entry] && !entry_valid_q[slot_entry]);
      end
    end

    for (genvar other = 0; other < slot; other++) begin : g_other
      always_ff @(posedge clk) begin
        if (rst_n && slot < int'(prefetch_count)) begin
          a_prefetch_distinct : assert (slot_entry != g_prefetch[other].slot_entry);
        end
      end
    end
  end

endmodule

bind pza_hotplug_tracker pza_hotplug_tracker_properties #(
    .ENTRIES(ENTRIES),
    .INDEX_W(IndexWidth),
    .GROUP_SIZE(GROUP_SIZE),
    .PREFETCH(PrefetchDepth)
) u_properties (
    .clk(clk),
    .rst_n(rst_n),
    .alloc_valid_q1(alloc_valid_q1),
    .prefetch_valid(prefetch_valid),
    .alloc_take(alloc_take),
    .alloc_index(alloc_index),
    .entry_valid_q(entry_valid_q),
    .entry_busy_q(entry_busy_q),
    .entry_freeing(entry_freeing),
    .free_number(free_number),
    .free_number_q1(free_number_q1),
    .free_number_q2(free_number_q2),
    .free_count_q(free_count_q),
    .pick_valid(pick_valid),
    .pick_index(pick_index),
    .prefetch_entry({
      u_prefetch.entry_data[3],
      u_prefetch.entry_data[2],
      u_prefetch.entry_data[1],
      u_prefetch.entry_data[0]
    }),
    .prefetch_read(u_prefetch.read_pointer_q),
    .prefetch_write(u_prefetch.write_pointer_q),
    .prefetch_count(u_prefetch.fill_count_q),
    .first_found(u_pick.first_found_q1),
    .first_offset(u_pick.first_offset_q1),
    .second_found(u_pick.second_found_q1),
    .second_offset(u_pick.second_offset_q1),
    .last_pick_valid(u_pick.last_pick_valid_q),
    .last_pick_index(u_pick.last_pick_index_q)
);
