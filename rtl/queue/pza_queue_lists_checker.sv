// Linked list checker

module pza_queue_lists_checker
  import pza_pkg::*;
  import pza_queue_pkg::*;
#(
    parameter  int unsigned ENTRIES = 528,
    localparam int unsigned CountW  = $clog2(ENTRIES + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic enqueue_valid,
    input logic [NUM_LISTS-1:0] enqueue_append,
    input hdr_index_t enqueue_index,
    input entry_info_t enqueue_info,
    input link_t [NUM_PORTS:0] enqueue_group_link,
    input logic read_valid,
    input logic [NUM_LISTS-1:0] read_remove,
    input logic read_fetch,
    input hdr_index_t read_head,
    input hdr_index_t [NUM_LISTS-1:0] head_q,
    input logic [NUM_LISTS-1:0][CountW-1:0] count_q,
    input logic [NUM_LISTS-1:0] list_refill,
    input logic [NUM_LISTS-1:0] link_write,
    input port_mask_t broadcast_ports,
    input logic broadcast_enqueue,
    input port_mask_t broadcast_advance,
    input logic broadcast_retire,
    input logic broadcast_served_q,
    input port_mask_t broadcast_waiting_q,
    input broadcast_ptr_t broadcast_head_q,
    input broadcast_ptr_t broadcast_tail_q,
    input broadcast_ptr_t [NUM_PORTS-1:0] broadcast_cursor_q
);

  logic [CountW+4:0] total_count;
  logic [LIST_W-1:0] remove_list;
  logic [NUM_LISTS-1:0] list_nonempty;

  always_comb begin
    total_count = '0;
    for (int list = 0; list < NUM_LISTS; list++) total_count += (CountW + 5)'(count_q[list]);
  end

  always_comb begin
    remove_list = '0;
    for (int list = 0; list < NUM_LISTS; list++) begin
      list_nonempty[list] = count_q[list] != '0;
      if (read_remove[list]) remove_list = LIST_W'(list);
    end
  end

  // Only existing heads are read, and only stored indices are appended
  a_read_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) (read_remove & ~list_nonempty) == '0);

  a_remove_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(read_remove));

  a_remove_read :
  assert property (@(posedge clk) disable iff (!rst_n) read_remove != '0 |-> read_valid);

  // The descriptor read is the head of the list read
  a_read_fetched :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> read_fetch);

  a_read_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_remove != '0 |-> read_head == head_q[remove_list]);

  // Each list appends the same entry that the RAMs are written with
  a_append_valid :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {enqueue_append, broadcast_enqueue}
  ) && (enqueue_append != '0 || broadcast_enqueue) == enqueue_valid);

  for (genvar list = 0; list < NUM_LISTS; list++) begin : g_append
    a_group_copy :
    assert property (@(posedge clk) disable iff (!rst_n) enqueue_append[list]
        |-> enqueue_group_link[list/NUM_CLASSES] == {enqueue_index, enqueue_info});
  end

  a_enqueue_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      enqueue_valid |-> int'(enqueue_index) < ENTRIES);

  // An index sits in one list at most, so the lists never hold more than the store
  a_total_bound :
  assert property (@(posedge clk) disable iff (!rst_n) total_count <= (CountW + 5)'(ENTRIES));

  // One link read and one link write a cycle
  a_one_refill :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(list_refill));

  a_one_link_write :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(link_write));

  // The broadcast ring never overflows, and no egress passes its tail
  a_broadcast_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      broadcast_enqueue |-> (broadcast_tail_q - broadcast_head_q)
          < broadcast_ptr_t'(BROADCAST_DEPTH));

  a_broadcast_advance :
  assert property (@(posedge clk) disable iff (!rst_n)
      (broadcast_advance & ~broadcast_waiting_q) == '0);

  // A broadcast retires only after every active egress has moved past it
  a_broadcast_retire :
  assert property (@(posedge clk) disable iff (!rst_n) broadcast_retire |-> broadcast_served_q);

  for (genvar egress = 0; egress < NUM_PORTS; egress++) begin : g_cursor
    a_cursor_in_ring :
    assert property (@(posedge clk) disable iff (!rst_n) broadcast_ports[egress]
        |-> (broadcast_cursor_q[egress] - broadcast_head_q)
            <= (broadcast_tail_q - broadcast_head_q));
  end

endmodule

bind pza_queue_lists pza_queue_lists_checker #(
    .ENTRIES(ENTRIES)
) u_lists_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .enqueue_valid      (enqueue_valid),
    .enqueue_append     (enqueue_append),
    .enqueue_index      (enqueue_index),
    .enqueue_info       (enqueue_info),
    .enqueue_group_link (enqueue_group_link),
    .read_valid         (read_valid),
    .read_remove        (read_remove),
    .read_fetch         (read_fetch),
    .read_head          (hdr_index_t'(read_head)),
    .head_q             (head_q),
    .count_q            (count_q),
    .list_refill        (list_refill),
    .link_write         (link_write),
    .broadcast_ports    (broadcast_ports),
    .broadcast_enqueue  (broadcast_enqueue),
    .broadcast_advance  (broadcast_advance),
    .broadcast_retire   (broadcast_retire),
    .broadcast_served_q (broadcast_served_q),
    .broadcast_waiting_q(broadcast_waiting_q),
    .broadcast_head_q   (broadcast_head_q),
    .broadcast_tail_q   (broadcast_tail_q),
    .broadcast_cursor_q (broadcast_cursor_q)
);
