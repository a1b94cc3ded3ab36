// Management register block checker

module pza_mgmt_checker
  import pza_mgmt_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic pclk,
    input logic apb_rst_n,
    input logic core_ready,
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pready,
    input logic apb_pslverr,
    input logic request_valid,
    input mgmt_request_t request,
    input logic response_valid,
    input mgmt_response_t response,
    input logic response_seen,
    input logic busy,
    input logic request_seen,
    input logic access_start
);

  // APB side: one-cycle ready inside an access phase, errors while the core sleeps
  a_ready_in_access :
  assert property (@(posedge pclk) disable iff (!apb_rst_n) apb_pready |-> apb_psel && apb_penable);

  a_ready_one_cycle :
  assert property (@(posedge pclk) disable iff (!apb_rst_n) apb_pready |=> !apb_pready);

  a_error_in_core_reset :
  assert property (@(posedge pclk) disable iff (!apb_rst_n) apb_pready && !$past(
      core_ready
  ) |-> apb_pslverr);

  // Raise no request toward a core in reset, so such an access changes nothing
  a_request_needs_core :
  assert property (@(posedge pclk) disable iff (!apb_rst_n) $rose(
      request_valid
  ) |-> $past(
      core_ready
  ));

  // Four-phase handshake: the request holds its fields and waits for the acknowledge to fall
  a_request_held :
  assert property (@(posedge pclk) disable iff (!apb_rst_n) request_valid && $past(
      request_valid
  ) |-> $stable(
      request
  ));

  a_request_after_idle :
  assert property (@(posedge pclk) disable iff (!apb_rst_n) $rose(
      request_valid
  ) |-> !$past(
      response_seen
  ));

  a_request_until_response :
  assert property (@(posedge pclk) disable iff (!apb_rst_n) $fell(
      request_valid
  ) |-> $past(
      response_seen
  ) || !$past(
      core_ready
  ));

  // Crossing fields hold while the other clock can take them, whatever the reset of their own
  // side does, so neither reset can hand the other clock a field that is still changing
  a_request_stable_on_clk :
  assert property (@(posedge clk) disable iff (!rst_n) request_seen |-> $stable(request));

  a_response_stable_on_pclk :
  assert property (@(posedge pclk) disable iff (!apb_rst_n) busy && response_seen |-> $stable(
      response
  ));

  // Core side: one access per request, answered until the request falls
  logic served_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      served_q <= 1'b0;
    end else if (access_start) begin
      served_q <= 1'b1;
    end else if (!request_seen) begin
      served_q <= 1'b0;
    end
  end

  a_access_on_request :
  assert property (@(posedge clk) disable iff (!rst_n) access_start |-> request_seen);

  a_one_access_per_request :
  assert property (@(posedge clk) disable iff (!rst_n) access_start |-> !served_q);

  a_response_until_request_falls :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      response_valid
  ) |-> !$past(
      request_seen
  ));

  // The answer holds while acknowledged
  a_response_held :
  assert property (@(posedge clk) disable iff (!rst_n) response_valid && $past(
      response_valid
  ) |-> $stable(
      response
  ));

endmodule

bind pza_mgmt pza_mgmt_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .pclk(pclk),
    .apb_rst_n(u_apb.apb_rst_n),
    .core_ready(u_apb.core_ready),
    .apb_psel(apb_psel),
    .apb_penable(apb_penable),
    .apb_pready(apb_pready),
    .apb_pslverr(apb_pslverr),
    .request_valid(request_valid),
    .request(request),
    .response_valid(response_valid),
    .response(response),
    .response_seen(u_apb.response_seen),
    .busy(u_apb.busy_q),
    .request_seen(u_regs.request_seen),
    .access_start(u_regs.access_start)
);
