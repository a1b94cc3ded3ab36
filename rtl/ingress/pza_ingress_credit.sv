// Receive credit pool

module pza_ingress_credit
  import pza_pkg::*;
  import pza_ingress_pkg::*;
#(
    parameter int unsigned QUADS = 4,
    localparam int unsigned HDR_BANK_ROWS = QUADS * RX_HDR_ROWS,
    localparam int unsigned SUB_ROWS = QUADS * RX_SUB_ROWS,
    localparam int unsigned GROUP_ROWS = QUADS * RX_GROUP_ROWS
) (
    input logic clk,
    input logic rst_n,
    input logic [2:0] active_quads,
    input logic link_down,
    input logic store_overflow,

    // Credits consumed at the good end and returned
    input logic [NUM_CLASSES-1:0][3:0] store_consumed_hdr,
    input logic [NUM_CLASSES-1:0][12:0] store_consumed_data,
    input logic [NUM_CLASSES-1:0][3:0] store_released_hdr,
    input logic [NUM_CLASSES-1:0][12:0] store_released_data,
    input logic reader_release_valid,
    input tlp_class_e reader_release_class,
    input granule_count_t reader_release_credits,

    // Free storage
    input logic [RX_HDR_BANKS-1:0][$clog2(HDR_BANK_ROWS+1)-1:0] store_hdr_free_count,
    input logic [SUB_BANKS-1:0][$clog2(SUB_ROWS+1)-1:0] store_granule_free_count,
    input logic [$clog2(GROUP_ROWS+1)-1:0] store_group_free_count,

    // Advertisement
    output fc_credit_set_t ingress_link_fc_init,
    output fc_credit_set_t ingress_link_fc_allocated
);

  localparam int unsigned W = 16;
  localparam int unsigned KINDS = 2;  // header and data

  typedef logic [W-1:0] amount_t;

  // Pool size and class floors scale with the port's quads
  amount_t [KINDS-1:0] total;
  amount_t [KINDS-1:0][NUM_CLASSES-1:0] floor_credits;

  always_comb begin
    amount_t quads;
    quads = amount_t'(active_quads);
    total[0] = (quads << 7) - amount_t'(8);
    total[1] = (quads << 9) + (quads << 7) - amount_t'(16);
    floor_credits[0][CLASS_P] = quads << 3;
    floor_credits[0][CLASS_NP] = quads << 3;
    floor_credits[0][CLASS_CPL] = quads << 3;
    floor_credits[1][CLASS_P] = quads << 5;
    floor_credits[1][CLASS_NP] = quads << 3;
    floor_credits[1][CLASS_CPL] = quads << 5;
  end

  always_comb begin
    for (int unsigned class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      ingress_link_fc_init[class_index].hdr_infinite = 1'b0;
      ingress_link_fc_init[class_index].data_infinite = 1'b0;
      ingress_link_fc_init[class_index].hdr = HDR_CREDIT_W'(floor_credits[0][class_index]);
      ingress_link_fc_init[class_index].data = DATA_CREDIT_W'(floor_credits[1][class_index]);
    end
  end

  // Outstanding advertisement allowed by the fullest bank of each kind
  amount_t [KINDS-1:0] bound_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_q <= '0;
    end else begin
      amount_t hdr_least;
      amount_t granule_least;
      amount_t group_bound;
      hdr_least = amount_t'(store_hdr_free_count[0]);
      for (int unsigned bank = 1; bank < RX_HDR_BANKS; bank++) begin
        if (amount_t'(store_hdr_free_count[bank]) < hdr_least) begin
          hdr_least = amount_t'(store_hdr_free_count[bank]);
        end
      end
      granule_least = amount_t'(store_granule_free_count[0]);
      for (int unsigned bank = 1; bank < SUB_BANKS; bank++) begin
        if (amount_t'(store_granule_free_count[bank]) < granule_least) begin
          granule_least = amount_t'(store_granule_free_count[bank]);
        end
      end
      // A few rows stay back for the skid, the open row and rows pinned by partial frees
      bound_q[0] <= (hdr_least > amount_t'(1)) ? ((hdr_least - amount_t'(1)) << 3) : '0;
      granule_least = (granule_least > amount_t'(2)) ? ((granule_least - amount_t'(2)) << 3) : '0;
      group_bound = (amount_t'(store_group_free_count) > amount_t'(3)) ?
          ((amount_t'(store_group_free_count) - amount_t'(3)) << 3) : '0;
      bound_q[1] <= (granule_least < group_bound) ? granule_least : group_bound;
    end
  end

  // Running counts: allocated, consumed at the good end, returned
  amount_t [KINDS-1:0][NUM_CLASSES-1:0] allocated_q;
  amount_t [KINDS-1:0][NUM_CLASSES-1:0] consumed_q;
  amount_t [KINDS-1:0][NUM_CLASSES-1:0] released_q;
  logic [NUM_CLASSES-1:0] hungry_q;
  logic started_q;
  logic overrun_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      consumed_q <= '0;
      released_q <= '0;
    end else begin
      for (int unsigned class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        logic reader_hit;
        reader_hit = reader_release_valid && (reader_release_class == tlp_class_e'(class_index));
        consumed_q[0][class_index] <= consumed_q[0][class_index] +
            amount_t'(store_consumed_hdr[class_index]);
        consumed_q[1][class_index] <= consumed_q[1][class_index] +
            amount_t'(store_consumed_data[class_index]);
        released_q[0][class_index] <= released_q[0][class_index] +
            amount_t'(store_released_hdr[class_index]) + amount_t'(reader_hit);
        released_q[1][class_index] <= released_q[1][class_index] +
            amount_t'(store_released_data[class_index]) +
            (reader_hit ? amount_t'(reader_release_credits) : '0);
      end
    end
  end

  // Held is allocated less returned, outstanding is allocated less consumed
  amount_t [KINDS-1:0][NUM_CLASSES-1:0] held_q;
  amount_t [KINDS-1:0][NUM_CLASSES-1:0] outstanding_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      outstanding_q <= '0;
    end else begin
      for (int unsigned kind = 0; kind < KINDS; kind++) begin
        for (int unsigned class_index = 0; class_index < NUM_CLASSES; class_index++) begin
          held_q[kind][class_index] <= allocated_q[kind][class_index] -
              released_q[kind][class_index];
          outstanding_q[kind][class_index] <= allocated_q[kind][class_index] -
              consumed_q[kind][class_index];
        end
      end
    end
  end

  // Grant to one class every third cycle, so counts are never stale: sums in the
  // first cycle, the grant in the second, the new held count settles in the third
  logic [1:0] turn_q;
  logic [1:0] step_q;
  amount_t [KINDS-1:0] grant;
  amount_t [KINDS-1:0] pool_free_q;
  amount_t [KINDS-1:0] others_deficit_q;
  amount_t [KINDS-1:0] cap_q;
  amount_t [KINDS-1:0] outstanding_sum_q;
  amount_t [KINDS-1:0] own_held_q;
  amount_t [KINDS-1:0] own_floor_q;
  amount_t [KINDS-1:0] own_outstanding_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_free_q <= '0;
      others_deficit_q <= '0;
      cap_q <= '0;
      outstanding_sum_q <= '0;
      own_held_q <= '0;
      own_floor_q <= '0;
      own_outstanding_q <= '0;
    end else if (step_q == 2'd0) begin
      for (int unsigned kind = 0; kind < KINDS; kind++) begin
        amount_t held_sum;
        amount_t outstanding_sum;
        amount_t others_deficit;
        amount_t others_floor;
        held_sum = '0;
        outstanding_sum = '0;
        others_deficit = '0;
        others_floor = '0;
        for (int unsigned class_index = 0; class_index < NUM_CLASSES; class_index++) begin
          held_sum = held_sum + held_q[kind][class_index];
          outstanding_sum = outstanding_sum + outstanding_q[kind][class_index];
          if (class_index != int'(turn_q)) begin
            others_floor = others_floor + floor_credits[kind][class_index];
            if (held_q[kind][class_index] < floor_credits[kind][class_index]) begin
              others_deficit = others_deficit + floor_credits[kind][class_index] -
                  held_q[kind][class_index];
            end
          end
        end
        pool_free_q[kind] <= (total[kind] > held_sum) ? total[kind] - held_sum : '0;
        others_deficit_q[kind] <= others_deficit;
        cap_q[kind] <= total[kind] - others_floor;
        outstanding_sum_q[kind] <= outstanding_sum;
        for (int unsigned class_index = 0; class_index < NUM_CLASSES; class_index++) begin
          if (turn_q == 2'(class_index)) begin
            own_held_q[kind]  <= held_q[kind][class_index];
            own_floor_q[kind] <= floor_credits[kind][class_index];
            own_outstanding_q[kind] <= outstanding_q[kind][class_index];
          end
        end
      end
    end
  end

  logic turn_hungry;
  amount_t [KINDS-1:0] protocol_limit;

  assign protocol_limit[0] = amount_t'(127);
  assign protocol_limit[1] = amount_t'(2047);

  always_comb begin
    turn_hungry = 1'b0;
    for (int unsigned class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      if (turn_q == 2'(class_index)) begin
        turn_hungry = hungry_q[class_index];
      end
    end
  end

  always_comb begin
    for (int unsigned kind = 0; kind < KINDS; kind++) begin
      amount_t available;
      amount_t cap_room;
      amount_t physical_room;
      amount_t want;
      amount_t own_deficit;
      amount_t protocol_room;
      available = (pool_free_q[kind] > others_deficit_q[kind]) ?
          pool_free_q[kind] - others_deficit_q[kind] : '0;
      cap_room = (cap_q[kind] > own_held_q[kind]) ? cap_q[kind] - own_held_q[kind] : '0;
      physical_room = (bound_q[kind] > outstanding_sum_q[kind] + others_deficit_q[kind]) ?
          bound_q[kind] - outstanding_sum_q[kind] - others_deficit_q[kind] : '0;
      own_deficit = (own_floor_q[kind] > own_held_q[kind]) ?
          own_floor_q[kind] - own_held_q[kind] : '0;
      // Keep a class within the 127 headers and 2,047 data credits that an
      // unscaled UpdateFC can carry
      protocol_room = (protocol_limit[kind] > own_outstanding_q[kind]) ?
          protocol_limit[kind] - own_outstanding_q[kind] : '0;
      want = turn_hungry ? cap_room : own_deficit;
      grant[kind] = want;
      if (protocol_room < grant[kind]) grant[kind] = protocol_room;
      if (available < grant[kind]) grant[kind] = available;
      if (physical_room < grant[kind]) grant[kind] = physical_room;
      if (step_q != 2'd1 || !started_q || overrun_q) grant[kind] = '0;
    end
  end

  // The floors are advertised by InitFC and allocated when the link comes up
  amount_t [KINDS-1:0][NUM_CLASSES-1:0] base_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated_q <= '0;
      base_q <= '0;
      hungry_q <= '0;
      started_q <= 1'b0;
      step_q <= '0;
      turn_q <= '0;
    end else if (link_down) begin
      hungry_q <= '0;
      started_q <= 1'b0;
      step_q <= '0;
    end else if (!started_q) begin
      for (int unsigned kind = 0; kind < KINDS; kind++) begin
        for (int unsigned class_index = 0; class_index < NUM_CLASSES; class_index++) begin
          allocated_q[kind][class_index] <= consumed_q[kind][class_index] +
              floor_credits[kind][class_index];
          base_q[kind][class_index] <= consumed_q[kind][class_index];
        end
      end
      started_q <= 1'b1;
    end else begin
      step_q <= (step_q == 2'd2) ? 2'd0 : step_q + 1'b1;
      if (step_q == 2'd1) begin
        for (int unsigned class_index = 0; class_index < NUM_CLASSES; class_index++) begin
          if (turn_q == 2'(class_index)) begin
            allocated_q[0][class_index] <= allocated_q[0][class_index] + grant[0];
            allocated_q[1][class_index] <= allocated_q[1][class_index] + grant[1];
            if (grant[0] != '0 || grant[1] != '0) begin
              hungry_q[class_index] <= 1'b0;
            end
          end
        end
        turn_q <= (turn_q == 2'd2) ? 2'd0 : turn_q + 1'b1;
      end
      for (int unsigned class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        if (store_consumed_hdr[class_index] != '0 || store_consumed_data[class_index] != '0) begin
          hungry_q[class_index] <= 1'b1;
        end
      end
    end
  end

  // The partner overran its credits, so the counts mean nothing until the link restarts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overrun_q <= 1'b0;
    end else if (link_down) begin
      overrun_q <= 1'b0;
    end else if (store_overflow) begin
      overrun_q <= 1'b1;
    end
  end

  // Report counts from the start of the link session, the InitFC values before it
  always_comb begin
    for (int unsigned class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      ingress_link_fc_allocated[class_index].hdr_infinite  = 1'b0;
      ingress_link_fc_allocated[class_index].data_infinite = 1'b0;
      if (started_q) begin
        ingress_link_fc_allocated[class_index].hdr =
            HDR_CREDIT_W'(allocated_q[0][class_index] - base_q[0][class_index]);
        ingress_link_fc_allocated[class_index].data =
            DATA_CREDIT_W'(allocated_q[1][class_index] - base_q[1][class_index]);
      end else begin
        ingress_link_fc_allocated[class_index].hdr = HDR_CREDIT_W'(floor_credits[0][class_index]);
        ingress_link_fc_allocated[class_index].data = DATA_CREDIT_W'(floor_credits[1][class_index]);
      end
    end
  end

endmodule
