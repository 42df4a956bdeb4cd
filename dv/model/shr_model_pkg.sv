// Reference model of the attention engine: arithmetic, memory image and jobs.
package shr_model_pkg;

  `include "shr_ref_fp.svh"
  `include "shr_memory_image.svh"
  `include "shr_descriptor.svh"
  `include "shr_ref_model.svh"

endpackage
