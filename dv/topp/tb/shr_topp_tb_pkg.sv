// Testbench classes of the sampler: monitor, scoreboard, environment and tests.
package shr_topp_tb_pkg;

  import shr_dv_pkg::*;
  import shr_topp_model_pkg::*;

  `include "shr_topp_registers.svh"
  `include "shr_topp_job.svh"
  `include "shr_topp_memory_view.svh"
  `include "shr_topp_coverage.svh"
  `include "shr_topp_scoreboard.svh"
  `include "shr_topp_monitor.svh"
  `include "shr_topp_env.svh"
  `include "shr_topp_tests.svh"

endpackage
