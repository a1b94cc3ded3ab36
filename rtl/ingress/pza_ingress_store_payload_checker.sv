// Receive payload bank write checker

module pza_ingress_store_payload_checker
  import pza_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [SUB_BANKS-1:0] skid_valid,
    input logic [SUB_BANKS-1:0] first_valid,
    input logic [SUB_BANKS-1:0] second_valid
);

  // One write per sub-bank and cycle is enough with a one-granule skid
  a_skid_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n)
      (skid_valid & first_valid & second_valid) == '0);

  a_second_only_with_first_or_skid_free :
  assert property (@(posedge clk) disable iff (!rst_n) (skid_valid & second_valid) == '0);

endmodule

bind pza_ingress_store_payload pza_ingress_store_payload_checker u_store_payload_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .skid_valid  (skid_valid_q),
    .first_valid (first_valid),
    .second_valid(second_valid)
);
