// Two-switch testbench classes
package tb_fabric_pkg;
  import iw_pkg::*;
  import tb_switch_pkg::*;

  `include "tb_fabric_sb.svh"
  `include "tb_link.svh"
  `include "tb_fabric_env.svh"
  `include "tb_fabric_test.svh"
  `include "tb_test_fabric_mixed.svh"
  `include "tb_test_fabric_spread.svh"
endpackage
