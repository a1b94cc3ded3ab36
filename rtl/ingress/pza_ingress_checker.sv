// Ingress port checker

module pza_ingress_checker
  import pza_pkg::*;
#(
    parameter int unsigned DW = 32
) (
    input logic clk,
    input logic rst_n,
    input logic link_ingress_valid,
    input logic [DW-1:0] link_ingress_dw_valid,
    input logic [DW-1:0] link_ingress_start,
    input logic [DW-1:0] link_ingress_end,
    input logic ingress_queue_valid,
    input desc_t ingress_queue_desc,
    input logic queue_ingress_ready,
    input logic ingress_cfg_valid,
    input tlp_hdr_t ingress_cfg_hdr,
    input logic cfg_ingress_ready,
    input logic ingress_msg_valid,
    input tlp_hdr_t ingress_msg_hdr,
    input logic msg_ingress_ready,
    input logic ingress_xbar_valid,
    input logic ingress_xbar_first,
    input logic ingress_xbar_last,
    input logic ingress_xbar_bad_end,
    input fc_credit_set_t ingress_link_fc_allocated,
    input logic link_down
);

  // Stream markers sit on valid DWs of valid beats
  a_markers_on_valid_dws :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_ingress_valid |-> ((link_ingress_start | link_ingress_end) & ~link_ingress_dw_valid) == '0);

  // Offered outputs hold until taken
  a_queue_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_queue_valid && !queue_ingress_ready |=>
      ingress_queue_valid && $stable(
      ingress_queue_desc
  ));

  a_cfg_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_cfg_valid && !cfg_ingress_ready |=> ingress_cfg_valid && $stable(
      ingress_cfg_hdr
  ));

  a_msg_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_msg_valid && !msg_ingress_ready |=> ingress_msg_valid && $stable(
      ingress_msg_hdr
  ));

  // Descriptors name a real outcome
  a_desc_route :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_queue_valid |-> ingress_queue_desc.route inside {ROUTE_PORT, ROUTE_BROADCAST,
                                                                ROUTE_UNSUPPORTED});

  a_desc_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_queue_valid |-> ingress_queue_desc.rows != '0);

  // Crossbar packets open with first and close with last
  logic in_packet_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet_q <= 1'b0;
    end else if (ingress_xbar_valid) begin
      in_packet_q <= !ingress_xbar_last;
    end
  end

  a_first_opens :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_xbar_valid |-> (ingress_xbar_first == !in_packet_q));

  a_bad_end_is_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_xbar_valid && ingress_xbar_bad_end |-> ingress_xbar_last);

  // Advertised allocations only grow
  fc_credit_set_t allocated_q;
  logic allocated_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated_valid_q <= 1'b0;
      allocated_q <= '0;
    end else begin
      allocated_valid_q <= !link_down;
      allocated_q <= ingress_link_fc_allocated;
    end
  end

  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_class
    logic [ HDR_CREDIT_W-1:0] hdr_step;
    logic [DATA_CREDIT_W-1:0] data_step;
    assign hdr_step  = ingress_link_fc_allocated[class_index].hdr - allocated_q[class_index].hdr;
    assign data_step = ingress_link_fc_allocated[class_index].data - allocated_q[class_index].data;

    a_hdr_grows :
    assert property (@(posedge clk) disable iff (!rst_n)
        allocated_valid_q && !link_down |-> hdr_step < HDR_CREDIT_W'(1 << (HDR_CREDIT_W - 1)));

    a_data_grows :
    assert property (@(posedge clk) disable iff (!rst_n)
        allocated_valid_q && !link_down |-> data_step < DATA_CREDIT_W'(1 << (DATA_CREDIT_W - 1)));
  end

endmodule

bind pza_ingress pza_ingress_checker #(
    .DW(DW)
) u_ingress_checker (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .link_ingress_valid       (link_ingress_valid),
    .link_ingress_dw_valid    (link_ingress_dw_valid),
    .link_ingress_start       (link_ingress_start),
    .link_ingress_end         (link_ingress_end),
    .ingress_queue_valid      (ingress_queue_valid),
    .ingress_queue_desc       (ingress_queue_desc),
    .queue_ingress_ready      (queue_ingress_ready),
    .ingress_cfg_valid        (ingress_cfg_valid),
    .ingress_cfg_hdr          (ingress_cfg_hdr),
    .cfg_ingress_ready        (cfg_ingress_ready),
    .ingress_msg_valid        (ingress_msg_valid),
    .ingress_msg_hdr          (ingress_msg_hdr),
    .msg_ingress_ready        (msg_ingress_ready),
    .ingress_xbar_valid       (ingress_xbar_valid),
    .ingress_xbar_first       (ingress_xbar_first),
    .ingress_xbar_last        (ingress_xbar_last),
    .ingress_xbar_bad_end     (ingress_xbar_bad_end),
    .ingress_link_fc_allocated(ingress_link_fc_allocated),
    .link_down                (link_down)
);
