// Receive buffer reader output toward the crossbar

module pza_ingress_reader_output
  import pza_pkg::*;
  import pza_ingress_pkg::*;
#(
    localparam int unsigned ROWS = 4,
    localparam int unsigned COUNT_W = $clog2(ROWS + 1)
) (
    input logic clk,
    input logic rst_n,

    // Row decided in stage A
    input logic step_valid,
    input logic step_first,
    input logic step_last,
    input logic step_bad_end,
    input logic [SUB_BANK_W-1:0] step_first_bank,
    input xbar_side_t step_side,
    input logic step_answer,
    input desc_t step_desc,
    output logic output_room,
    output logic output_moved_last,

    // Payload two cycles after the decision
    input logic [SUB_BANKS-1:0][RX_GRANULE_BITS-1:0] payload_read_data,

    // Crossbar input
    output logic ingress_xbar_valid,
    output logic [MAX_BITS-1:0] ingress_xbar_data,
    output logic ingress_xbar_first,
    output logic ingress_xbar_last,
    output logic ingress_xbar_bad_end,
    output xbar_side_t ingress_xbar_side,
    input logic xbar_ingress_ready,
    input logic xbar_ingress_discard,

    // Non-posted requests discarded at a down output
    output logic  ingress_queue_ur_valid,
    output desc_t ingress_queue_ur_desc,
    input  logic  queue_ingress_ur_ready
);

  typedef struct packed {
    logic first;
    logic last;
    logic bad_end;
    logic [SUB_BANK_W-1:0] first_bank;
    xbar_side_t side;
    logic answer;
    desc_t desc;
  } token_t;

  typedef struct packed {
    logic first;
    logic last;
    logic bad_end;
    xbar_side_t side;
    logic answer;
    desc_t desc;
    logic [MAX_BITS-1:0] data;
  } row_t;

  logic [1:0] token_valid_q;
  token_t [1:0] token_q;
  logic [MAX_BITS-1:0] rotated;
  row_t row_in;
  row_t row_out;
  // The count below bounds the rows, which the reader checker asserts
  /* verilator lint_off UNUSEDSIGNAL */
  logic push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic row_move;
  logic rows_valid;
  logic ur_push;
  logic ur_room;
  logic discard_open_q;
  logic [COUNT_W-1:0] held_q;
  logic [COUNT_W-1:0] committed;

  // Carry the row's markers beside the payload read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_valid_q <= '0;
    end else begin
      token_valid_q <= {token_valid_q[0], step_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (step_valid) begin
      token_q[0] <= '{
          first: step_first,
          last: step_last,
          bad_end: step_bad_end,
          first_bank: step_first_bank,
          side: step_side,
          answer: step_answer,
          desc: step_desc
      };
    end
    if (token_valid_q[0]) begin
      token_q[1] <= token_q[0];
    end
  end

  // Put granules back in TLP order
  always_comb begin
    rotated = '0;
    for (int unsigned lane = 0; lane < SUB_BANKS; lane++) begin
      logic [SUB_BANK_W-1:0] bank;
      bank = token_q[1].first_bank + SUB_BANK_W'(lane);
      rotated[lane*RX_GRANULE_BITS+:RX_GRANULE_BITS] = payload_read_data[bank];
    end
  end

  assign row_in = '{
          first: token_q[1].first,
          last: token_q[1].last,
          bad_end: token_q[1].bad_end,
          side: token_q[1].side,
          answer: token_q[1].answer,
          desc: token_q[1].desc,
          data: rotated
      };

  // Hold rows until the crossbar takes them. Room is counted with the rows
  // still in the read pipeline, so a decided row always finds a place.
  pza_fifo #(
      .WIDTH($bits(row_t)),
      .DEPTH(ROWS)
  ) u_rows (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(token_valid_q[1]),
      .push_ready(push_ready),
      .push_data (row_in),
      .pop_valid (rows_valid),
      .pop_ready (row_move),
      .pop_data  (row_out)
  );

  // Hold the last row of a request back while the UR FIFO is full, so a
  // discard there always finds room
  assign ingress_xbar_valid = rows_valid && !(row_out.last && row_out.answer && !ur_room);
  assign row_move = ingress_xbar_valid && xbar_ingress_ready;

  // Answer a good non-posted request thrown away at a down output with UR. The
  // discard is kept from the first row, so a request that ends bad is not answered.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discard_open_q <= 1'b0;
    end else if (row_move) begin
      discard_open_q <= !row_out.last && (discard_open_q || xbar_ingress_discard);
    end
  end

  assign ur_push = row_move && row_out.last && row_out.answer && !row_out.bad_end &&
      (discard_open_q || xbar_ingress_discard);

  pza_fifo #(
      .WIDTH($bits(desc_t)),
      .DEPTH(2)
  ) u_ur (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(ur_push),
      .push_ready(ur_room),
      .push_data (row_out.desc),
      .pop_valid (ingress_queue_ur_valid),
      .pop_ready (queue_ingress_ur_ready),
      .pop_data  (ingress_queue_ur_desc)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else if (token_valid_q[1] != row_move) begin
      held_q <= token_valid_q[1] ? held_q + 1'b1 : held_q - 1'b1;
    end
  end

  assign committed = held_q + COUNT_W'(token_valid_q[0]) + COUNT_W'(token_valid_q[1]);
  assign output_room = (committed < COUNT_W'(ROWS));
  assign output_moved_last = row_move && row_out.last;

  assign ingress_xbar_data = row_out.data;
  assign ingress_xbar_first = ingress_xbar_valid && row_out.first;
  assign ingress_xbar_last = ingress_xbar_valid && row_out.last;
  assign ingress_xbar_bad_end = ingress_xbar_valid && row_out.bad_end;
  assign ingress_xbar_side = row_out.side;

endmodule
