// Testbench classes of the attention engine: monitors, scoreboard and tests.
package shr_tb_pkg;

  import shr_dv_pkg::*;
  import shr_model_pkg::*;
  import shr_stim_pkg::*;

  `include "shr_registers.svh"
  `include "shr_coverage.svh"
  `include "shr_scoreboard.svh"
  `include "shr_axi_monitor.svh"
  `include "shr_env.svh"
  `include "shr_tests.svh"

endpackage
