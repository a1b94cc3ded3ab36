// Non-posted tracker checker

module pza_hotplug_tracker_checker
  import pza_pkg::*;
#(
    parameter int unsigned ENTRIES = 256,
    parameter int unsigned INDEX_W = 8,
    parameter int unsigned GROUP_SIZE = 16,
    parameter int unsigned PREFETCH = 4,
    localparam int unsigned GROUPS = ENTRIES / GROUP_SIZE,
    localparam int unsigned OFFSET_W = $clog2(GROUP_SIZE),
    localparam int unsigned PREFETCH_W = $clog2(PREFETCH)
) (
    input logic clk,
    input logic rst_n,
    input logic alloc_valid,
    input logic release_valid,
    input logic alloc_take,
    input logic prefetch_valid,
    input logic [INDEX_W-1:0] alloc_index,
    input logic [ENTRIES-1:0] entry_valid_q,
    input logic [ENTRIES-1:0] entry_busy_q,
    input logic [ENTRIES-1:0] entry_freeing,
    input logic free_release,
    input logic free_complete,
    input logic free_scan,
    input logic [INDEX_W-1:0] last_alloc_index_q,
    input logic [INDEX_W-1:0] found_index,
    input logic [INDEX_W-1:0] scan_index_q3,
    input logic [1:0] free_number_q1,
    input logic [1:0] free_number_q2,
    input logic [INDEX_W:0] free_count_q,
    input logic sweep,
    input logic answer_valid,
    input logic answer_ready,
    input cpl_gen_t answer,
    input logic scan_answer,
    input logic sweep_done,
    input logic empty,
    input logic upstream_discard,
    input logic [ENTRIES-1:0] entry_upstream_q,
    input logic pick_valid,
    input logic [INDEX_W-1:0] pick_index,
    input logic last_pick_valid,
    input logic [INDEX_W-1:0] last_pick_index,
    input logic [GROUPS-1:0] first_found,
    input logic [GROUPS-1:0][OFFSET_W-1:0] first_offset,
    input logic [GROUPS-1:0] second_found,
    input logic [GROUPS-1:0][OFFSET_W-1:0] second_offset,
    input logic [PREFETCH-1:0][INDEX_W-1:0] prefetch_entry,
    input logic [PREFETCH_W-1:0] prefetch_read,
    input logic [PREFETCH_W-1:0] prefetch_write,
    input logic [PREFETCH_W:0] prefetch_count
);

  int unsigned valid_entries;

  assign valid_entries = $countones(entry_valid_q);

  // The egress never allocates beyond the free count it was shown
  a_alloc_finds_entry :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |=> prefetch_valid);

  a_alloc_release_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(alloc_valid && release_valid));

  // An allocation takes a reserved entry that is not valid
  a_alloc_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_take |-> entry_busy_q[alloc_index] && !entry_valid_q[alloc_index]);

  a_valid_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) (entry_valid_q & ~entry_busy_q) == '0);

  // Each entry is freed once: only valid entries, one source per entry and cycle
  a_free_valid_only :
  assert property (@(posedge clk) disable iff (!rst_n) (entry_freeing & ~entry_valid_q) == '0);

  a_free_release_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_release |-> !(free_complete && found_index == last_alloc_index_q)
      && !(free_scan && scan_index_q3 == last_alloc_index_q));

  a_free_complete_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_complete |-> !(free_scan && scan_index_q3 == found_index));

  a_freed_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      entry_freeing != '0 |=> (entry_valid_q & $past(
      entry_freeing
  )) == '0);

  // The free count stays in bounds and equals the free entries, frees counted late
  a_free_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) free_count_q <= (INDEX_W + 1)'(ENTRIES));

  a_free_count_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(free_count_q) == int'(ENTRIES - valid_entries) - int'(free_number_q1)
      - int'(free_number_q2));

  // Answers are held until taken and come only from a sweep
  a_answer_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      answer_valid && !answer_ready |=> answer_valid && $stable(
      answer
  ));

  a_answer_abort :
  assert property (@(posedge clk) disable iff (!rst_n) answer_valid |-> answer.status == CPL_CA);

  // Answers are made only by the sweep, and never for a requester behind a down upstream port
  a_answer_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) scan_answer |-> sweep);

  a_no_answer_upstream_discard :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_answer |-> !(upstream_discard && entry_upstream_q[scan_index_q3]));

  // A finished sweep leaves no entry behind
  a_sweep_done_empty :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_done |-> entry_valid_q == '0);

  // Quiet is taken from empty, so empty must never hide a valid entry
  a_empty_has_no_entry :
  assert property (@(posedge clk) disable iff (!rst_n) empty |-> entry_valid_q == '0);

  a_no_alloc_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) $past(sweep, 4) && sweep |-> !alloc_take);

  // A pick reserves an entry nobody holds
  a_pick_free :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> !entry_busy_q[pick_index]);

  a_last_pick_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      last_pick_valid |-> entry_busy_q[last_pick_index]);

  // Group summaries point at free entries, or at the last pick that they do not show yet
  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    localparam int unsigned Base = group * GROUP_SIZE;

    a_first_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        first_found[group] |-> !entry_busy_q[Base+int'(first_offset[group])]
        || (last_pick_valid && last_pick_index == INDEX_W'(Base + int'(first_offset[group]))));

    a_second_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        second_found[group] |-> first_found[group] && second_offset[group] > first_offset[group]
        && (!entry_busy_q[Base+int'(second_offset[group])]
        || (last_pick_valid && last_pick_index == INDEX_W'(Base + int'(second_offset[group])))));
  end

  // Prefetched entries are reserved, not valid and distinct
  a_prefetch_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
      (int'(prefetch_read) + int'(prefetch_count)) % PREFETCH == int'(prefetch_write));

  for (genvar slot = 0; slot < PREFETCH; slot++) begin : g_prefetch
    logic [INDEX_W-1:0] slot_entry;

    assign slot_entry = prefetch_entry[PREFETCH_W'(int'(prefetch_read)+slot)];

    a_prefetch_reserved :
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(prefetch_count) > slot |-> entry_busy_q[slot_entry] && !entry_valid_q[slot_entry]);

    for (genvar other = 0; other < slot; other++) begin : g_other
      a_prefetch_distinct :
      assert property (@(posedge clk) disable iff (!rst_n)
          int'(prefetch_count) > slot |-> slot_entry != g_prefetch[other].slot_entry);
    end
  end

endmodule

bind pza_hotplug_tracker pza_hotplug_tracker_checker #(
    .ENTRIES(ENTRIES),
    .INDEX_W(IndexWidth),
    .GROUP_SIZE(GROUP_SIZE),
    .PREFETCH(PrefetchDepth)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .alloc_valid(alloc_valid),
    .release_valid(release_valid),
    .alloc_take(alloc_take),
    .prefetch_valid(prefetch_valid),
    .alloc_index(alloc_index),
    .entry_valid_q(entry_valid_q),
    .entry_busy_q(entry_busy_q),
    .entry_freeing(entry_freeing),
    .free_release(free_release),
    .free_complete(free_complete),
    .free_scan(free_scan),
    .last_alloc_index_q(last_alloc_index_q),
    .found_index(found_index),
    .scan_index_q3(scan_index_q3),
    .free_number_q1(free_number_q1),
    .free_number_q2(free_number_q2),
    .free_count_q(free_count_q),
    .sweep(sweep),
    .answer_valid(answer_valid),
    .answer_ready(answer_ready),
    .answer(answer),
    .scan_answer(scan_answer),
    .sweep_done(sweep_done),
    .empty(empty),
    .upstream_discard(upstream_discard),
    .entry_upstream_q(entry_upstream_q),
    .pick_valid(pick_valid),
    .pick_index(pick_index),
    .last_pick_valid(u_pick.last_pick_valid_q),
    .last_pick_index(u_pick.last_pick_index_q),
    .first_found(u_pick.first_found_q1),
    .first_offset(u_pick.first_offset_q1),
    .second_found(u_pick.second_found_q1),
    .second_offset(u_pick.second_offset_q1),
    .prefetch_entry(u_prefetch.entry_data),
    .prefetch_read(u_prefetch.read_pointer_q),
    .prefetch_write(u_prefetch.write_pointer_q),
    .prefetch_count(u_prefetch.fill_count_q)
);
