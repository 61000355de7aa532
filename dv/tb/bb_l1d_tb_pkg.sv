// Bushbaby-L1D testbench models

package bb_l1d_tb_pkg;
  import bb_fabric_pkg::*;
  import bb_l1d_pkg::*;

  `include "bb_l1d_tb_util.svh"
  `include "bb_l1d_tb_config.svh"
  `include "bb_l1d_tb_checker.svh"
  `include "bb_l1d_tb_home.svh"
  `include "bb_l1d_tb_peer.svh"
  `include "bb_l1d_tb_core.svh"
  `include "bb_l1d_tb_monitor.svh"
  `include "bb_l1d_tb_env.svh"
endpackage
