// Receive buffer write side

module pza_ingress_store
  import pza_pkg::*;
  import pza_ingress_pkg::*;
#(
    parameter int unsigned QUADS = 4,
    localparam int unsigned HEADERS = QUADS * RX_HDR_ROWS * RX_HDR_BANKS,
    localparam int unsigned HDR_BANK_ROWS = QUADS * RX_HDR_ROWS,
    localparam int unsigned GROUP_ROWS = QUADS * RX_GROUP_ROWS,
    localparam int unsigned SUB_ROWS = QUADS * RX_SUB_ROWS,
    localparam int unsigned WRITE_QUEUE = 4,
    localparam int unsigned STATUS_ENTRIES = 2 ** $clog2(HEADERS)
) (
    input logic clk,
    input logic rst_n,
    input logic [2:0] active_quads,

    // Parsed beat
    input logic parse_store_valid_q3,
    input logic parse_store_force_end_q3,
    input logic [MAX_BEAT_HEADERS-1:0] parse_store_hdr_valid_q3,
    input parse_hdr_t [MAX_BEAT_HEADERS-1:0] parse_store_hdr_q3,
    input logic [MAX_BEAT_GRANULES-1:0] parse_store_granule_valid_q3,
    input parse_granule_t [MAX_BEAT_GRANULES-1:0] parse_store_granule_q3,
    input logic [MAX_BEAT_HEADERS-1:0] parse_store_end_valid_q3,
    input parse_end_t [MAX_BEAT_HEADERS-1:0] parse_store_end_q3,

    // Bank writes, registered
    output logic [RX_HDR_BANKS-1:0] store_hdr_write_q4,
    output hdr_row_t [RX_HDR_BANKS-1:0] store_hdr_row_q4,
    output tlp_hdr_t [RX_HDR_BANKS-1:0] store_hdr_data_q4,
    output logic [SUB_BANKS-1:0] store_payload_write_q5,
    output granule_addr_t [SUB_BANKS-1:0] store_payload_addr_q5,
    output logic [SUB_BANKS-1:0][RX_GRANULE_BITS-1:0] store_payload_data_q5,
    output logic store_group_write_q5,
    output group_index_t store_group_index_q5,
    output logic [RX_GROUP_BITS-1:0] store_group_data_q5,
    output group_index_t store_link_next_q5,

    // Start details and in-order records per header bank
    output logic [RX_HDR_BANKS-1:0] store_record_push,
    output order_record_t [RX_HDR_BANKS-1:0] store_record,
    input logic [RX_HDR_BANKS-1:0] reader_start_read,
    input hdr_row_t [RX_HDR_BANKS-1:0] reader_start_row,
    output start_info_t [RX_HDR_BANKS-1:0] store_reader_start_info,
    input logic [RX_HDR_BANKS-1:0] reader_count_read,
    input hdr_row_t [RX_HDR_BANKS-1:0] reader_count_row,
    output granule_count_t [RX_HDR_BANKS-1:0] store_reader_count,
    input logic [RX_HDR_BANKS-1:0] check_first_read,
    input hdr_row_t [RX_HDR_BANKS-1:0] check_first_row,
    output logic [RX_HDR_BANKS-1:0][DW_BITS-1:0] store_check_first_dw,

    // End status of every header, padded to a power of two
    output end_status_t [STATUS_ENTRIES-1:0] store_end_status,
    output logic [RX_HDR_BANKS-1:0] store_status_write,
    output logic [RX_HDR_BANKS-1:0][$clog2(STATUS_ENTRIES)-4:0] store_status_row,
    output end_status_t [RX_HDR_BANKS-1:0] store_status_next,

    // Open TLP and group rows not yet in the group table
    output logic store_open_valid,
    output hdr_index_t store_open_index,
    output granule_count_t store_open_placed,
    output group_index_t store_active_row,
    output group_row_t store_active_entries,
    output logic [WRITE_QUEUE-1:0] store_pending_valid,
    output group_write_t [WRITE_QUEUE-1:0] store_pending,

    // Free lists, returned from the reader
    input logic reader_hdr_free_valid,
    input hdr_index_t reader_hdr_free_index,
    input logic [SUB_BANKS-1:0] reader_granule_free_valid,
    input granule_addr_t [SUB_BANKS-1:0] reader_granule_free_addr,
    input logic reader_group_free_valid,
    input group_index_t reader_group_free_index,
    output logic [RX_HDR_BANKS-1:0][$clog2(HDR_BANK_ROWS+1)-1:0] store_hdr_free_count,
    output logic [SUB_BANKS-1:0][$clog2(SUB_ROWS+1)-1:0] store_granule_free_count,
    output logic [$clog2(GROUP_ROWS+1)-1:0] store_group_free_count,

    // Credits left to the partner
    input logic credit_store_check,
    input class_headroom_t credit_store_hdr_headroom,
    input class_headroom_t credit_store_data_headroom,

    // Credits consumed and returned at once, per class
    output logic [NUM_CLASSES-1:0][ 3:0] store_consumed_hdr,
    output logic [NUM_CLASSES-1:0][12:0] store_consumed_data,
    output logic [NUM_CLASSES-1:0][ 3:0] store_released_hdr,
    output logic [NUM_CLASSES-1:0][12:0] store_released_data,

    // Errors and counters
    output logic store_overflow,
    output logic store_truncated,
    output count_event_t store_count
);

  localparam int unsigned CONTINUING = MAX_BEAT_HEADERS;

  // Header free lists, one per bank
  logic [RX_HDR_BANKS-1:0][1:0] hdr_head_valid;
  hdr_row_t [RX_HDR_BANKS-1:0][1:0] hdr_head_row;
  logic [RX_HDR_BANKS-1:0] hdr_pop;

  for (genvar bank = 0; bank < RX_HDR_BANKS; bank++) begin : g_hdr_free
    pza_ingress_free_list #(
        .QUADS(QUADS),
        .ROWS_PER_QUAD(RX_HDR_ROWS),
        .ROW_W(RX_HDR_ADDR_W)
    ) u_free (
        .clk         (clk),
        .rst_n       (rst_n),
        .active_quads(active_quads),
        .head_valid  (hdr_head_valid[bank]),
        .head_addr   (hdr_head_row[bank]),
        .pop         ({1'b0, hdr_pop[bank]}),
        .push_valid  (reader_hdr_free_valid && hdr_index_bank(reader_hdr_free_index) == 3'(bank)),
        .push_addr   (hdr_index_row(reader_hdr_free_index)),
        .free_count  (store_hdr_free_count[bank])
    );
  end

  // Granule free lists, one per sub-bank
  logic [SUB_BANKS-1:0][1:0] granule_head_valid;
  granule_addr_t [SUB_BANKS-1:0][1:0] granule_head_addr;
  logic [SUB_BANKS-1:0][1:0] granule_pop;

  for (genvar bank = 0; bank < SUB_BANKS; bank++) begin : g_granule_free
    pza_ingress_free_list #(
        .QUADS(QUADS),
        .ROWS_PER_QUAD(RX_SUB_ROWS),
        .ROW_W(RX_SUB_ADDR_W)
    ) u_free (
        .clk         (clk),
        .rst_n       (rst_n),
        .active_quads(active_quads),
        .head_valid  (granule_head_valid[bank]),
        .head_addr   (granule_head_addr[bank]),
        .pop         (granule_pop[bank]),
        .push_valid  (reader_granule_free_valid[bank]),
        .push_addr   (reader_granule_free_addr[bank]),
        .free_count  (store_granule_free_count[bank])
    );
  end

  // Group row free list
  logic [1:0] group_head_valid;
  group_index_t [1:0] group_head_index;
  logic [1:0] group_pop;

  pza_ingress_free_list #(
      .QUADS(QUADS),
      .ROWS_PER_QUAD(RX_GROUP_ROWS),
      .ROW_W(RX_GROUP_ADDR_W)
  ) u_group_free (
      .clk         (clk),
      .rst_n       (rst_n),
      .active_quads(active_quads),
      .head_valid  (group_head_valid),
      .head_addr   (group_head_index),
      .pop         (group_pop),
      .push_valid  (reader_group_free_valid),
      .push_addr   (reader_group_free_index),
      .free_count  (store_group_free_count)
  );

  // Stream state
  logic [SUB_BANK_W-1:0] position_q;
  logic active_valid_q;
  group_index_t active_row_q;
  group_row_t active_entries_q;
  logic open_valid_q;
  logic open_stored_q;
  logic open_suppressed_q;
  hdr_index_t open_index_q;
  granule_count_t open_placed_q;

  logic beat;
  logic beat_valid_q4;
  assign beat = beat_valid_q4;

  // Rank the header banks by their free entries, a cycle ahead
  logic [MAX_BEAT_HEADERS-1:0][HDR_BANK_W-1:0] hdr_order_q;

  pza_ingress_hdr_rank #(
      .QUADS(QUADS)
  ) u_hdr_rank (
      .clk                 (clk),
      .rst_n               (rst_n),
      .store_hdr_free_count(store_hdr_free_count),
      .hdr_order_q         (hdr_order_q)
  );

  // Place each header of the beat in the next bank of the order, passing over
  // the bank of the TLP carried in from the last beat. The TLPs that end in one
  // beat then sit in different banks, so their counts and first DWs never meet
  // on one table write port. Headers are placed and written a cycle ahead of
  // the granules, to keep the free-list heads off the granule placement path.
  logic alloc_open_valid_q;
  logic alloc_open_stored_q;
  logic [HDR_BANK_W-1:0] alloc_open_bank_q;
  logic open_live;
  logic [MAX_BEAT_HEADERS-1:0] open_passed;
  logic [MAX_BEAT_HEADERS-1:0] hdr_stored;
  hdr_index_t [MAX_BEAT_HEADERS-1:0] hdr_index;
  logic [MAX_BEAT_HEADERS-1:0][HDR_BANK_W-1:0] hdr_bank;

  assign open_live = alloc_open_valid_q && alloc_open_stored_q;

  always_comb begin
    logic passed;
    passed = 1'b0;
    for (int unsigned slot = 0; slot < MAX_BEAT_HEADERS; slot++) begin
      passed = passed || (open_live && hdr_order_q[slot] == alloc_open_bank_q);
      open_passed[slot] = passed;
    end
  end

  always_comb begin
    hdr_pop = '0;
    for (int unsigned slot = 0; slot < MAX_BEAT_HEADERS; slot++) begin
      hdr_bank[slot] = open_passed[slot] ? hdr_order_q[(slot+1)%MAX_BEAT_HEADERS] :
          hdr_order_q[slot];
      hdr_stored[slot] = parse_store_hdr_valid_q3[slot] && hdr_head_valid[hdr_bank[slot]][0];
      hdr_index[slot] = make_hdr_index(hdr_head_row[hdr_bank[slot]][0], hdr_bank[slot]);
      if (hdr_stored[slot]) begin
        hdr_pop[hdr_bank[slot]] = 1'b1;
      end
    end
  end

  // Find the TLPs that end in the beat and its last header
  logic [MAX_BEAT_HEADERS-1:0] hdr_ends_here;
  logic continuing_ends;
  logic [2:0] last_hdr_slot;

  always_comb begin
    hdr_ends_here   = '0;
    continuing_ends = parse_store_force_end_q3;
    for (int unsigned slot = 0; slot < MAX_BEAT_HEADERS; slot++) begin
      if (parse_store_end_valid_q3[slot] && parse_store_end_q3[slot].has_header) begin
        if (parse_store_end_q3[slot].continuing) begin
          continuing_ends = 1'b1;
        end else begin
          hdr_ends_here[parse_store_end_q3[slot].header] = 1'b1;
        end
      end
    end
    last_hdr_slot = '0;
    for (int unsigned slot = 0; slot < MAX_BEAT_HEADERS; slot++) begin
      if (parse_store_hdr_valid_q3[slot]) begin
        last_hdr_slot = 3'(slot);
      end
    end
  end

  // Follow the bank of the open TLP for the next beat's placement
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_open_valid_q  <= 1'b0;
      alloc_open_stored_q <= 1'b0;
      alloc_open_bank_q   <= '0;
    end else if (parse_store_valid_q3) begin
      if (parse_store_hdr_valid_q3 != '0 && !hdr_ends_here[last_hdr_slot]) begin
        alloc_open_valid_q  <= 1'b1;
        alloc_open_stored_q <= hdr_stored[last_hdr_slot];
        alloc_open_bank_q   <= hdr_bank[last_hdr_slot];
      end else if (continuing_ends) begin
        alloc_open_valid_q <= 1'b0;
      end
    end
  end

  // Count the kept granules ahead of each slot, with and without the granules
  // of the TLP carried in from the last beat. Whether that TLP was refused room
  // is known only from the last beat's placement, so placement picks the count.
  logic [MAX_BEAT_GRANULES-1:0] keep_fresh;
  logic [MAX_BEAT_GRANULES-1:0] keep_carried;
  logic [MAX_BEAT_GRANULES:0][3:0] kept_ahead_all;
  logic [MAX_BEAT_GRANULES:0][3:0] kept_ahead_fresh;
  logic [3:0] carried_kept;

  always_comb begin
    for (int unsigned slot = 0; slot < MAX_BEAT_GRANULES; slot++) begin
      keep_fresh[slot] = parse_store_granule_valid_q3[slot] &&
          !parse_store_granule_q3[slot].continuing &&
          hdr_stored[parse_store_granule_q3[slot].header];
      keep_carried[slot] = parse_store_granule_valid_q3[slot] &&
          parse_store_granule_q3[slot].continuing && open_live;
    end
    for (int unsigned slot = 0; slot <= MAX_BEAT_GRANULES; slot++) begin
      logic [MAX_BEAT_GRANULES-1:0] below;
      for (int unsigned position = 0; position < MAX_BEAT_GRANULES; position++) begin
        below[position] = (position < slot);
      end
      kept_ahead_all[slot]   = 4'($countones((keep_fresh | keep_carried) & below));
      kept_ahead_fresh[slot] = 4'($countones(keep_fresh & below));
    end
    carried_kept = 4'($countones(keep_carried));
  end

  // Register the beat and its headers for granule placement
  logic beat_force_end_q4;
  logic [MAX_BEAT_HEADERS-1:0] beat_hdr_valid_q4;
  parse_hdr_t [MAX_BEAT_HEADERS-1:0] beat_hdr_q4;
  parse_granule_t [MAX_BEAT_GRANULES-1:0] beat_granule_q4;
  logic [MAX_BEAT_HEADERS-1:0] beat_end_valid_q4;
  parse_end_t [MAX_BEAT_HEADERS-1:0] beat_end_q4;
  logic [MAX_BEAT_HEADERS-1:0] hdr_stored_q4;
  hdr_index_t [MAX_BEAT_HEADERS-1:0] hdr_index_q4;
  logic [MAX_BEAT_HEADERS-1:0][HDR_BANK_W-1:0] hdr_bank_q4;
  logic [MAX_BEAT_HEADERS-1:0] hdr_ends_here_q4;
  logic continuing_ends_q4;
  logic [2:0] last_hdr_slot_q4;
  logic [MAX_BEAT_GRANULES-1:0] keep_fresh_q4;
  logic [MAX_BEAT_GRANULES-1:0] keep_carried_q4;
  logic [MAX_BEAT_GRANULES:0][3:0] kept_ahead_all_q4;
  logic [MAX_BEAT_GRANULES:0][3:0] kept_ahead_fresh_q4;
  logic [3:0] carried_kept_q4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q4 <= 1'b0;
      beat_force_end_q4 <= 1'b0;
      beat_hdr_valid_q4 <= '0;
      beat_end_valid_q4 <= '0;
      hdr_stored_q4 <= '0;
      keep_fresh_q4 <= '0;
      keep_carried_q4 <= '0;
    end else begin
      beat_valid_q4 <= parse_store_valid_q3;
      beat_force_end_q4 <= parse_store_force_end_q3;
      beat_hdr_valid_q4 <= parse_store_hdr_valid_q3;
      beat_end_valid_q4 <= parse_store_end_valid_q3;
      hdr_stored_q4 <= hdr_stored;
      keep_fresh_q4 <= keep_fresh;
      keep_carried_q4 <= keep_carried;
    end
  end

  always_ff @(posedge clk) begin
    beat_hdr_q4 <= parse_store_hdr_q3;
    beat_granule_q4 <= parse_store_granule_q3;
    beat_end_q4 <= parse_store_end_q3;
    hdr_index_q4 <= hdr_index;
    hdr_bank_q4 <= hdr_bank;
    hdr_ends_here_q4 <= hdr_ends_here;
    continuing_ends_q4 <= continuing_ends;
    last_hdr_slot_q4 <= last_hdr_slot;
    kept_ahead_all_q4 <= kept_ahead_all;
    kept_ahead_fresh_q4 <= kept_ahead_fresh;
    carried_kept_q4 <= carried_kept;
  end

  // Keep granules of TLPs that still have storage
  logic [MAX_BEAT_GRANULES-1:0] granule_keep;
  logic [MAX_BEAT_GRANULES-1:0][3:0] granule_tag;
  logic [MAX_BEAT_GRANULES:0][3:0] kept_ahead;

  always_comb begin
    for (int unsigned slot = 0; slot < MAX_BEAT_GRANULES; slot++) begin
      granule_tag[slot] = beat_granule_q4[slot].continuing ? 4'(CONTINUING) :
          {1'b0, beat_granule_q4[slot].header};
    end
    granule_keep = keep_fresh_q4 | (open_suppressed_q ? '0 : keep_carried_q4);
    kept_ahead   = open_suppressed_q ? kept_ahead_fresh_q4 : kept_ahead_all_q4;
  end

  // Place kept granules up to the first that finds no room
  logic [4:0] row_limit;
  logic [3:0] place_limit;
  logic [3:0] placed;
  logic [MAX_BEAT_GRANULES-1:0] granule_placed;
  logic [MAX_BEAT_GRANULES-1:0] granule_refused;
  logic [MAX_BEAT_GRANULES-1:0][3:0] granule_position;
  logic [4:0] end_position;

  // Kept granules take consecutive stream positions, so the first position whose
  // sub-bank list is empty limits the beat without waiting for the keep chain
  logic [MAX_BEAT_GRANULES-1:0] position_open;
  logic [3:0] first_closed;

  always_comb begin
    for (int unsigned position = 0; position < MAX_BEAT_GRANULES; position++) begin
      logic [SUB_BANK_W-1:0] bank;
      bank = position_q + SUB_BANK_W'(position);
      position_open[position] = granule_head_valid[bank][position>=SUB_BANKS];
    end
    first_closed = 4'(MAX_BEAT_GRANULES);
    for (int position = MAX_BEAT_GRANULES - 1; position >= 0; position--) begin
      if (!position_open[position]) first_closed = 4'(position);
    end
  end

  always_comb begin
    logic [1:0] rows_free;
    rows_free   = 2'(group_head_valid[0]) + 2'(group_head_valid[1]);
    row_limit   = 5'd7 - 5'(position_q) + (5'(rows_free) << 3);
    place_limit = (row_limit > 5'd9) ? 4'd9 : row_limit[3:0];
    if (first_closed < place_limit) begin
      place_limit = first_closed;
    end
    if (!active_valid_q) begin
      place_limit = '0;
    end
    for (int unsigned slot = 0; slot < MAX_BEAT_GRANULES; slot++) begin
      granule_position[slot] = kept_ahead[slot];
    end
    placed = (kept_ahead[MAX_BEAT_GRANULES] < place_limit) ? kept_ahead[MAX_BEAT_GRANULES] :
        place_limit;
    for (int unsigned slot = 0; slot < MAX_BEAT_GRANULES; slot++) begin
      granule_placed[slot]  = granule_keep[slot] && (granule_position[slot] < placed);
      granule_refused[slot] = granule_keep[slot] && !granule_placed[slot];
    end
    end_position = 5'(position_q) + 5'(placed);
  end

  // Take addresses from the heads of the sub-bank lists
  granule_addr_t [MAX_BEAT_GRANULES-1:0] granule_addr;

  always_comb begin
    granule_pop = '0;
    for (int unsigned slot = 0; slot < MAX_BEAT_GRANULES; slot++) begin
      logic [SUB_BANK_W-1:0] bank;
      bank = position_q + SUB_BANK_W'(granule_position[slot]);
      granule_addr[slot] = granule_head_addr[bank][granule_position[slot][3]];
      if (granule_placed[slot]) begin
        granule_pop[bank][granule_position[slot][3]] = 1'b1;
      end
    end
  end

  // Fill group rows and close the rows the stream leaves
  group_row_t current_entries;
  group_row_t next_entries;
  logic close_current;
  logic close_next;

  always_comb begin
    current_entries = active_entries_q;
    next_entries = '0;
    for (int unsigned slot = 0; slot < MAX_BEAT_GRANULES; slot++) begin
      logic [4:0] stream_position;
      stream_position = 5'(position_q) + 5'(granule_position[slot]);
      if (granule_placed[slot]) begin
        if (stream_position < 5'd8) begin
          current_entries[stream_position[2:0]] = granule_addr[slot];
        end else begin
          next_entries[stream_position[2:0]] = granule_addr[slot];
        end
      end
    end
    close_current = beat && (end_position >= 5'd8);
    close_next = beat && (end_position >= 5'd16);
    group_pop = {close_next, close_current || (!active_valid_q && group_head_valid[0])};
  end

  // Queue closed rows for the group table and the link table
  logic [WRITE_QUEUE-1:0] pending_valid;
  group_write_t [WRITE_QUEUE-1:0] pending_q;
  logic pending_pop;
  logic [1:0] pending_push_count;
  group_write_t [1:0] pending_push;

  assign pending_pop = pending_valid[0];
  assign pending_push_count = 2'(close_current) + 2'(close_next);
  assign pending_push[0] = '{
          index: active_row_q,
          row: current_entries,
          next: group_head_index[0]
      };
  assign pending_push[1] = '{
          index: group_head_index[0],
          row: next_entries,
          next: group_head_index[1]
      };

  logic [2:0] pending_count_q;
  logic [2:0] pending_kept;

  assign pending_kept = pending_count_q - 3'(pending_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_count_q <= '0;
    end else if (pending_pop || pending_push_count != '0) begin
      pending_count_q <= pending_kept + 3'(pending_push_count);
    end
  end

  always_comb begin
    for (int unsigned entry = 0; entry < WRITE_QUEUE; entry++) begin
      pending_valid[entry] = (pending_count_q > 3'(entry));
    end
  end

  always_ff @(posedge clk) begin
    if (pending_pop) begin
      for (int unsigned entry = 0; entry + 1 < WRITE_QUEUE; entry++) begin
        pending_q[entry] <= pending_q[entry+1];
      end
    end
    if (close_current) begin
      pending_q[pending_kept[1:0]] <= pending_push[0];
    end
    if (close_next) begin
      pending_q[pending_kept[1:0]+2'd1] <= pending_push[1];
    end
  end

  assign store_pending_valid = pending_valid;
  assign store_pending = pending_q;

  // Advance the stream
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_q <= '0;
      active_valid_q <= 1'b0;
      active_row_q <= '0;
    end else begin
      if (beat) begin
        position_q <= end_position[2:0];
      end
      if (!active_valid_q && group_head_valid[0]) begin
        active_valid_q <= 1'b1;
        active_row_q   <= group_head_index[0];
      end else if (close_next) begin
        active_row_q <= group_head_index[1];
      end else if (close_current) begin
        active_row_q <= group_head_index[0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (close_next) begin
      active_entries_q <= '0;
    end else if (close_current) begin
      active_entries_q <= next_entries;
    end else if (beat) begin
      active_entries_q <= current_entries;
    end
  end

  // Count placed granules and refusals per TLP
  logic [MAX_BEAT_HEADERS-1:0][3:0] tag_placed;
  logic [MAX_BEAT_HEADERS-1:0] tag_refused;
  logic [3:0] continuing_placed;
  logic continuing_refused;

  // The carried TLP's granules lead the beat, so they take the first kept
  // positions and the placement limit alone gives their count. A count over
  // the granules would put an adder chain on the end count path.
  logic [3:0] continuing_kept;

  assign continuing_kept = open_suppressed_q ? '0 : carried_kept_q4;
  assign continuing_refused = continuing_kept > placed;
  assign continuing_placed = continuing_refused ? placed : continuing_kept;

  always_comb begin
    tag_placed  = '0;
    tag_refused = '0;
    for (int unsigned slot = 0; slot < MAX_BEAT_GRANULES; slot++) begin
      for (int unsigned tag = 0; tag < MAX_BEAT_HEADERS; tag++) begin
        if (granule_tag[slot] == 4'(tag)) begin
          tag_placed[tag]  = tag_placed[tag] + 4'(granule_placed[slot]);
          tag_refused[tag] = tag_refused[tag] || granule_refused[slot];
        end
      end
    end
  end

  // Where each TLP of the beat puts its first granule
  logic [MAX_BEAT_HEADERS-1:0][4:0] first_position;

  always_comb begin
    for (int unsigned slot = 0; slot < MAX_BEAT_HEADERS; slot++) begin
      logic [3:0] kept_before;
      kept_before = '0;
      for (int unsigned ahead = 0; ahead <= MAX_BEAT_GRANULES; ahead++) begin
        if (beat_hdr_q4[slot].granules_before == 4'(ahead)) begin
          kept_before = kept_ahead[ahead];
        end
      end
      first_position[slot] = 5'(position_q) + 5'((kept_before < placed) ? kept_before : placed);
    end
  end

  // Write headers, start details and records. Records go to the order queues in
  // turn, apart from the header banks, so the check stage reads them in arrival order.
  logic [HDR_BANK_W-1:0] record_lane_q;
  logic [3:0] hdr_total;
  start_info_t [MAX_BEAT_HEADERS-1:0] hdr_start;

  always_comb begin
    store_record_push = '0;
    store_record = '0;
    hdr_total = '0;
    for (int unsigned slot = 0; slot < MAX_BEAT_HEADERS; slot++) begin
      hdr_total = hdr_total + 4'(beat_hdr_valid_q4[slot]);
    end
    for (int unsigned bank = 0; bank < RX_HDR_BANKS; bank++) begin
      for (int unsigned slot = 0; slot < MAX_BEAT_HEADERS; slot++) begin
        if (beat_hdr_valid_q4[slot] && record_lane_q + HDR_BANK_W'(slot) == HDR_BANK_W'(bank)) begin
          store_record_push[bank] = 1'b1;
          store_record[bank] = '{
              stored: hdr_stored_q4[slot],
              cfg_write: beat_hdr_q4[slot].cfg_write,
              bank: hdr_bank_q4[slot],
              row: hdr_index_row(hdr_index_q4[slot]),
              group_row:
              (
              first_position[slot] < 5'd8
              ) ?
              active_row_q
              :
              group_head_index[(first_position[slot]<5'd16)?0 : 1]
          };
        end
      end
    end
  end

  always_comb begin
    for (int unsigned slot = 0; slot < MAX_BEAT_HEADERS; slot++) begin
      hdr_start[slot] = '{
          first_bank: first_position[slot][2:0],
          tlp_class: beat_hdr_q4[slot].tlp_class,
          credits: beat_hdr_q4[slot].credits
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_lane_q <= '0;
    end else if (beat) begin
      record_lane_q <= record_lane_q + HDR_BANK_W'(hdr_total);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_hdr_write_q4 <= '0;
    end else begin
      store_hdr_write_q4 <= hdr_pop;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < MAX_BEAT_HEADERS; slot++) begin
      if (hdr_stored[slot]) begin
        store_hdr_row_q4[hdr_bank[slot]]  <= hdr_index_row(hdr_index[slot]);
        store_hdr_data_q4[hdr_bank[slot]] <= parse_store_hdr_q3[slot].hdr;
      end
    end
  end

  // Write granules to their sub-banks
  logic [MAX_BEAT_GRANULES-1:0][RX_GRANULE_BITS-1:0] granule_data;

  always_comb begin
    for (int unsigned slot = 0; slot < MAX_BEAT_GRANULES; slot++) begin
      granule_data[slot] = beat_granule_q4[slot].data;
    end
  end

  pza_ingress_store_payload u_payload (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .position              (position_q),
      .granule_placed        (granule_placed),
      .granule_position      (granule_position),
      .granule_data          (granule_data),
      .granule_head_addr     (granule_head_addr),
      .store_payload_write_q5(store_payload_write_q5),
      .store_payload_addr_q5 (store_payload_addr_q5),
      .store_payload_data_q5 (store_payload_data_q5)
  );

  // Group table and link table writes from the queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_group_write_q5 <= 1'b0;
    end else begin
      store_group_write_q5 <= pending_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (pending_pop) begin
      store_group_index_q5 <= pending_q[0].index;
      store_group_data_q5  <= pack_group_row(pending_q[0].row);
      store_link_next_q5   <= pending_q[0].next;
    end
  end

  // Track the TLP that runs into the next beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_valid_q <= 1'b0;
      open_stored_q <= 1'b0;
      open_suppressed_q <= 1'b0;
      open_index_q <= '0;
      open_placed_q <= '0;
    end else if (beat) begin
      if (beat_hdr_valid_q4 != '0 && !hdr_ends_here_q4[last_hdr_slot_q4]) begin
        open_valid_q <= 1'b1;
        open_stored_q <= hdr_stored_q4[last_hdr_slot_q4];
        open_suppressed_q <= tag_refused[last_hdr_slot_q4];
        open_index_q <= hdr_index_q4[last_hdr_slot_q4];
        open_placed_q <= granule_count_t'(tag_placed[last_hdr_slot_q4]);
      end else if (open_valid_q && !continuing_ends_q4) begin
        open_suppressed_q <= open_suppressed_q || continuing_refused;
        open_placed_q <= open_placed_q + granule_count_t'(continuing_placed);
      end else begin
        open_valid_q <= 1'b0;
      end
    end
  end

  // End status, per-header tables, credits and errors
  pza_ingress_store_end #(
      .QUADS(QUADS)
  ) u_end (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .beat_valid_q4             (beat_valid_q4),
      .beat_force_end_q4         (beat_force_end_q4),
      .beat_hdr_valid_q4         (beat_hdr_valid_q4),
      .beat_end_valid_q4         (beat_end_valid_q4),
      .beat_end_q4               (beat_end_q4),
      .hdr_stored                (hdr_stored_q4),
      .hdr_index                 (hdr_index_q4),
      .beat_granule_q4           (beat_granule_q4),
      .granule_placed            (granule_placed),
      .granule_tag               (granule_tag),
      .hdr_bank                  (hdr_bank_q4),
      .hdr_start                 (hdr_start),
      .tag_placed                (tag_placed),
      .tag_refused               (tag_refused),
      .continuing_placed         (continuing_placed),
      .continuing_refused        (continuing_refused),
      .open_valid                (open_valid_q),
      .open_stored               (open_stored_q),
      .open_suppressed           (open_suppressed_q),
      .open_index                (open_index_q),
      .open_placed               (open_placed_q),
      .reader_start_read         (reader_start_read),
      .reader_start_row          (reader_start_row),
      .store_reader_start_info   (store_reader_start_info),
      .check_first_read          (check_first_read),
      .check_first_row           (check_first_row),
      .store_check_first_dw      (store_check_first_dw),
      .reader_count_read         (reader_count_read),
      .reader_count_row          (reader_count_row),
      .store_reader_count        (store_reader_count),
      .store_end_status          (store_end_status),
      .store_status_write        (store_status_write),
      .store_status_row          (store_status_row),
      .store_status_next         (store_status_next),
      .credit_store_check        (credit_store_check),
      .credit_store_hdr_headroom (credit_store_hdr_headroom),
      .credit_store_data_headroom(credit_store_data_headroom),
      .store_consumed_hdr        (store_consumed_hdr),
      .store_consumed_data       (store_consumed_data),
      .store_released_hdr        (store_released_hdr),
      .store_released_data       (store_released_data),
      .store_overflow            (store_overflow),
      .store_truncated           (store_truncated),
      .store_count               (store_count)
  );

  // Open TLP seen by the reader two cycles late, like its granules
  logic [1:0] open_delay_valid_q;
  hdr_index_t [1:0] open_delay_index_q;
  granule_count_t [1:0] open_delay_placed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_delay_valid_q  <= '0;
      open_delay_index_q  <= '0;
      open_delay_placed_q <= '0;
    end else begin
      open_delay_valid_q  <= {open_delay_valid_q[0], open_valid_q && open_stored_q};
      open_delay_index_q  <= {open_delay_index_q[0], open_index_q};
      open_delay_placed_q <= {open_delay_placed_q[0], open_placed_q};
    end
  end

  assign store_open_valid = open_delay_valid_q[1];
  assign store_open_index = open_delay_index_q[1];
  assign store_open_placed = open_delay_placed_q[1];
  assign store_active_row = active_row_q;
  assign store_active_entries = active_entries_q;

endmodule
