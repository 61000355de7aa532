// System testbench models and tests

package bb_sys_tb_pkg;
  import bb_fabric_pkg::*;
  import bb_l1d_pkg::OP_LOAD;
  import bb_l1d_pkg::OP_STORE;
  import bb_l1d_pkg::OP_LR;
  import bb_l1d_pkg::OP_SC;
  import bb_l1d_pkg::OP_AMO;
  import bb_l1d_pkg::OP_FENCE;
  import bb_l1d_pkg::core_op_e;
  import bb_l1d_pkg::core_id_t;
  import bb_l1d_pkg::core_rsp_t;
  import bb_home_pkg::*;

  `include "bb_sys_tb_util.svh"
  `include "bb_sys_tb_config.svh"
  `include "bb_sys_tb_checker.svh"
  `include "bb_sys_tb_core.svh"
  `include "bb_sys_tb_memory.svh"
  `include "bb_sys_tb_io.svh"
  `include "bb_sys_tb_link.svh"
  `include "bb_sys_tb_env.svh"
  `include "bb_sys_tb_tests.svh"
endpackage
