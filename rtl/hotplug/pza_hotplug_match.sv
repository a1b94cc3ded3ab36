// Tracker key match for completions

module pza_hotplug_match #(
    parameter int unsigned ENTRIES = 256,
    parameter int unsigned GROUP_SIZE = 16,
    parameter int unsigned KEY_W = 26,
    localparam int unsigned IndexWidth = $clog2(ENTRIES),
    localparam int unsigned Groups = ENTRIES / GROUP_SIZE,
    localparam int unsigned GroupWidth = (Groups > 1) ? $clog2(Groups) : 1,
    localparam int unsigned OffsetWidth = $clog2(GROUP_SIZE)
) (
    input logic clk,
    input logic rst_n,

    // Table state
    input logic [ENTRIES-1:0] entry_valid,
    input logic [ENTRIES-1:0][KEY_W-1:0] entry_key,
    input logic [ENTRIES-1:0] entry_freeing,

    // Last completion of a request, registered
    input logic lookup_valid,
    input logic [KEY_W-1:0] lookup_key,

    // Lowest matching entry, four cycles later
    output logic found_valid,
    output logic [IndexWidth-1:0] found_index,
    output logic busy
);

  logic compare_valid_q2;
  logic [ENTRIES-1:0] match_q2;
  logic [ENTRIES-1:0] match_live;
  logic group_valid_q3;
  logic [Groups-1:0] group_found;
  logic [Groups-1:0][OffsetWidth-1:0] group_offset;
  logic [Groups-1:0] group_found_q3;
  logic [Groups-1:0][OffsetWidth-1:0] group_offset_q3;
  logic [GroupWidth-1:0] chosen_group;
  logic chosen_found;
  logic [IndexWidth-1:0] chosen_index;
  logic found_valid_q4;
  logic [IndexWidth-1:0] found_index_q4;

  // Compare the key with every valid entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compare_valid_q2 <= 1'b0;
    end else begin
      compare_valid_q2 <= lookup_valid;
    end
  end

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_compare
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        match_q2[entry] <= 1'b0;
      end else if (lookup_valid || compare_valid_q2) begin
        match_q2[entry] <= lookup_valid && entry_valid[entry] && !entry_freeing[entry]
            && entry_key[entry] == lookup_key;
      end
    end
  end

  // Drop entries freed since the compare, then find the first match of each group
  assign match_live = match_q2 & ~entry_freeing;

  always_comb begin
    for (int group = 0; group < Groups; group++) begin
      group_found[group]  = 1'b0;
      group_offset[group] = '0;
      for (int offset = GROUP_SIZE - 1; offset >= 0; offset--) begin
        if (match_live[group*GROUP_SIZE+offset]) begin
          group_found[group]  = 1'b1;
          group_offset[group] = OffsetWidth'(offset);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_valid_q3  <= 1'b0;
      group_found_q3  <= '0;
      group_offset_q3 <= '0;
    end else begin
      group_valid_q3 <= compare_valid_q2;
      if (compare_valid_q2 || group_valid_q3) begin
        group_found_q3  <= compare_valid_q2 ? group_found : '0;
        group_offset_q3 <= group_offset;
      end
    end
  end

  // Choose the lowest group
  always_comb begin
    chosen_group = '0;
    chosen_found = 1'b0;
    for (int group = Groups - 1; group >= 0; group--) begin
      if (group_found_q3[group]) begin
        chosen_group = GroupWidth'(group);
        chosen_found = 1'b1;
      end
    end
  end

  if (Groups > 1) begin : g_grouped
    assign chosen_index = {chosen_group, group_offset_q3[chosen_group]};
  end else begin : g_single
    assign chosen_index = group_offset_q3[0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_valid_q4 <= 1'b0;
      found_index_q4 <= '0;
    end else begin
      found_valid_q4 <= group_valid_q3 && chosen_found;
      if (group_valid_q3) begin
        found_index_q4 <= chosen_index;
      end
    end
  end

  assign found_valid = found_valid_q4;
  assign found_index = found_index_q4;

  assign busy = lookup_valid || compare_valid_q2 || group_valid_q3 || found_valid_q4;

endmodule
