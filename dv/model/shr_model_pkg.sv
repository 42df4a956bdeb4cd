// Reference model of the attention engine: arithmetic and jobs.
package shr_model_pkg;

  import shr_dv_pkg::*;

  `include "shr_ref_fp.svh"
  `include "shr_descriptor.svh"
  `include "shr_ref_model.svh"

endpackage
