// Receive marker alignment between link layer and ingress

// The link layer marks a TLP's end on the LCRC position, which follows the last
// TLP DW and can fall in the next beat. This stage moves the end and its result
// onto the last TLP DW, holding a beat whose last lane DW is open until the next
// beat shows whether the LCRC follows it. A port strapped narrower than its slot
// fills only the low strap_lane_dw DWs of each beat.
module pza_rx_align
  import pza_pkg::*;
#(
    parameter int unsigned DW = MAX_DW,
    localparam int unsigned BITS = DW * DW_BITS,
    localparam int unsigned LANE_DW_W = $clog2(DW + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic [LANE_DW_W-1:0] strap_lane_dw,
    input logic link_align_flush,

    // Link layer side
    input logic link_align_valid,
    input logic [BITS-1:0] link_align_data,
    input logic [DW-1:0] link_align_dw_valid,
    input logic [DW-1:0] link_align_start,
    input logic [DW-1:0] link_align_end,
    input logic [DW-1:0] link_align_end_good,

    // Ingress side, end and result on the last TLP DW
    output logic align_ingress_valid,
    output logic [BITS-1:0] align_ingress_data,
    output logic [DW-1:0] align_ingress_dw_valid,
    output logic [DW-1:0] align_ingress_start,
    output logic [DW-1:0] align_ingress_end,
    output logic [DW-1:0] align_ingress_end_good
);

  logic [BITS-1:0] held_data_q;
  logic [DW-1:0] held_dw_valid_q;
  logic [DW-1:0] held_start_q;
  logic [DW-1:0] held_end_q;
  logic [DW-1:0] held_good_q;
  logic [DW-1:0] lane_last;
  logic held_release;
  logic held_load;
  logic [DW-1:0] shifted_end;
  logic [DW-1:0] shifted_good;

  // Mark the last DW the strapped lanes fill
  always_comb begin
    for (int unsigned index = 0; index < DW; index++) begin
      lane_last[index] = (index + 1 == int'(strap_lane_dw));
    end
  end

  // Look one DW ahead, into the incoming beat for the last lane DW
  always_comb begin
    for (int unsigned index = 0; index + 1 < DW; index++) begin
      shifted_end[index] = lane_last[index] ? link_align_valid & link_align_end[0] :
          held_end_q[index+1];
      shifted_good[index] = lane_last[index] ? link_align_valid & link_align_end_good[0] :
          held_good_q[index+1];
    end
    shifted_end[DW-1]  = link_align_valid & link_align_end[0];
    shifted_good[DW-1] = link_align_valid & link_align_end_good[0];
  end

  // Release once the DW after the held beat is known. A held beat without TLP
  // DWs carries only an end that the beat before it already used, so it is
  // overwritten or cleared without a release.
  assign held_release = (|held_dw_valid_q) & !link_align_flush &
      (!(|(held_dw_valid_q & lane_last)) | link_align_valid);
  assign held_load = link_align_valid & !link_align_flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_dw_valid_q <= '0;
      held_start_q <= '0;
      held_end_q <= '0;
      held_good_q <= '0;
    end else if (link_align_flush) begin
      held_dw_valid_q <= '0;
      held_start_q <= '0;
      held_end_q <= '0;
      held_good_q <= '0;
    end else if (held_load | held_release) begin
      held_dw_valid_q <= held_load ? link_align_dw_valid : '0;
      held_start_q <= held_load ? link_align_start : '0;
      held_end_q <= held_load ? link_align_end : '0;
      held_good_q <= held_load ? link_align_end_good : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (held_load) begin
      held_data_q <= link_align_data;
    end
  end

  assign align_ingress_valid = held_release;
  assign align_ingress_data = held_data_q;
  assign align_ingress_dw_valid = held_dw_valid_q;
  assign align_ingress_start = held_start_q;
  assign align_ingress_end = held_dw_valid_q & shifted_end;
  assign align_ingress_end_good = held_dw_valid_q & shifted_end & shifted_good;

endmodule
