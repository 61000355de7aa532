// Bushbaby home node testbench models and tests

package bb_home_tb_pkg;
  import bb_fabric_pkg::*;
  import bb_home_pkg::*;

  `include "bb_home_tb_util.svh"
  `include "bb_home_tb_config.svh"
  `include "bb_home_tb_model.svh"
  `include "bb_home_tb_memory.svh"
  `include "bb_home_tb_cache.svh"
  `include "bb_home_tb_io.svh"
  `include "bb_home_tb_env.svh"
  `include "bb_home_tb_tests.svh"
endpackage
