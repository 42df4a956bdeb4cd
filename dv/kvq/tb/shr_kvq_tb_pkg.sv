// Testbench classes of the quantizer: monitor, scoreboard, environment and tests.
package shr_kvq_tb_pkg;

  import shr_dv_pkg::*;
  import shr_kvq_model_pkg::*;
  import shr_kvq_power_pkg::*;

  `include "shr_kvq_registers.svh"
  `include "shr_kvq_memory_view.svh"
  `include "shr_kvq_job.svh"
  `include "shr_kvq_coverage.svh"
  `include "shr_kvq_scoreboard.svh"
  `include "shr_kvq_monitor.svh"
  `include "shr_kvq_env.svh"
  `include "shr_kvq_tests.svh"

endpackage
