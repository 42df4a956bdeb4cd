// Reference model of the KV-page quantizer: descriptors, arithmetic and job outcomes.
package shr_kvq_model_pkg;

  typedef logic [511:0] shr_kvq_line_t;
  typedef logic [15:0] shr_kvq_half_t[16][128];  // BF16 values of one half, token by channel
  typedef logic [7:0] shr_kvq_codes_t[16][128];  // FP8 codes of one half

  typedef enum bit {
    KVQ_E4M3 = 1'b0,
    KVQ_E5M2 = 1'b1
  } shr_kvq_format_e;

  typedef struct {
    longint unsigned addr;
    shr_kvq_line_t   data;
  } shr_kvq_write_t;

  typedef struct {
    longint unsigned first;
    longint unsigned bytes;
  } shr_kvq_range_t;

  `include "shr_kvq_mem_view.svh"
  `include "shr_kvq_desc.svh"
  `include "shr_kvq_expect.svh"
  `include "shr_kvq_ref_model.svh"

endpackage
