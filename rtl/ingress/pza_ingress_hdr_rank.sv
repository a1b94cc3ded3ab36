// Header bank ranking

module pza_ingress_hdr_rank
  import pza_pkg::*;
  import pza_ingress_pkg::*;
#(
    parameter int unsigned QUADS = 4,
    localparam int unsigned HDR_BANK_ROWS = QUADS * RX_HDR_ROWS
) (
    input logic clk,
    input logic rst_n,
    input logic [RX_HDR_BANKS-1:0][$clog2(HDR_BANK_ROWS+1)-1:0] store_hdr_free_count,
    output logic [MAX_BEAT_HEADERS-1:0][HDR_BANK_W-1:0] hdr_order_q
);

  // Rank the header banks by their free entries, most first, from counts
  // registered a cycle earlier, so a beat's headers only read the order
  logic [RX_HDR_BANKS-1:0][$clog2(HDR_BANK_ROWS+1)-1:0] hdr_free_count_q;
  logic [MAX_BEAT_HEADERS-1:0][HDR_BANK_W-1:0] hdr_order;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_free_count_q <= '0;
    end else begin
      hdr_free_count_q <= store_hdr_free_count;
    end
  end

  always_comb begin
    hdr_order = '0;
    for (int unsigned bank = 0; bank < RX_HDR_BANKS; bank++) begin
      logic [HDR_BANK_W-1:0] rank;
      rank = '0;
      for (int unsigned other = 0; other < RX_HDR_BANKS; other++) begin
        if (hdr_free_count_q[other] > hdr_free_count_q[bank] ||
            (hdr_free_count_q[other] == hdr_free_count_q[bank] && other < bank)) begin
          rank = rank + 1'b1;
        end
      end
      hdr_order[rank] = HDR_BANK_W'(bank);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned slot = 0; slot < MAX_BEAT_HEADERS; slot++) begin
        hdr_order_q[slot] <= HDR_BANK_W'(slot);
      end
    end else begin
      hdr_order_q <= hdr_order;
    end
  end

endmodule
