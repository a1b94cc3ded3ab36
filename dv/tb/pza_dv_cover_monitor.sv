// Cover monitor of the switch ports

module pza_dv_cover_monitor
  import pza_pkg::*;
  import pza_dv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic pclk,
    input logic presetn,
    input lane_mode_e strap_lane_mode,
    input logic [NUM_QUADS-1:0] phy_retrain_req,
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic apb_pready,
    input logic [11:0] apb_paddr,
    input logic [31:0] apb_prdata
);
  localparam logic [11:0] IRQ_STATUS = 12'h014;
  localparam int ACCESS_WINDOW = 2;
  // Two pclk periods in clk cycles, because an access after the core reset starts on pclk
  localparam int CORE_ACCESS_WINDOW = 11;

  int core_resets;
  int apb_resets;
  int core_access_window;
  int apb_access_window;
  logic rst_n_q;
  logic presetn_q;
  logic [NUM_QUADS-1:0] retrain_q;
  pza_cover points;

  initial points = pza_cover::get();

  function automatic int strap();
    return int'(strap_lane_mode) > 2 ? 2 : int'(strap_lane_mode);
  endfunction

  // Port of the first quad of a retrain request
  function automatic int port_of_quad(int quad);
    if (quad < 4) return 0;
    case (strap())
      0: return 1 + (quad - 4) / 4;
      1: return 1 + (quad - 4) / 2;
      default: return quad - 3;
    endcase
  endfunction

  // Core reset ends, retrain requests
  always @(posedge clk) begin
    // Count only resets after the first, which starts the test
    if (rst_n === 1'b1 && rst_n_q === 1'b0) begin
      if (core_resets > 0) core_access_window = CORE_ACCESS_WINDOW;
      core_resets++;
    end
    if (core_access_window > 0) begin
      if (apb_psel === 1'b1) begin
        points.sample_reset(RESET_CORE, AFTER_FIRST_CYCLE_ACCESS, strap());
        core_access_window = 0;
      end else core_access_window--;
    end

    // Retrain Link also pulses the request, so a pulse counts as a REPLAY_NUM rollover only
    // once the partner has seen three replays since it last acknowledged a new TLP
    if (rst_n === 1'b1)
      for (int quad = 0; quad < NUM_QUADS; quad++) begin
        // Declare the port automatic, because a static initializer runs only once and would
        // give every quad the port of quad 0
        automatic int port = port_of_quad(quad);
        if (phy_retrain_req[quad] === 1'b1 && retrain_q[quad] !== 1'b1 &&
            points.replays_in_row[port] >= 3) begin
          points.sample_replay(REPLAY_ROLLOVER_RETRAIN, points.port_ack_delay[port]);
          points.sample_error(ERROR_KIND_REPLAY_ROLLOVER);
        end
      end
    rst_n_q   <= rst_n;
    retrain_q <= phy_retrain_req;
  end

  // APB reset ends, and reads of IRQ_STATUS that show an age-out
  always @(posedge pclk) begin
    if (presetn === 1'b1 && presetn_q === 1'b0) begin
      if (apb_resets > 0) apb_access_window = ACCESS_WINDOW;
      apb_resets++;
    end
    if (apb_access_window > 0) begin
      if (apb_psel === 1'b1) begin
        points.sample_reset(RESET_APB, AFTER_FIRST_CYCLE_ACCESS, strap());
        apb_access_window = 0;
      end else apb_access_window--;
    end

    if (apb_psel === 1'b1 && apb_penable === 1'b1 && apb_pready === 1'b1 && apb_pwrite === 1'b0 &&
        apb_paddr == IRQ_STATUS && apb_prdata[24:17] != 0)
      points.sample_corner(2);
    presetn_q <= presetn;
  end
endmodule

bind pza_tb pza_dv_cover_monitor cover_monitor (
    .clk(clk),
    .rst_n(rst_n),
    .pclk(pclk),
    .presetn(presetn),
    .strap_lane_mode(strap_lane_mode),
    .phy_retrain_req(phy_retrain_req),
    .apb_psel(apb_bus.psel),
    .apb_penable(apb_bus.penable),
    .apb_pwrite(apb_bus.pwrite),
    .apb_pready(apb_bus.pready),
    .apb_paddr(apb_bus.paddr),
    .apb_prdata(apb_bus.prdata)
);
