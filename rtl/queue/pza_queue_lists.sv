// Linked descriptor lists

module pza_queue_lists
  import pza_pkg::*;
  import pza_queue_pkg::*;
#(
    parameter  int unsigned ENTRIES  = 528,
    localparam int unsigned CountW   = $clog2(ENTRIES + 1),
    localparam int unsigned AddressW = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    // Append one entry
    input logic enqueue_valid,
    input logic [NUM_LISTS-1:0] enqueue_append,
    input hdr_index_t enqueue_index,
    input entry_info_t enqueue_info,
    input link_t [NUM_PORTS:0] enqueue_group_link,
    input desc_t enqueue_desc,

    // Read a head, removing it or not; the descriptor follows a cycle later
    input logic read_valid,
    input logic [NUM_LISTS-1:0] read_remove,
    input logic read_fetch,
    input logic [AddressW-1:0] read_head,
    output logic read_done_q,
    output desc_t read_desc,

    // List state now, and after this cycle's append with no head, one head or
    // two heads taken
    output hdr_index_t [NUM_LISTS-1:0] list_head_q,
    output logic [NUM_LISTS-1:0] list_nonempty_q,
    output entry_info_t [NUM_LISTS-1:0] list_head_info_q,
    output logic [NUM_LISTS-1:0] list_nonempty_kept,
    output entry_info_t [NUM_LISTS-1:0] list_head_info_kept,
    output logic [NUM_LISTS-1:0] list_nonempty_taken,
    output entry_info_t [NUM_LISTS-1:0] list_head_info_taken,
    output logic [NUM_LISTS-1:0] list_nonempty_taken_twice,
    output entry_info_t [NUM_LISTS-1:0] list_head_info_taken_twice,

    // Broadcasts in arrival order, each egress with its own place among them
    input port_mask_t broadcast_ports,
    input logic broadcast_enqueue,
    input port_mask_t broadcast_advance,
    input logic broadcast_retire,
    output logic broadcast_room,
    output port_mask_t broadcast_waiting_q,
    output port_mask_t broadcast_waiting_kept,
    output request_info_t [NUM_PORTS-1:0] broadcast_request_kept,
    output hdr_index_t [NUM_PORTS-1:0] broadcast_index_q,
    output logic broadcast_served_q,
    output hdr_index_t broadcast_oldest_index_q
);

  // The first three entries of a list are kept in flops, so that the entry
  // after two removals is known a cycle ahead. Entries from the fourth on are
  // linked in the link memory, and the third is refilled from it.
  logic [NUM_LISTS-1:0][CountW-1:0] count_q;
  hdr_index_t [NUM_LISTS-1:0] head_q;
  hdr_index_t [NUM_LISTS-1:0] tail_q;
  hdr_index_t [NUM_LISTS-1:0] second_q;
  entry_info_t [NUM_LISTS-1:0] second_info_q;
  hdr_index_t [NUM_LISTS-1:0] third_q;
  entry_info_t [NUM_LISTS-1:0] third_info_q;
  logic [NUM_LISTS-1:0] refill_q;

  hdr_index_t [NUM_LISTS-1:0] third_effective;
  entry_info_t [NUM_LISTS-1:0] third_info_effective;
  logic [NUM_LISTS-1:0] list_remove;
  logic [NUM_LISTS-1:0] list_append;
  logic [NUM_LISTS-1:0] list_refill;
  logic [NUM_LISTS-1:0] link_write;

  link_t link_read_data;
  logic link_read_enable;
  logic [AddressW-1:0] link_read_address;
  logic link_write_enable;
  logic [AddressW-1:0] link_write_address;

  // Decode the list operations
  for (genvar list = 0; list < NUM_LISTS; list++) begin : g_decode
    assign list_remove[list] = read_remove[list];
    assign list_append[list] = enqueue_append[list];
    assign list_refill[list] = list_remove[list] && count_q[list] >= CountW'(4);
    // Write the link of an append behind the third entry even when a removal in
    // the same cycle moves it up into the flops. The spare link is never read,
    // and the late removal stays out of the memory's write address and enable.
    assign link_write[list] = list_append[list] && count_q[list] >= CountW'(3);

    // The third entry may be arriving from the link memory
    assign third_effective[list] = refill_q[list] ? link_read_data.index : third_q[list];
    assign third_info_effective[list] = refill_q[list] ? link_read_data.info : third_info_q[list];
  end

  // One removal and one append per cycle reach the memories
  always_comb begin
    link_read_enable   = 1'b0;
    link_read_address  = '0;
    link_write_enable  = 1'b0;
    link_write_address = '0;
    for (int list = 0; list < NUM_LISTS; list++) begin
      if (list_refill[list]) begin
        link_read_enable  = 1'b1;
        link_read_address = AddressW'(third_effective[list]);
      end
      if (link_write[list]) begin
        link_write_enable  = 1'b1;
        link_write_address = AddressW'(tail_q[list]);
      end
    end
  end

  // Update each list
  for (genvar list = 0; list < NUM_LISTS; list++) begin : g_list
    localparam int unsigned Group = list / NUM_CLASSES;
    link_t entry;
    logic [CountW-1:0] count;
    logic [CountW-1:0] count_next;
    logic [CountW-1:0] count_left;
    hdr_index_t head_next;
    entry_info_t head_info_next;
    hdr_index_t second_next;
    entry_info_t second_info_next;
    hdr_index_t third_next;
    entry_info_t third_info_next;
    entry_info_t head_info_q;

    assign entry = enqueue_group_link[Group];
    assign count = count_q[list];
    assign count_next = count + CountW'(list_append[list]) - CountW'(list_remove[list]);

    // Shift up on a removal, then place an append in the first free position
    assign count_left = count - CountW'(list_remove[list]);

    always_comb begin
      head_next = head_q[list];
      head_info_next = head_info_q;
      second_next = second_q[list];
      second_info_next = second_info_q[list];
      third_next = third_effective[list];
      third_info_next = third_info_effective[list];
      if (list_remove[list]) begin
        head_next = second_q[list];
        head_info_next = second_info_q[list];
        second_next = third_effective[list];
        second_info_next = third_info_effective[list];
      end
      if (list_append[list]) begin
        if (count_left == '0) begin
          head_next = entry.index;
          head_info_next = entry.info;
        end else if (count_left == CountW'(1)) begin
          second_next = entry.index;
          second_info_next = entry.info;
        end else if (count_left == CountW'(2)) begin
          third_next = entry.index;
          third_info_next = entry.info;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[list]  <= '0;
        refill_q[list] <= 1'b0;
      end else begin
        if (list_append[list] || list_remove[list]) count_q[list] <= count_next;
        if (list_refill[list] || refill_q[list]) refill_q[list] <= list_refill[list];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_q[list] <= '0;
        head_info_q <= '0;
        tail_q[list] <= '0;
        second_q[list] <= '0;
        second_info_q[list] <= '0;
        third_q[list] <= '0;
        third_info_q[list] <= '0;
      end else begin
        if (list_append[list] || list_remove[list]) begin
          head_q[list] <= head_next;
          head_info_q <= head_info_next;
          second_q[list] <= second_next;
          second_info_q[list] <= second_info_next;
        end
        if (list_append[list]) tail_q[list] <= entry.index;
        if (list_append[list] || list_remove[list] || refill_q[list]) begin
          third_q[list] <= third_next;
          third_info_q[list] <= third_info_next;
        end
      end
    end

    assign list_nonempty_q[list] = count != '0;
    assign list_head_info_q[list] = head_info_q;

    // Work out every outcome from flops, so a late removal only selects one
    assign list_nonempty_kept[list] = count != '0 || list_append[list];
    assign list_head_info_kept[list] = (count == '0) ? entry.info : head_info_q;
    assign list_nonempty_taken[list] = count >= CountW'(2)
        || (count == CountW'(1) && list_append[list]);
    assign list_head_info_taken[list] = (count >= CountW'(2)) ? second_info_q[list] : entry.info;
    assign list_nonempty_taken_twice[list] = count >= CountW'(3)
        || (count == CountW'(2) && list_append[list]);
    assign list_head_info_taken_twice[list] = (count >= CountW'(3)) ?
        third_info_effective[list] : entry.info;
  end

  assign list_head_q = head_q;

  // Keep broadcasts in a ring. Each egress has its own cursor, so a copy
  // held at one egress never hides the later broadcasts from the others. The
  // oldest entry retires once every active egress has moved past it.
  typedef struct packed {
    hdr_index_t    index;
    request_info_t request;
  } broadcast_entry_t;

  localparam int unsigned SlotW = $clog2(BROADCAST_DEPTH);

  broadcast_entry_t [BROADCAST_DEPTH-1:0] broadcast_entry_q;
  broadcast_ptr_t broadcast_head_q;
  broadcast_ptr_t broadcast_tail_q;
  broadcast_ptr_t [NUM_PORTS-1:0] broadcast_cursor_q;
  broadcast_ptr_t broadcast_count;
  broadcast_entry_t broadcast_new;
  port_mask_t broadcast_passed;
  broadcast_ptr_t broadcast_head_next;
  logic broadcast_oldest_new;

  assign broadcast_new = '{
          index: enqueue_group_link[NUM_PORTS].index,
          request: enqueue_group_link[NUM_PORTS].info.request
      };

  // Append at the tail, retire at the head
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      broadcast_entry_q <= '0;
    end else if (broadcast_enqueue) begin
      broadcast_entry_q[broadcast_tail_q[SlotW-1:0]] <= broadcast_new;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      broadcast_head_q <= '0;
      broadcast_tail_q <= '0;
    end else begin
      if (broadcast_enqueue) broadcast_tail_q <= broadcast_tail_q + 1'b1;
      if (broadcast_retire) broadcast_head_q <= broadcast_head_next;
    end
  end

  // Count entries from the pointers, whose wrap bit tells full from empty
  assign broadcast_count = broadcast_tail_q - broadcast_head_q;

  // Leave room for the broadcast that may sit in the enqueue register
  assign broadcast_room = broadcast_count + BROADCAST_PTR_W'(broadcast_enqueue)
      < BROADCAST_PTR_W'(BROADCAST_DEPTH);

  // Move each egress past its copy or skip. The header index at each cursor
  // and at the head is kept in flops, because it can become the descriptor RAM
  // address, which only flops and the accept decode may reach.
  for (genvar egress = 0; egress < NUM_PORTS; egress++) begin : g_cursor
    request_info_t current_request;
    broadcast_ptr_t cursor_next;
    logic index_new;

    assign cursor_next = broadcast_cursor_q[egress] + 1'b1;
    assign index_new = broadcast_enqueue && (broadcast_advance[egress] ?
        cursor_next == broadcast_tail_q : broadcast_cursor_q[egress] == broadcast_tail_q);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        broadcast_cursor_q[egress] <= '0;
      end else if (broadcast_advance[egress]) begin
        broadcast_cursor_q[egress] <= cursor_next;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        broadcast_index_q[egress] <= '0;
      end else if (index_new) begin
        broadcast_index_q[egress] <= broadcast_new.index;
      end else if (broadcast_advance[egress]) begin
        broadcast_index_q[egress] <= broadcast_entry_q[cursor_next[SlotW-1:0]].index;
      end
    end

    assign current_request = broadcast_entry_q[broadcast_cursor_q[egress][SlotW-1:0]].request;
    assign broadcast_waiting_q[egress] = broadcast_cursor_q[egress] != broadcast_tail_q;

    // An append this cycle shows at once where the egress has seen every
    // earlier broadcast
    assign broadcast_waiting_kept[egress] = broadcast_waiting_q[egress] || broadcast_enqueue;
    assign broadcast_request_kept[egress] = broadcast_waiting_q[egress] ?
        current_request : broadcast_new.request;

    assign broadcast_passed[egress] = !broadcast_ports[egress]
        || broadcast_cursor_q[egress] != broadcast_head_q;
  end

  assign broadcast_served_q = broadcast_count != '0 && broadcast_passed == '1;

  assign broadcast_head_next = broadcast_head_q + 1'b1;
  assign broadcast_oldest_new = broadcast_enqueue && (broadcast_retire ?
      broadcast_head_next == broadcast_tail_q : broadcast_head_q == broadcast_tail_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      broadcast_oldest_index_q <= '0;
    end else if (broadcast_oldest_new) begin
      broadcast_oldest_index_q <= broadcast_new.index;
    end else if (broadcast_retire) begin
      broadcast_oldest_index_q <= broadcast_entry_q[broadcast_head_next[SlotW-1:0]].index;
    end
  end

  // Links and descriptors by entry index
  pza_ram_2p #(
      .WIDTH($bits(link_t)),
      .DEPTH(ENTRIES)
  ) u_link_ram (
      .clk          (clk),
      .read_enable  (link_read_enable),
      .read_address (link_read_address),
      .read_data    (link_read_data),
      .write_enable (link_write_enable),
      .write_address(link_write_address),
      .write_data   ({enqueue_index, enqueue_info})
  );

  pza_ram_2p #(
      .WIDTH($bits(desc_t)),
      .DEPTH(ENTRIES)
  ) u_desc_ram (
      .clk          (clk),
      .read_enable  (read_fetch),
      .read_address (read_head),
      .read_data    (read_desc),
      .write_enable (enqueue_valid),
      .write_address(AddressW'(enqueue_index)),
      .write_data   (enqueue_desc)
  );

  // Mark the cycle the descriptor arrives
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_done_q <= 1'b0;
    end else begin
      read_done_q <= read_valid;
    end
  end

endmodule
