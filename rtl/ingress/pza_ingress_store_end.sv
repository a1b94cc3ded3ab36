// Receive buffer per-header tables

module pza_ingress_store_end
  import pza_pkg::*;
  import pza_ingress_pkg::*;
#(
    parameter int unsigned QUADS = 4,
    localparam int unsigned HEADERS = QUADS * RX_HDR_ROWS * RX_HDR_BANKS,
    localparam int unsigned HDR_BANK_ROWS = QUADS * RX_HDR_ROWS,
    localparam int unsigned STATUS_ENTRIES = 2 ** $clog2(HEADERS)
) (
    input logic clk,
    input logic rst_n,

    // Beat after header placement
    input logic beat_valid_q4,
    input logic beat_force_end_q4,
    input logic [MAX_BEAT_HEADERS-1:0] beat_hdr_valid_q4,
    input logic [MAX_BEAT_HEADERS-1:0] beat_end_valid_q4,
    input parse_end_t [MAX_BEAT_HEADERS-1:0] beat_end_q4,

    // Headers stored and granules placed in this beat
    input logic [MAX_BEAT_HEADERS-1:0] hdr_stored,
    input hdr_index_t [MAX_BEAT_HEADERS-1:0] hdr_index,
    input logic [MAX_BEAT_HEADERS-1:0][HDR_BANK_W-1:0] hdr_bank,
    input start_info_t [MAX_BEAT_HEADERS-1:0] hdr_start,
    input parse_granule_t [MAX_BEAT_GRANULES-1:0] beat_granule_q4,
    input logic [MAX_BEAT_GRANULES-1:0] granule_placed,
    input logic [MAX_BEAT_GRANULES-1:0][3:0] granule_tag,
    input logic [MAX_BEAT_HEADERS-1:0][3:0] tag_placed,
    input logic [MAX_BEAT_HEADERS-1:0] tag_refused,
    input logic [3:0] continuing_placed,
    input logic continuing_refused,

    // TLP carried in from the last beat
    input logic open_valid,
    input logic open_stored,
    input logic open_suppressed,
    input hdr_index_t open_index,
    input granule_count_t open_placed,

    // Start details, read by the reader
    input logic [RX_HDR_BANKS-1:0] reader_start_read,
    input hdr_row_t [RX_HDR_BANKS-1:0] reader_start_row,
    output start_info_t [RX_HDR_BANKS-1:0] store_reader_start_info,

    // First payload DW, read by the check stage
    input logic [RX_HDR_BANKS-1:0] check_first_read,
    input hdr_row_t [RX_HDR_BANKS-1:0] check_first_row,
    output logic [RX_HDR_BANKS-1:0][DW_BITS-1:0] store_check_first_dw,

    // Final granule counts, read by the reader
    input logic [RX_HDR_BANKS-1:0] reader_count_read,
    input hdr_row_t [RX_HDR_BANKS-1:0] reader_count_row,
    output granule_count_t [RX_HDR_BANKS-1:0] store_reader_count,

    // End status of every header, padded to a power of two
    output end_status_t [STATUS_ENTRIES-1:0] store_end_status,
    output logic [RX_HDR_BANKS-1:0] store_status_write,
    output logic [RX_HDR_BANKS-1:0][$clog2(STATUS_ENTRIES)-4:0] store_status_row,
    output end_status_t [RX_HDR_BANKS-1:0] store_status_next,

    // Credits left to the partner, checked against every TLP that ends good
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

  localparam int unsigned ROW_W = $clog2(HDR_BANK_ROWS);

  // Row of a header within its bank, the quads adding depth. The dense row has
  // room for the widest slot, so its high bits stay unused in narrower ones.
  function automatic logic [ROW_W-1:0] bank_address(hdr_row_t row);
    /* verilator lint_off UNUSEDSIGNAL */
    logic [HDR_DENSE_ROW_W-1:0] dense;
    /* verilator lint_on UNUSEDSIGNAL */
    dense = hdr_row_dense(row);
    return dense[ROW_W-1:0];
  endfunction

  // Row of a header index, which holds the dense row above the bank
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [ROW_W-1:0] index_row(hdr_index_t index);
    return index[HDR_BANK_W+:ROW_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int unsigned CONTINUING = MAX_BEAT_HEADERS;

  logic beat;
  assign beat = beat_valid_q4;

  // Finish the TLPs that end in this beat
  logic [MAX_BEAT_HEADERS-1:0] end_known;
  hdr_index_t [MAX_BEAT_HEADERS-1:0] end_index;
  end_status_t [MAX_BEAT_HEADERS-1:0] end_state;
  granule_count_t [MAX_BEAT_HEADERS-1:0] end_count;

  always_comb begin
    for (int unsigned slot = 0; slot < MAX_BEAT_HEADERS; slot++) begin
      end_state[slot] = '0;
      if (beat_end_q4[slot].continuing) begin
        end_known[slot] = beat_end_valid_q4[slot] && open_valid && open_stored;
        end_index[slot] = open_index;
        end_count[slot] = open_placed + granule_count_t'(continuing_placed);
        end_state[slot].overflow = open_suppressed || continuing_refused;
      end else begin
        end_known[slot] = beat_end_valid_q4[slot] && beat_end_q4[slot].has_header &&
            hdr_stored[beat_end_q4[slot].header];
        end_index[slot] = hdr_index[beat_end_q4[slot].header];
        end_count[slot] = granule_count_t'(tag_placed[beat_end_q4[slot].header]);
        end_state[slot].overflow = tag_refused[beat_end_q4[slot].header];
      end
      end_state[slot].done = 1'b1;
      end_state[slot].link_good = beat_end_q4[slot].link_good;
      end_state[slot].length_ok = beat_end_q4[slot].length_ok;
    end
  end

  // Force the open TLP bad when the link drops
  logic force_known;
  assign force_known = beat_force_end_q4 && open_valid && open_stored;

  // Gather end writes per header bank. The TLPs that end in one beat sit in
  // different banks, so each bank takes at most one.

  logic [RX_HDR_BANKS-1:0] bank_end_write;
  logic [RX_HDR_BANKS-1:0][ROW_W-1:0] bank_end_row;
  end_status_t [RX_HDR_BANKS-1:0] bank_end_state;
  logic [RX_HDR_BANKS-1:0] bank_clear;
  logic [RX_HDR_BANKS-1:0][ROW_W-1:0] bank_clear_row;

  always_comb begin
    bank_end_write = '0;
    bank_end_row   = '0;
    bank_end_state = '0;
    for (int unsigned slot = 0; slot < MAX_BEAT_HEADERS; slot++) begin
      if (end_known[slot]) begin
        bank_end_write[hdr_index_bank(end_index[slot])] = 1'b1;
        bank_end_row[hdr_index_bank(end_index[slot])]   = index_row(end_index[slot]);
        bank_end_state[hdr_index_bank(end_index[slot])] = end_state[slot];
      end
    end
    if (force_known) begin
      bank_end_write[hdr_index_bank(open_index)] = 1'b1;
      bank_end_row[hdr_index_bank(open_index)] = index_row(open_index);
      bank_end_state[hdr_index_bank(open_index)] = '{done: 1'b1, link_good: 1'b0, length_ok: 1'b0,
                                                     overflow: open_suppressed};
    end
  end

  always_comb begin
    bank_clear = '0;
    bank_clear_row = '0;
    for (int unsigned slot = 0; slot < MAX_BEAT_HEADERS; slot++) begin
      if (hdr_stored[slot]) begin
        bank_clear[hdr_bank[slot]] = 1'b1;
        bank_clear_row[hdr_bank[slot]] = index_row(hdr_index[slot]);
      end
    end
  end

  // Credits each TLP of the beat takes, counting the earlier TLPs of its class
  logic [MAX_BEAT_HEADERS-1:0] counted;
  logic [MAX_BEAT_HEADERS-1:0][3:0] hdr_prefix;
  logic [MAX_BEAT_HEADERS-1:0][12:0] data_prefix;

  always_comb begin
    for (int unsigned slot = 0; slot < MAX_BEAT_HEADERS; slot++) begin
      counted[slot] = beat_end_valid_q4[slot] && beat_end_q4[slot].link_good &&
          beat_end_q4[slot].has_header;
    end
    for (int unsigned slot = 0; slot < MAX_BEAT_HEADERS; slot++) begin
      hdr_prefix[slot]  = '0;
      data_prefix[slot] = '0;
      for (int unsigned earlier = 0; earlier <= slot; earlier++) begin
        if (counted[earlier] && beat_end_q4[earlier].tlp_class == beat_end_q4[slot].tlp_class) begin
          hdr_prefix[slot]  = hdr_prefix[slot] + 1'b1;
          data_prefix[slot] = data_prefix[slot] + 13'(beat_end_q4[earlier].credits);
        end
      end
    end
  end

  // Stage the sums with the bank each known end writes
  logic [MAX_BEAT_HEADERS-1:0] counted_q5;
  logic [MAX_BEAT_HEADERS-1:0] known_q5;
  logic [MAX_BEAT_HEADERS-1:0][HDR_BANK_W-1:0] end_bank_q5;
  tlp_class_e [MAX_BEAT_HEADERS-1:0] end_class_q5;
  logic [MAX_BEAT_HEADERS-1:0][3:0] hdr_prefix_q5;
  logic [MAX_BEAT_HEADERS-1:0][12:0] data_prefix_q5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counted_q5 <= '0;
      known_q5   <= '0;
    end else begin
      counted_q5 <= counted;
      known_q5   <= end_known;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < MAX_BEAT_HEADERS; slot++) begin
      end_bank_q5[slot] <= hdr_index_bank(end_index[slot]);
      end_class_q5[slot] <= beat_end_q4[slot].tlp_class;
      hdr_prefix_q5[slot] <= hdr_prefix[slot];
      data_prefix_q5[slot] <= data_prefix[slot];
    end
  end

  // Compare with the headroom left before this beat
  logic [MAX_BEAT_HEADERS-1:0] beyond_credits;
  logic [RX_HDR_BANKS-1:0] bank_beyond_credits;

  function automatic logic exceeds(headroom_t headroom, logic [12:0] taken);
    return headroom[HEADROOM_W-1] || (headroom_t'(taken) > headroom);
  endfunction

  // Select by comparing indexes, so that no class code past the last class
  // reads outside the table
  function automatic headroom_t class_headroom(class_headroom_t table_in, tlp_class_e tlp_class);
    headroom_t value;
    value = table_in[0];
    for (int unsigned index = 1; index < NUM_CLASSES; index++) begin
      if (tlp_class == tlp_class_e'(index)) value = table_in[index];
    end
    return value;
  endfunction

  always_comb begin
    bank_beyond_credits = '0;
    for (int unsigned slot = 0; slot < MAX_BEAT_HEADERS; slot++) begin
      beyond_credits[slot] = credit_store_check && counted_q5[slot] &&
          (exceeds(class_headroom(credit_store_hdr_headroom, end_class_q5[slot]),
                   13'(hdr_prefix_q5[slot])) || exceeds(
           class_headroom(credit_store_data_headroom, end_class_q5[slot]), data_prefix_q5[slot]));
      if (beyond_credits[slot] && known_q5[slot]) bank_beyond_credits[end_bank_q5[slot]] = 1'b1;
    end
  end

  // Delay end status two cycles so the granules are in their banks first
  logic [1:0][RX_HDR_BANKS-1:0] end_delay_write_q;
  logic [1:0][RX_HDR_BANKS-1:0][ROW_W-1:0] end_delay_row_q;
  end_status_t [1:0][RX_HDR_BANKS-1:0] end_delay_state_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_delay_write_q <= '0;
    end else begin
      end_delay_write_q <= {end_delay_write_q[0], bank_end_write};
    end
  end

  always_ff @(posedge clk) begin
    end_delay_row_q <= {end_delay_row_q[0], bank_end_row};
    end_delay_state_q[0] <= bank_end_state;
    end_delay_state_q[1] <= end_delay_state_q[0];
    for (int unsigned bank = 0; bank < RX_HDR_BANKS; bank++) begin
      if (bank_beyond_credits[bank]) end_delay_state_q[1][bank].overflow <= 1'b1;
    end
  end

  // Decode the written rows from eight-row groups, so each entry takes one gate
  localparam int unsigned GROUPS = (HDR_BANK_ROWS + 7) / 8;

  function automatic logic [HDR_BANK_ROWS-1:0] row_select(logic write, logic [ROW_W-1:0] row);
    logic [GROUPS-1:0] group;
    logic [7:0] member;
    logic [HDR_BANK_ROWS-1:0] select;
    for (int unsigned index = 0; index < GROUPS; index++) begin
      group[index] = write && (row[ROW_W-1:3] == (ROW_W - 3)'(index));
    end
    for (int unsigned index = 0; index < 8; index++) begin
      member[index] = (row[2:0] == 3'(index));
    end
    for (int unsigned index = 0; index < HDR_BANK_ROWS; index++) begin
      select[index] = group[index/8] && member[index%8];
    end
    return select;
  endfunction

  logic [RX_HDR_BANKS-1:0][HDR_BANK_ROWS-1:0] end_select;
  logic [RX_HDR_BANKS-1:0][HDR_BANK_ROWS-1:0] clear_select;

  always_comb begin
    for (int unsigned bank = 0; bank < RX_HDR_BANKS; bank++) begin
      end_select[bank]   = row_select(end_delay_write_q[1][bank], end_delay_row_q[1][bank]);
      clear_select[bank] = row_select(bank_clear[bank], bank_clear_row[bank]);
    end
  end

  // End status per header, cleared when the header is stored again
  end_status_t [RX_HDR_BANKS-1:0][HDR_BANK_ROWS-1:0] status_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < RX_HDR_BANKS; bank++) begin
        for (int unsigned row = 0; row < HDR_BANK_ROWS; row++) begin
          if (end_select[bank][row]) begin
            status_q[bank][row] <= end_delay_state_q[1][bank];
          end else if (clear_select[bank][row]) begin
            status_q[bank][row] <= '0;
          end
        end
      end
    end
  end

  // Lay the table out by header index, row above bank, with zeros past the last row
  always_comb begin
    store_end_status = '0;
    for (int unsigned row = 0; row < HDR_BANK_ROWS; row++) begin
      for (int unsigned bank = 0; bank < RX_HDR_BANKS; bank++) begin
        store_end_status[row*RX_HDR_BANKS+bank] = status_q[bank][row];
      end
    end
  end

  // Show the status written this cycle, so the reader can keep its own copies
  always_comb begin
    for (int unsigned bank = 0; bank < RX_HDR_BANKS; bank++) begin
      store_status_write[bank] = end_delay_write_q[1][bank];
      store_status_row[bank]   = end_delay_row_q[1][bank];
      store_status_next[bank]  = end_delay_state_q[1][bank];
    end
  end

  // Start details per header, read by the reader
  logic [RX_HDR_BANKS-1:0] start_write;
  logic [RX_HDR_BANKS-1:0][ROW_W-1:0] start_row;
  start_info_t [RX_HDR_BANKS-1:0] start_data;

  always_comb begin
    start_write = '0;
    start_row   = '0;
    start_data  = '0;
    for (int unsigned slot = 0; slot < MAX_BEAT_HEADERS; slot++) begin
      if (hdr_stored[slot]) begin
        start_write[hdr_bank[slot]] = 1'b1;
        start_row[hdr_bank[slot]]   = index_row(hdr_index[slot]);
        start_data[hdr_bank[slot]]  = hdr_start[slot];
      end
    end
  end

  for (genvar bank = 0; bank < RX_HDR_BANKS; bank++) begin : g_start_info
    pza_ram_2p #(
        .WIDTH    ($bits(start_info_t)),
        .DEPTH    (HDR_BANK_ROWS),
        .FLOP_BITS(TABLE_FLOP_BITS)
    ) u_start (
        .clk          (clk),
        .read_enable  (reader_start_read[bank]),
        .read_address (bank_address(reader_start_row[bank])),
        .read_data    (store_reader_start_info[bank]),
        .write_enable (start_write[bank]),
        .write_address(start_row[bank]),
        .write_data   (start_data[bank])
    );
  end

  // Final granule count per header, read by the reader
  logic [RX_HDR_BANKS-1:0] count_write;
  logic [RX_HDR_BANKS-1:0][ROW_W-1:0] count_row;
  granule_count_t [RX_HDR_BANKS-1:0] count_data;

  always_comb begin
    count_write = '0;
    count_row   = '0;
    count_data  = '0;
    for (int unsigned slot = 0; slot < MAX_BEAT_HEADERS; slot++) begin
      if (end_known[slot]) begin
        count_write[hdr_index_bank(end_index[slot])] = 1'b1;
        count_row[hdr_index_bank(end_index[slot])]   = index_row(end_index[slot]);
        count_data[hdr_index_bank(end_index[slot])]  = end_count[slot];
      end
    end
    if (force_known) begin
      count_write[hdr_index_bank(open_index)] = 1'b1;
      count_row[hdr_index_bank(open_index)]   = index_row(open_index);
      count_data[hdr_index_bank(open_index)]  = open_placed;
    end
  end

  // Write the table a cycle after placement, to keep the counts off the
  // placement path. The reader asks for a count only after the end status,
  // which comes a cycle later still.
  logic [RX_HDR_BANKS-1:0] count_write_q;
  logic [RX_HDR_BANKS-1:0][ROW_W-1:0] count_row_q;
  granule_count_t [RX_HDR_BANKS-1:0] count_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_write_q <= '0;
    end else begin
      count_write_q <= count_write;
    end
  end

  always_ff @(posedge clk) begin
    count_row_q  <= count_row;
    count_data_q <= count_data;
  end

  for (genvar bank = 0; bank < RX_HDR_BANKS; bank++) begin : g_count
    pza_ram_2p #(
        .WIDTH    (GRANULE_COUNT_W),
        .DEPTH    (HDR_BANK_ROWS),
        .FLOP_BITS(TABLE_FLOP_BITS)
    ) u_count (
        .clk          (clk),
        .read_enable  (reader_count_read[bank]),
        .read_address (bank_address(reader_count_row[bank])),
        .read_data    (store_reader_count[bank]),
        .write_enable (count_write_q[bank]),
        .write_address(count_row_q[bank]),
        .write_data   (count_data_q[bank])
    );
  end

  // First payload DW of every TLP, for requests the switch consumes. The
  // placement and the header banks of the beat are registered first and the
  // table is written a cycle later, because the bank select does not fit in the
  // placement cycle. The check stage reads the table no earlier than two cycles
  // after the end status, so it never sees the old word.
  logic [MAX_BEAT_GRANULES-1:0] granule_placed_q;
  logic [MAX_BEAT_GRANULES-1:0][3:0] granule_tag_q;
  logic [MAX_BEAT_GRANULES-1:0][DW_BITS-1:0] granule_first_q;
  logic [MAX_BEAT_HEADERS-1:0][HDR_BANK_W-1:0] hdr_bank_q;
  logic [MAX_BEAT_HEADERS-1:0][ROW_W-1:0] hdr_row_q;
  logic open_first_q;
  hdr_index_t open_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granule_placed_q <= '0;
    end else begin
      granule_placed_q <= beat ? granule_placed : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (beat) begin
      for (int unsigned slot = 0; slot < MAX_BEAT_GRANULES; slot++) begin
        granule_tag_q[slot]   <= granule_tag[slot];
        granule_first_q[slot] <= beat_granule_q4[slot].data[DW_BITS-1:0];
      end
      for (int unsigned slot = 0; slot < MAX_BEAT_HEADERS; slot++) begin
        hdr_bank_q[slot] <= hdr_bank[slot];
        hdr_row_q[slot]  <= index_row(hdr_index[slot]);
      end
      open_first_q <= (open_placed == '0);
      open_index_q <= open_index;
    end
  end

  logic [RX_HDR_BANKS-1:0] dw0_write;
  logic [RX_HDR_BANKS-1:0][ROW_W-1:0] dw0_row;
  logic [RX_HDR_BANKS-1:0][DW_BITS-1:0] dw0_data;

  always_comb begin
    dw0_write = '0;
    dw0_row   = '0;
    dw0_data  = '0;
    for (int slot = MAX_BEAT_GRANULES - 1; slot >= 0; slot--) begin
      if (granule_placed_q[slot]) begin
        if (granule_tag_q[slot] == 4'(CONTINUING)) begin
          if (open_first_q) begin
            dw0_write[hdr_index_bank(open_index_q)] = 1'b1;
            dw0_row[hdr_index_bank(open_index_q)]   = index_row(open_index_q);
            dw0_data[hdr_index_bank(open_index_q)]  = granule_first_q[slot];
          end
        end else begin
          dw0_write[hdr_bank_q[granule_tag_q[slot][2:0]]] = 1'b1;
          dw0_row[hdr_bank_q[granule_tag_q[slot][2:0]]]   = hdr_row_q[granule_tag_q[slot][2:0]];
          dw0_data[hdr_bank_q[granule_tag_q[slot][2:0]]]  = granule_first_q[slot];
        end
      end
    end
  end

  for (genvar bank = 0; bank < RX_HDR_BANKS; bank++) begin : g_first
    pza_ram_2p #(
        .WIDTH    (DW_BITS),
        .DEPTH    (HDR_BANK_ROWS),
        .FLOP_BITS(TABLE_FLOP_BITS)
    ) u_first (
        .clk          (clk),
        .read_enable  (check_first_read[bank]),
        .read_address (bank_address(check_first_row[bank])),
        .read_data    (store_check_first_dw[bank]),
        .write_enable (dw0_write[bank]),
        .write_address(dw0_row[bank]),
        .write_data   (dw0_data[bank])
    );
  end

  // Add the credits of a beat as a tree. A chain of eight additions behind the
  // end decision did not fit the cycle.
  function automatic logic [12:0] credit_total(logic [MAX_BEAT_HEADERS-1:0][12:0] terms);
    logic [MAX_BEAT_HEADERS-1:0][12:0] level;
    level = terms;
    for (int unsigned width = MAX_BEAT_HEADERS; width > 1; width = (width + 1) / 2) begin
      for (int unsigned index = 0; index < (width + 1) / 2; index++) begin
        level[index] = (2 * index + 1 < width) ? level[2*index] + level[2*index+1] : level[2*index];
      end
    end
    return level[0];
  endfunction

  // Credits by class at the good end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_consumed_hdr  <= '0;
      store_consumed_data <= '0;
      store_released_hdr  <= '0;
      store_released_data <= '0;
    end else begin
      for (int unsigned class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        logic [3:0] hdr_sum;
        logic [12:0] data_sum;
        logic [3:0] hdr_free;
        logic [MAX_BEAT_HEADERS-1:0][12:0] free_credits;
        hdr_sum = '0;
        data_sum = '0;
        hdr_free = '0;
        free_credits = '0;
        for (int unsigned slot = 0; slot < MAX_BEAT_HEADERS; slot++) begin
          if (beat_end_valid_q4[slot] && beat_end_q4[slot].link_good && beat_end_q4[slot].has_header &&
              beat_end_q4[slot].tlp_class == tlp_class_e'(class_index)) begin
            hdr_sum  = hdr_sum + 1'b1;
            data_sum = data_sum + 13'(beat_end_q4[slot].credits);
            if (!end_known[slot]) begin
              hdr_free = hdr_free + 1'b1;
              free_credits[slot] = 13'(beat_end_q4[slot].credits);
            end
          end
        end
        store_consumed_hdr[class_index]  <= hdr_sum;
        store_consumed_data[class_index] <= data_sum;
        store_released_hdr[class_index]  <= hdr_free;
        store_released_data[class_index] <= credit_total(free_credits);
      end
    end
  end

  // Errors and traffic counts
  logic [12:0] count_backlog_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_overflow <= 1'b0;
      store_truncated <= 1'b0;
      store_count <= '0;
      count_backlog_q <= '0;
    end else begin
      logic [3:0] tlps;
      logic [12:0] dws;
      logic truncated;
      logic [12:0] backlog;
      tlps = '0;
      dws = '0;
      truncated = 1'b0;
      for (int unsigned slot = 0; slot < MAX_BEAT_HEADERS; slot++) begin
        if (beat_end_valid_q4[slot] && beat_end_q4[slot].link_good) begin
          tlps = tlps + 1'b1;
          dws = dws + 13'(beat_end_q4[slot].dws);
          truncated = truncated || !beat_end_q4[slot].has_header;
        end
      end
      backlog = count_backlog_q + dws;
      store_overflow <= (beat && ((tag_refused != '0) || continuing_refused ||
                                  ((beat_hdr_valid_q4 & ~hdr_stored) != '0))) ||
          (beyond_credits != '0);
      store_truncated <= truncated;
      store_count.tlps <= tlps;
      store_count.dws <= (backlog > 13'd63) ? 6'd63 : backlog[5:0];
      count_backlog_q <= (backlog > 13'd63) ? backlog - 13'd63 : '0;
    end
  end

endmodule
