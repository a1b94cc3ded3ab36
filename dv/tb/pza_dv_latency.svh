// Latency split of switched TLPs

// One booking, from the latency monitor bound into the testbench top
typedef struct {
  int requester;  // ingress port, or 9 for the egress's own local queue
  int egress;
  int tlp_class;
  longint eligible;
  longint booked;
  longint egress_first;
  bit consumed;
} latency_record_t;

latency_record_t latency_records[$];
int latency_unmatched_starts;
int latency_unmatched_bookings;

class pza_latency_split;
  // TLPs sent by the partners per ingress, egress and class, in arrival order
  pza_tlp arrivals[9][9][3][$];
  bit measuring;
  int unmatched;
  int records;

  // Sums per class and forwarding mode (0 cut-through, 1 store and forward)
  longint count[3][2];
  longint forward_sum[3][2];
  longint queue_sum[3][2];
  longint fabric_sum[3][2];
  longint total_max[3][2];

  int width[9];

  // Long TLPs per ingress and egress requested before and after their last beat arrived
  int early_requests[9][9];
  int late_requests[9][9];

  function new(int port_widths[9]);
    width = port_widths;
  endfunction

  // Note a TLP sent by a partner that the model routes to one egress
  function void arrived(int ingress, int egress, int tlp_class, pza_tlp tlp);
    arrivals[ingress][egress][tlp_class].push_back(tlp);
  endfunction

  // Match each new record of the monitor with its arrival
  function void collect();
    while (latency_records.size() > 0) begin
      latency_record_t record = latency_records.pop_front();
      pza_tlp tlp;
      longint arrival;
      int mode;
      if (record.requester >= 9) continue;
      if (arrivals[record.requester][record.egress][record.tlp_class].size() == 0) begin
        unmatched++;
        continue;
      end
      tlp = arrivals[record.requester][record.egress][record.tlp_class].pop_front();
      arrival = tlp.first_cycle;
      if (!measuring) continue;
      if (tlp.last_cycle - tlp.first_cycle >= 2) begin
        if (record.eligible < tlp.last_cycle) early_requests[record.requester][record.egress]++;
        if (record.eligible > tlp.last_cycle) late_requests[record.requester][record.egress]++;
      end
      mode = width[record.requester] >= width[record.egress] ? 0 : 1;
      records++;
      count[record.tlp_class][mode]++;
      forward_sum[record.tlp_class][mode] += record.eligible - arrival;
      queue_sum[record.tlp_class][mode] += record.booked - record.eligible;
      fabric_sum[record.tlp_class][mode] += record.egress_first - record.booked;
      if (record.egress_first - arrival > total_max[record.tlp_class][mode])
        total_max[record.tlp_class][mode] = record.egress_first - arrival;
    end
  endfunction

  // Print the mean split per class and mode
  function void report(string prefix);
    string class_names[3] = '{"P", "NP", "CPL"};
    string mode_names [2] = '{"cut-through", "store-and-forward"};
    for (int c = 0; c < 3; c++)
    for (int mode = 0; mode < 2; mode++) begin
      real samples = real'(count[c][mode]);
      if (count[c][mode] == 0) continue;
      $display(
          "%s latency %s %s over %0d TLPs: %s %0.1f, queuing %0.1f, fabric %0.1f cycles (mean), total max %0d",
          prefix, class_names[c], mode_names[mode], count[c][mode], mode_names[mode],
          real'(forward_sum[c][mode]) / samples, real'(queue_sum[c][mode]) / samples,
          real'(fabric_sum[c][mode]) / samples, total_max[c][mode]);
    end
  endfunction
endclass
