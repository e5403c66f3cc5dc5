// Top-level testbench classes
package otoe_tb_pkg;
  `include "otoe_tb_util.svh"
  `include "otoe_tb_mac.svh"
  `include "otoe_tb_axi.svh"
  `include "otoe_tb_tally.svh"
  `include "otoe_tb_peer.svh"
  `include "otoe_tb_host.svh"
  `include "otoe_tb_model.svh"
  `include "otoe_tb_env.svh"
endpackage
