// Tracker free-entry picker

module pza_hotplug_pick #(
    parameter int unsigned ENTRIES = 256,
    parameter int unsigned GROUP_SIZE = 16,
    localparam int unsigned IndexWidth = $clog2(ENTRIES),
    localparam int unsigned Groups = ENTRIES / GROUP_SIZE,
    localparam int unsigned GroupWidth = (Groups > 1) ? $clog2(Groups) : 1,
    localparam int unsigned OffsetWidth = $clog2(GROUP_SIZE)
) (
    input logic clk,
    input logic rst_n,

    // Entries taken or reserved
    input logic [ENTRIES-1:0] busy,

    // Pick one index a cycle when allowed
    input logic pick_enable,
    output logic pick_valid,
    output logic [IndexWidth-1:0] pick_index
);

  logic [Groups-1:0] first_found;
  logic [Groups-1:0][OffsetWidth-1:0] first_offset;
  logic [Groups-1:0] second_found;
  logic [Groups-1:0][OffsetWidth-1:0] second_offset;
  logic [Groups-1:0] first_found_q1;
  logic [Groups-1:0][OffsetWidth-1:0] first_offset_q1;
  logic [Groups-1:0] second_found_q1;
  logic [Groups-1:0][OffsetWidth-1:0] second_offset_q1;
  logic last_pick_valid_q;
  logic [IndexWidth-1:0] last_pick_index_q;
  logic [Groups-1:0] candidate_found;
  logic [Groups-1:0][OffsetWidth-1:0] candidate_offset;
  logic [GroupWidth-1:0] chosen_group;
  logic chosen_found;

  // Find the first two free entries of each group
  always_comb begin
    for (int group = 0; group < Groups; group++) begin
      first_found[group]   = 1'b0;
      first_offset[group]  = '0;
      second_found[group]  = 1'b0;
      second_offset[group] = '0;
      for (int offset = GROUP_SIZE - 1; offset >= 0; offset--) begin
        if (!busy[group*GROUP_SIZE+offset]) begin
          second_found[group]  = first_found[group];
          second_offset[group] = first_offset[group];
          first_found[group]   = 1'b1;
          first_offset[group]  = OffsetWidth'(offset);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_found_q1   <= '0;
      first_offset_q1  <= '0;
      second_found_q1  <= '0;
      second_offset_q1 <= '0;
    end else begin
      first_found_q1   <= first_found;
      first_offset_q1  <= first_offset;
      second_found_q1  <= second_found;
      second_offset_q1 <= second_offset;
    end
  end

  // Skip the pick of the last cycle, which the group summary does not show yet
  always_comb begin
    for (int group = 0; group < Groups; group++) begin
      if (last_pick_valid_q && last_pick_index_q == IndexWidth'(group * GROUP_SIZE
          + int'(first_offset_q1[group]))) begin
        candidate_found[group]  = second_found_q1[group];
        candidate_offset[group] = second_offset_q1[group];
      end else begin
        candidate_found[group]  = first_found_q1[group];
        candidate_offset[group] = first_offset_q1[group];
      end
    end
  end

  // Take the lowest group with a candidate
  always_comb begin
    chosen_group = '0;
    chosen_found = 1'b0;
    for (int group = Groups - 1; group >= 0; group--) begin
      if (candidate_found[group]) begin
        chosen_group = GroupWidth'(group);
        chosen_found = 1'b1;
      end
    end
  end

  assign pick_valid = pick_enable && chosen_found;

  if (Groups > 1) begin : g_grouped
    assign pick_index = {chosen_group, candidate_offset[chosen_group]};
  end else begin : g_single
    assign pick_index = candidate_offset[0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_pick_valid_q <= 1'b0;
      last_pick_index_q <= '0;
    end else begin
      last_pick_valid_q <= pick_valid;
      last_pick_index_q <= pick_index;
    end
  end

endmodule
