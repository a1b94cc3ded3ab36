// Forwarding modes between trained widths and rates at the x8 strap

class tb_cover_forwarding extends tb_fabric;
  typedef struct {
    int ingress;
    int ingress_lanes;
    int ingress_rate;
    int egress;
    int egress_lanes;
    int egress_rate;
  } pair_t;

  // Ingress bandwidth in lanes times 0.5 GT/s up to which a 512-byte write lasts long enough at
  // its ingress to show a cut-through request
  localparam int CUT_THROUGH_CHECK_LIMIT = 160;

  function new(pza_env test_env, pza_apb test_apb);
    super.new(test_env, test_apb);
    name = "tb_cover_forwarding";
  endfunction

  // Retrain a downstream port unless it already runs at this width and rate code
  task train_to(int p, int lanes, int rate);
    if (p == 0 || env.model.link_lanes(p) == lanes && env.trained_rate[p] == rate) return;
    train(p, lanes, rate);
  endtask

  task run_pair(pair_t pair, int index);
    int ingresses[$] = '{pair.ingress};
    int egresses[$] = '{pair.egress};
    bit check_cut_through;
    train_to(pair.ingress, pair.ingress_lanes, pair.ingress_rate);
    train_to(pair.egress, pair.egress_lanes, pair.egress_rate);
    check_cut_through = env.model.link_lanes(pair.ingress) * env.model.lane_rate(pair.ingress) <=
        CUT_THROUGH_CHECK_LIMIT;
    begin_case($sformatf(
               "port %0d at x%0d and rate code %0d to port %0d at x%0d and rate code %0d",
               pair.ingress,
               env.model.link_lanes(
                   pair.ingress
               ),
               env.trained_rate[pair.ingress],
               pair.egress,
               env.model.link_lanes(
                   pair.egress
               ),
               env.trained_rate[pair.egress]
               ));
    env.latency_split.measuring = 1;
    stalled_writes(pair.ingress, pair.egress, 2, 160 + 4 * index);
    env.latency_split.measuring = 0;
    check_forwarding(ingresses, egresses, 2, check_cut_through);
  endtask

  task run();
    bit up;
    // Rate code 5 is 32 GT/s, 4 is 16 GT/s, 3 is 8 GT/s and 2 is 5 GT/s. Port 0 stays at x16.
    pair_t pairs[$];
    pairs.push_back('{0, 16, 5, 1, 8, 5});
    pairs.push_back('{1, 8, 5, 0, 16, 5});
    pairs.push_back('{1, 8, 5, 2, 8, 5});
    pairs.push_back('{3, 4, 5, 1, 8, 5});
    pairs.push_back('{1, 8, 5, 3, 4, 5});
    pairs.push_back('{4, 2, 5, 3, 4, 5});
    pairs.push_back('{1, 8, 5, 4, 2, 5});
    pairs.push_back('{2, 1, 3, 3, 4, 5});
    pairs.push_back('{2, 1, 3, 4, 1, 2});
    pairs.push_back('{4, 1, 2, 2, 1, 3});
    pairs.push_back('{3, 4, 3, 1, 8, 4});
    last = env.model.num_active() - 1;
    set_credit_groups();
    set_ack_delay(0, 16);
    bring_up(up);
    if (!up) return;
    enumerate();
    if (!enumerated) return;
    progress("Max_Payload_Size 512 bytes on every bridge");
    for (int p = 0; p <= last; p++) begin
      config_write(p != 0, bridge_target(p), 12'h050, 32'h0000_0850);
      env.agents[p].max_payload = 512;
    end
    env.drain(20000);

    foreach (pairs[i]) run_pair(pairs[i], i);
  endtask
endclass
