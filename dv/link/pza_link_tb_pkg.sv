// Link testbench classes

package pza_link_tb_pkg;

  `include "pza_dv_tlp.svh"
  `include "pza_dv_vectors.svh"
  `include "pza_dv_link.svh"
  `include "pza_dv_bridge.svh"
  `include "pza_dv_model.svh"
  `include "pza_dv_cover.svh"

endpackage
