// Receive buffer reader storage release

module pza_ingress_reader_release
  import pza_pkg::*;
  import pza_ingress_pkg::*;
#(
    parameter int unsigned GROUP_ROWS = 128,
    localparam int unsigned GROUP_INDEX_LOCAL_W = $clog2(GROUP_ROWS),
    localparam int unsigned RELEASE_QUEUE = 4
) (
    input logic clk,
    input logic rst_n,

    // Granules of the step, and where the step sits in its TLP
    input logic step_release,
    input logic [SUB_BANKS-1:0] granule_used,
    input granule_addr_t [SUB_BANKS-1:0] granule_address,
    input group_index_t hi_index,
    input group_index_t lo_index,
    input logic lo_needed,
    input logic last_output,
    input logic [SUB_BANK_W-1:0] first_bank,
    input granule_count_t granules,
    input granule_count_t out_index,
    input logic [GRANULE_COUNT_W+1:0] out_start,

    // Rows found free in this step
    output logic [1:0] row_free_valid,
    output group_index_t [1:0] row_free_index,

    // Storage returned to the free lists
    output logic [SUB_BANKS-1:0] reader_granule_free_valid,
    output granule_addr_t [SUB_BANKS-1:0] reader_granule_free_addr,
    output logic reader_group_free_valid,
    output group_index_t reader_group_free_index
);

  logic [SUB_BANKS-1:0] granule_free;
  logic [GROUP_ROWS-1:0][3:0] row_freed_q;
  logic hi_done;
  logic lo_done;
  logic [3:0] hi_count;
  logic [3:0] lo_count;
  logic [1:0] row_release;
  group_index_t [1:0] row_release_index;
  group_index_t [RELEASE_QUEUE-1:0] release_queue_q;
  logic [2:0] release_count_q;
  logic [2:0] release_kept;
  logic release_pop;

  // Free the granules of the step
  assign granule_free = step_release ? granule_used : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reader_granule_free_valid <= '0;
    end else begin
      reader_granule_free_valid <= granule_free;
    end
  end

  always_ff @(posedge clk) begin
    reader_granule_free_addr <= granule_address;
  end

  // Count freed positions per row and return full rows
  always_comb begin
    logic [GRANULE_COUNT_W+1:0] hi_end;
    logic [GRANULE_COUNT_W+1:0] total_end;
    hi_done = step_release;
    lo_done = hi_done && lo_needed && last_output;
    total_end = 11'(first_bank) + 11'(granules);
    hi_end = out_start + 11'd8;
    if (out_index == '0) begin
      hi_count = 4'((total_end < 11'd8 ? total_end : 11'd8) - 11'(first_bank));
    end else begin
      hi_count = 4'((total_end - out_start) < 11'd8 ? (total_end - out_start) : 11'd8);
    end
    lo_count = 4'(total_end - hi_end);
  end

  always_comb begin
    row_release[0] = hi_done && (row_freed_q[GROUP_INDEX_LOCAL_W'(hi_index)] + hi_count == 4'd8);
    row_release[1] = lo_done && (row_freed_q[GROUP_INDEX_LOCAL_W'(lo_index)] + lo_count == 4'd8);
    row_release_index[0] = hi_index;
    row_release_index[1] = lo_index;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_freed_q <= '0;
    end else begin
      if (hi_done) begin
        row_freed_q[GROUP_INDEX_LOCAL_W'(hi_index)] <= row_release[0] ? 4'd0 :
            row_freed_q[GROUP_INDEX_LOCAL_W'(hi_index)] + hi_count;
      end
      if (lo_done) begin
        row_freed_q[GROUP_INDEX_LOCAL_W'(lo_index)] <= row_release[1] ? 4'd0 :
            row_freed_q[GROUP_INDEX_LOCAL_W'(lo_index)] + lo_count;
      end
    end
  end

  assign row_free_valid = row_release;
  assign row_free_index = row_release_index;

  // Queue row returns, one per cycle to the free list

  assign release_pop = (release_count_q != '0);
  assign release_kept = release_count_q - 3'(release_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_count_q <= '0;
    end else begin
      release_count_q <= release_kept + 3'(row_release[0]) + 3'(row_release[1]);
    end
  end

  always_ff @(posedge clk) begin
    if (release_pop) begin
      for (int unsigned entry = 0; entry + 1 < RELEASE_QUEUE; entry++) begin
        release_queue_q[entry] <= release_queue_q[entry+1];
      end
    end
    if (row_release[0]) begin
      release_queue_q[release_kept[1:0]] <= row_release_index[0];
    end
    if (row_release[1]) begin
      release_queue_q[release_kept[1:0]+2'(row_release[0])] <= row_release_index[1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reader_group_free_valid <= 1'b0;
    end else begin
      reader_group_free_valid <= release_pop;
    end
  end

  always_ff @(posedge clk) begin
    reader_group_free_index <= release_queue_q[0];
  end

endmodule
