// APB slave and request crossing

module pza_mgmt_apb
  import pza_mgmt_pkg::*;
(
    input logic pclk,
    input logic presetn,
    input logic core_rst_n,

    // APB slave
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [11:0] apb_paddr,
    input logic [31:0] apb_pwdata,
    input logic [3:0] apb_pstrb,
    output logic [31:0] apb_prdata,
    output logic apb_pready,
    output logic apb_pslverr,

    // Four-phase handshake with the clk side
    output logic request_valid,
    output mgmt_request_t request,
    input logic response_valid,
    input mgmt_response_t response
);

  logic apb_rst_n;
  logic core_ready;
  logic response_seen;
  logic busy_q;
  logic request_q;
  mgmt_request_t request_data_q;
  logic pready_q;
  logic pslverr_q;
  logic [31:0] prdata_q;
  logic access;

  // Synchronize both resets to pclk
  pza_reset_sync u_apb_reset (
      .clk(pclk),
      .async_rst_n(presetn),
      .sync_rst_n(apb_rst_n)
  );

  pza_reset_sync u_core_ready (
      .clk(pclk),
      .async_rst_n(core_rst_n),
      .sync_rst_n(core_ready)
  );

  // The acknowledge resets high, so after an APB reset a new request waits
  // until the clk side has dropped the acknowledge of an abandoned one.
  pza_sync_2ff #(
      .WIDTH(1),
      .RESET_VALUE(1'b1)
  ) u_response_sync (
      .clk(pclk),
      .rst_n(apb_rst_n),
      .async_data(response_valid),
      .sync_data(response_seen)
  );

  assign access = apb_psel && apb_penable && !pready_q;

  // Start, finish or refuse an access
  always_ff @(posedge pclk or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      busy_q <= 1'b0;
      request_q <= 1'b0;
      pready_q <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q <= '0;
    end else begin
      pready_q <= 1'b0;
      if (!busy_q) begin
        if (access && !core_ready) begin
          pready_q  <= 1'b1;
          pslverr_q <= 1'b1;
          prdata_q  <= '0;
        end else if (access && !response_seen) begin
          busy_q <= 1'b1;
          request_q <= 1'b1;
        end
      end else if (!core_ready) begin
        busy_q <= 1'b0;
        request_q <= 1'b0;
        pready_q <= 1'b1;
        pslverr_q <= 1'b1;
        prdata_q <= '0;
      end else if (response_seen) begin
        busy_q <= 1'b0;
        request_q <= 1'b0;
        pready_q <= 1'b1;
        pslverr_q <= response.slverr;
        prdata_q <= response.slverr ? '0 : response.rdata;
      end
    end
  end

  // Hold the request fields while the handshake runs
  // The fields have no reset, because clk may be decoding them when presetn falls. They load
  // only while the acknowledge is low, so after an APB reset they wait for the clk side too.
  always_ff @(posedge pclk) begin
    if (!busy_q && access && core_ready && !response_seen) begin
      request_data_q <= '{
          write: apb_pwrite,
          addr: apb_paddr,
          wdata: apb_pwdata,
          strb: apb_pstrb
      };
    end
  end

  assign request_valid = request_q;
  assign request = request_data_q;
  assign apb_prdata = prdata_q;
  assign apb_pready = pready_q;
  assign apb_pslverr = pslverr_q;

endmodule
