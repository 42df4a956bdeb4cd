[options]
mode bmc
# Bounded: one operation on any idle heap of 16 entries, with two levels in front of the tail.
depth 9

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SHR_TOPK_RANK_W=2 -G HEAP_SIZE=16 -G PAGE_BITS=5 --top shr_topk_heap_formal shr_pkg.sv shr_fp_pkg.sv shr_topk_pkg.sv shr_ram_1p.sv shr_topk_level.sv shr_topk_tail.sv shr_topk_heap.sv shr_topk_heap_formal.sv
prep -top shr_topk_heap_formal

[files]
rtl/common/shr_pkg.sv
rtl/common/shr_fp_pkg.sv
rtl/common/shr_ram_1p.sv
rtl/topk/shr_topk_pkg.sv
rtl/topk/shr_topk_level.sv
rtl/topk/shr_topk_tail.sv
rtl/topk/shr_topk_heap.sv
dv/formal/shr_topk_heap_formal.sv
