// Testbench pieces shared by the engine and the quantizer.
package shr_dv_pkg;

  localparam int SHR_AXI_ID_W = 7;  // widest AXI ID of the blocks

  `include "shr_memory_image.svh"
  `include "shr_random.svh"
  `include "shr_error_sink.svh"
  `include "shr_cover_bins.svh"
  `include "shr_axi_memory.svh"
  `include "shr_apb_driver.svh"

endpackage
