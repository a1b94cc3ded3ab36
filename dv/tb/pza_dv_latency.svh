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

// Egress state seen by the monitor in the last cycle: classes requested and bookings not yet sent
bit [2:0] latency_requested[9];
int latency_open_bookings[9];
int latency_oldest_requester[9];
int latency_oldest_class[9];

// What an egress beat slot carried, or what kept TLP data from it
typedef enum int {
  SLOT_DATA,
  SLOT_ARRIVING,
  SLOT_CROSSING,
  SLOT_CREDIT,
  SLOT_BOOKING,
  SLOT_INGRESS,
  SLOT_NO_TRAFFIC
} slot_cause_e;
localparam int NUM_SLOT_CAUSES = 7;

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
  latency_record_t arriving_records[$];  // measured bookings whose TLP had not ended at its first egress beat
  pza_tlp arriving_tlps[$];

  // Egress beat slots while measuring, by cause, and the largest TLP of each class seen
  longint slot_causes[9][NUM_SLOT_CAUSES];

  // Latest records, matched or not, for tests that look at one booking
  latency_record_t recent[$];

  // Crossing slots by the number of bookings then open (1, 2, 3, 4 or more)
  longint crossing_depth[9][4];
  int unsigned largest_data[3];

  function new(int port_widths[9]);
    width = port_widths;
  endfunction

  // Follow a port that trained narrower than its strap
  function void set_width(int port, int lanes);
    width[port] = lanes;
  endfunction

  // Note a TLP sent by a partner that the model routes to one egress
  function void arrived(int ingress, int egress, int tlp_class, pza_tlp tlp);
    arrivals[ingress][egress][tlp_class].push_back(tlp);
    if (tlp.data_credits() > largest_data[tlp_class]) largest_data[tlp_class] = tlp.data_credits();
  endfunction

  // TLPs routed to an egress that have not started there, bookings included
  function int waiting_for(int egress);
    int count = 0;
    for (int ingress = 0; ingress < 9; ingress++)
    for (int c = 0; c < 3; c++) count += arrivals[ingress][egress][c].size();
    return count;
  endfunction

  // Can the partner's advertised credits take one more of the largest TLPs of a class
  function bit partner_has_credit(pza_link_partner partner, int c);
    if (partner.adv_hdr[c] != 0 && partner.rx_sent_hdr[c] - partner.rx_used_hdr[c] < 1) return 0;
    if (partner.adv_data[c] != 0 &&
        partner.rx_sent_data[c] - partner.rx_used_data[c] < longint'(largest_data[c]))
      return 0;
    return 1;
  endfunction

  // Is the TLP of an egress's oldest open booking still arriving from its partner
  function bit oldest_arriving(int egress);
    int requester = latency_oldest_requester[egress];
    int tlp_class = latency_oldest_class[egress];
    pza_tlp tlp;
    if (requester < 0 || requester >= 9 || tlp_class < 0 || tlp_class >= 3) return 0;
    if (arrivals[requester][egress][tlp_class].size() == 0) return 0;
    tlp = arrivals[requester][egress][tlp_class][0];
    return tlp.last_cycle < tlp.first_cycle;
  endfunction

  // Charge the last beat slot of every egress to one cause, once per cycle while measuring
  function void sample_slots(pza_link_partner partners[9]);
    if (!measuring) return;
    for (int e = 0; e < 9; e++) begin
      slot_cause_e cause;
      bit credit = 0;
      if (partners[e] == null || !partners[e].slot_ready) continue;
      for (int c = 0; c < 3; c++)
      if (latency_requested[e][c] && partner_has_credit(partners[e], c)) credit = 1;
      if (partners[e].slot_data) cause = SLOT_DATA;
      else if (latency_open_bookings[e] > 0 && oldest_arriving(e)) cause = SLOT_ARRIVING;
      else if (latency_open_bookings[e] > 0) cause = SLOT_CROSSING;
      else if (latency_requested[e] != 0 && !credit) cause = SLOT_CREDIT;
      else if (latency_requested[e] != 0) cause = SLOT_BOOKING;
      else if (waiting_for(e) > 0) cause = SLOT_INGRESS;
      else cause = SLOT_NO_TRAFFIC;
      slot_causes[e][cause]++;
      if (cause == SLOT_CROSSING)
        crossing_depth[e][latency_open_bookings[e]>4?3 : latency_open_bookings[e]-1]++;
    end
  endfunction

  function longint slots_of(int egress);
    longint sum = 0;
    for (int k = 0; k < NUM_SLOT_CAUSES; k++) sum += slot_causes[egress][k];
    return sum;
  endfunction

  // Print the share of each cause per egress
  function void report_slots(string prefix, int last);
    for (int e = 0; e <= last; e++) begin
      real slots = slots_of(e) == 0 ? 1.0 : real'(slots_of(e));
      $display(
          "%s egress %0d beat slots: data %0.1f%%, booked and still arriving %0.1f%%, booked and crossing %0.1f%%, credit-starved %0.1f%%, waiting for booking %0.1f%%, held at ingress %0.1f%%, no traffic %0.1f%%",
          prefix, e, 100.0 * slot_causes[e][SLOT_DATA] / slots,
          100.0 * slot_causes[e][SLOT_ARRIVING] / slots,
          100.0 * slot_causes[e][SLOT_CROSSING] / slots,
          100.0 * slot_causes[e][SLOT_CREDIT] / slots, 100.0 * slot_causes[e][SLOT_BOOKING] / slots,
          100.0 * slot_causes[e][SLOT_INGRESS] / slots,
          100.0 * slot_causes[e][SLOT_NO_TRAFFIC] / slots);
      $display(
          "%s egress %0d crossing slots with 1, 2, 3 and 4 or more bookings open: %0d, %0d, %0d, %0d",
          prefix, e, crossing_depth[e][0], crossing_depth[e][1], crossing_depth[e][2],
          crossing_depth[e][3]);
    end
  endfunction

  // Count a request as made before or after its TLP's last beat
  function void count_request(latency_record_t record, pza_tlp tlp);
    if (tlp.last_cycle - tlp.first_cycle < 2) return;
    if (record.eligible < tlp.last_cycle) early_requests[record.requester][record.egress]++;
    if (record.eligible > tlp.last_cycle) late_requests[record.requester][record.egress]++;
  endfunction

  // Match each new record of the monitor with its arrival
  function void collect();
    latency_record_t still_records[$];
    pza_tlp still_tlps[$];

    // Count cut-through TLPs that have ended since their first egress beat
    foreach (arriving_tlps[i])
    if (arriving_tlps[i].last_cycle < arriving_tlps[i].first_cycle) begin
      still_records.push_back(arriving_records[i]);
      still_tlps.push_back(arriving_tlps[i]);
    end else count_request(arriving_records[i], arriving_tlps[i]);
    arriving_records = still_records;
    arriving_tlps = still_tlps;

    while (latency_records.size() > 0) begin
      latency_record_t record = latency_records.pop_front();
      pza_tlp tlp;
      longint arrival;
      int mode;
      recent.push_back(record);
      if (recent.size() > 64) void'(recent.pop_front());
      if (record.requester >= 9) continue;
      if (arrivals[record.requester][record.egress][record.tlp_class].size() == 0) begin
        unmatched++;
        continue;
      end
      tlp = arrivals[record.requester][record.egress][record.tlp_class].pop_front();
      arrival = tlp.first_cycle;
      if (!measuring) continue;
      if (tlp.last_cycle < tlp.first_cycle) begin
        arriving_records.push_back(record);
        arriving_tlps.push_back(tlp);
      end else count_request(record, tlp);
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
