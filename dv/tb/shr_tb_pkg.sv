// Testbench classes of the attention engine: memory, monitors, scoreboard and tests.
package shr_tb_pkg;

  import shr_model_pkg::*;
  import shr_stim_pkg::*;

  `include "shr_coverage.svh"
  `include "shr_scoreboard.svh"
  `include "shr_apb_driver.svh"
  `include "shr_axi_memory.svh"
  `include "shr_axi_monitor.svh"
  `include "shr_env.svh"
  `include "shr_tests.svh"

endpackage
