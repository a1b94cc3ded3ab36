// Testbench classes

package pza_dv_pkg;

  `include "pza_dv_tlp.svh"
  `include "pza_dv_vectors.svh"
  `include "pza_dv_link.svh"
  `include "pza_dv_bridge.svh"
  `include "pza_dv_model.svh"
  `include "pza_dv_scoreboard.svh"
  `include "pza_dv_agents.svh"
  `include "pza_dv_apb.svh"
  `include "pza_dv_env.svh"
  `include "pza_test_base.svh"
  `include "tb_dv_selftest.svh"
  `include "tb_main_x16.svh"
  `include "tb_latency.svh"
  `include "tb_link_faults.svh"
  `include "tb_ordering.svh"
  `include "tb_broadcast.svh"
  `include "tb_containment.svh"
  `include "tb_resets.svh"
  `include "tb_window_move.svh"
  `include "tb_surprise_down.svh"
  `include "tb_intx.svh"
  `include "tb_hotplug.svh"
  `include "tb_throughput.svh"
  `include "tb_config.svh"

endpackage
