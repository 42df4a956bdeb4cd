// Combinational floating-point helpers shared by the datapath units.
package shr_fp_pkg;
  import shr_pkg::*;

endpackage
