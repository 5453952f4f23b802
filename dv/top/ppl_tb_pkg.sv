// geometry of the testbench, chosen per test by the build
`ifndef PPL_TB_CFG
`define PPL_TB_CFG PPL_CFG_TEST
`endif

package ppl_tb_pkg;
  import ppl_pkg::*;
  import ppl_tb_regs_pkg::*;

  // map scan unit states, as in the model header
  localparam int PPL_UNIT_PROGRAMMED = 0;
  localparam int PPL_UNIT_ERASED = 1;
  localparam int PPL_UNIT_UNREADABLE = 2;
  localparam int PPL_UNIT_MISSING = 3;

  typedef class ppl_cap_model;
  typedef class ppl_host;
  typedef class ppl_test;

  `include "ppl_tb_dpi.svh"
  `include "ppl_tb_report.svh"
  `include "ppl_tb_random.svh"
  `include "ppl_tb_config.svh"
  `include "ppl_dram_model.svh"
  `include "ppl_nand_array.svh"
  `include "ppl_cap_model.svh"
  `include "ppl_flash_channel.svh"
  `include "ppl_flash_tally.svh"
  `include "ppl_apb_driver.svh"
  `include "ppl_cmd_driver.svh"
  `include "ppl_cpl_monitor.svh"
  `include "ppl_host.svh"
  `include "ppl_env.svh"
  `include "ppl_test.svh"
  `include "ppl_test_host.svh"
  `include "ppl_test_trim.svh"
  `include "ppl_test_flash.svh"
  `include "ppl_test_error.svh"
  `include "ppl_test_reset.svh"
  `include "ppl_test_energy.svh"
  `include "ppl_test_registers.svh"
  `include "ppl_test_gc.svh"
  `include "ppl_test_counters.svh"
  `include "ppl_test_holdup.svh"
  `include "ppl_test_log.svh"
  `include "ppl_test_powercut.svh"
  `include "ppl_test_protocol.svh"
  `include "ppl_test_steady.svh"
  `include "ppl_test_cuts.svh"
  `include "ppl_test_logspace.svh"
  `include "ppl_test_mount_fault.svh"
  `include "ppl_test_map_error.svh"
  `include "ppl_test_gc_failed_die.svh"
  `include "ppl_tests.svh"
endpackage
