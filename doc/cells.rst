Common cells
============

The datapath units share a small set of arithmetic cells and helper functions,
and every unit uses the same RAM wrapper, FIFO, clock gate and reset
synchronizer. The arithmetic cells follow the rules of the Shrike-ATTN interface
specification (section Arithmetic) to the bit: round to nearest even,
subnormal inputs taken as zero, results below 2^-126 after rounding with an
unbounded exponent flushed to zero of their sign, overflow to infinity and the
canonical NaN.

Arithmetic cells
----------------

Each arithmetic cell has operand flops that load only when ``in_valid`` is
high, and ``out_valid`` follows ``in_valid`` by the latency in the table. The
result of the adder and the FP32 multiplier is combinational from the last
internal flop, so the caller registers it, for example in an accumulator. An adder result can therefore be fed back
as an operand one cycle after ``out_valid``, so a sum that is updated every
four cycles or more closes its loop through one adder.

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Cell
     - Latency
     - Function
   * - ``shr_fp32_add``
     - 3, or 4 with ``ROUND_STAGE``
     - FP32 sum. Stage 1 aligns the smaller operand on the exponent
       difference. Its sticky bit comes from each operand's trailing zeros
       and the shift of each direction, alongside the swap, and not from
       the bits that the shifter pushes out. Stage 2 adds; a negative difference of equal exponents
       takes the reverse subtraction so no negate is needed. Stage 3 has two
       paths. A sum that needs a shift of two places or less is rounded. A
       longer shift only follows a subtraction of operands whose exponents
       differ by one or less, which is exact, so that path counts leading
       zeros and skips the rounder. The chosen fraction, the rounding
       decision and both exponents that the increment can give, with their
       range checks, then go to the increment and pack. With ``ROUND_STAGE``
       set they pass a flop first
   * - ``shr_lane_mul``
     - 4
     - BF16 stream operand times an FP32 coefficient (8 × 24 significands),
       rounded once to FP32. A BF16 coefficient given as ``{bf16, 16'h0}``
       gives an exact product. Stage 1 multiplies the stream significand by
       the coefficient significand in two parts, split at bit 12, and forms
       the exponent for each outcome of the normalize and the rounding carry,
       each with its underflow and overflow check. Stage 2 adds the parts
       over the top 20 product bits, normalizes and decides the rounding.
       Stage 3 increments the fraction and picks the exponent on its carry,
       so nothing is added after the carry. Unlike the other cells, the
       product then leaves from an output flop, because the multiply array
       compares lane products before its own register.
   * - ``shr_fp32_mul``
     - 3
     - FP32 × FP32. Stage 1 reduces the 24 partial products to a sum and a
       carry row in seven levels of 3:2 counters and adds their low 22 bits.
       Stage 2 adds the high 26 bits, normalizes and forms a sticky bit for
       each width. Stage 3 rounds the exact product once to FP32
       (``out_product``) and once to BF16 (``out_product_bf16``). Synthesis
       builds ripple-carry adders, so the 48-bit add is split across the two
       stages.

The adder had two stages at first. Synthesis of the whole design at the slow
corner showed its alignment and add in one stage missing 2,500 ps by about
450 ps, so the add now has a stage of its own. The lane multiplier normalized,
rounded and packed in one stage until the path report of ``make synth`` showed
that stage 340 ps short, through the select on the leading product bit, the
increment and the range checks in a row. The rounding now has a stage of its
own, which takes the lane multiplier from three cycles to four. The 8 × 24
product with its carry chain then missed the cycle by about 300 ps in the path
report of ``make synth-unit-mul_array``, so the multiply is split into two
parts that stage 2 adds. The adder's last stage, feeding the next adder of the
multiply array's trees, then missed the cycle by about 190 ps in the same
report, so the tree adders take the round stage. The units size their delay
lines from the latencies in ``shr_fp_pkg``, so only that package states them.

Synthesis builds each sum and product to just meet its own estimate of timing
after layout, and builds a carry chain as a ripple wherever that estimate
allows. The path report times the same netlist with high-fanout nets
unbuffered, so a stage that is full by the estimate shows negative there.
Only a register between two steps is kept as written. Parallel forms in the
text, such as increments of both alignments ahead of the select or a prefix
tree for the carries, were rebuilt into one ripple chain behind the select and
gained nothing.

``make synth-cells`` synthesizes each cell alone with the port budgets of a
unit, where an output keeps 1,000 ps for its reader. The adder is built
without its round stage.

.. list-table::
   :header-rows: 1
   :widths: 25 25 50

   * - Cell
     - Path report slack (ps)
     - Worst path
   * - ``shr_fp32_add``
     - +111.3
     - last stage to ``out_sum``
   * - ``shr_fp32_mul``
     - +148.7
     - rounding stage to ``out_product``
   * - ``shr_lane_mul``
     - +561.9
     - low part of the multiply
   * - ``shr_fifo``
     - +501.1
     - read pointer to ``pop_data``

Helper functions
----------------

``shr_fp_pkg`` holds combinational functions for the units.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Function
     - Result
   * - ``fp32_is_nan``, ``fp32_is_inf``, ``fp32_is_zero``, ``fp32_flush``
     - Classification; a subnormal counts as zero. ``fp32_flush`` turns a
       subnormal into zero of its sign and a NaN into the canonical NaN
   * - ``fp32_max``
     - NaN if either input is NaN, else the larger, with max(+0, −0) = +0
   * - ``fp32_ranks_above(a, b)``
     - 1 when a outranks b in the selector's order: NaN below every number,
       two NaNs equal, +0 equal to −0; 0 on a tie
   * - ``bf16_to_fp32``, ``fp32_to_bf16``
     - Widening with subnormal flush; narrowing rounded to nearest even with
       overflow to infinity
   * - ``fp32_rescale(x, d)``
     - x × 2^-d by exponent subtraction, zero of its sign on underflow; zero,
       infinity and NaN unchanged
   * - ``fp32_ceil_clamp``
     - Ceiling as a 10-bit signed integer clamped to [−512, 511]. Infinity
       clamps; NaN gives −512, so callers must drop NaN first
   * - ``int_to_fp32``
     - Exact FP32 value of an integer from −512 to 511
   * - ``bf16_min``, ``bf16_max``
     - Append merge: subnormals flushed, canonical NaN if either input is
       NaN, −0 below +0

Storage and control cells
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Cell
     - Latency
     - Function
   * - ``shr_ram_1p``
     - 1
     - One-port RAM. ``rdata`` loads one cycle after a read (``ce`` high,
       ``we`` low) and holds otherwise. Up to 4,096 bits it is built from
       flops. Larger arrays map to one ``fakeram7_128x64`` when they fit in
       128 × 64, else to ``fakeram7_256x256`` macros side by side for up to
       256 words. Any other size stops elaboration with an error
   * - ``shr_delay_line``
     - ``STAGES``
     - Valid bit and a ``WIDTH``-bit record delayed by ``STAGES`` flops, so
       that a tag travels beside an arithmetic cell. Each data stage loads
       only when the stage before it holds a valid record. ``busy`` is high
       while any stage holds one. The multiply array, the output unit's
       accumulators and its reciprocal take their tag pipelines from it
   * - ``shr_fifo``
     - 1
     - Flop FIFO of ``DEPTH`` ≥ 2 entries with ``count``. ``push_ready`` and
       ``pop_valid`` come from flops, so a push into a full FIFO waits a
       cycle even when a pop frees an entry. ``push_ready`` is low in reset
       and rises on the first edge after it. The softmax unit's page and sum
       queues are built from it
   * - ``shr_clock_gate``
     - 0
     - Latch on the low phase of ``clk`` holding ``enable`` or
       ``test_enable``, ANDed with ``clk``
   * - ``shr_reset_sync``
     - 2
     - Two flops, asserted asynchronously and released on the clock
   * - ``shr_halt_control``
     - 1
     - ``CTRL.ENABLE``, the fatal halt states (run, drain, stopped) and
       ``FATAL_INFO`` of a front end. The first descriptor or record error in
       the run state starts the drain, a record error naming the slot. The
       halt is done when the front end's ``drained`` input is high in the
       drain state, and an ``ENABLE`` write leaves the stopped state. Both
       front ends use it, each with its own drain condition
   * - ``shr_job_pointers``
     - 1
     - Take, dispatch, record and answer pointers of a job table with
       ``JOBS`` tags, and the counts of tags held, jobs not dispatched, jobs
       without a record and records not answered. With ``FREE_AT_ISSUE`` a
       tag is free when its record is issued (the quantizer), otherwise when
       its record is answered (the engine)

The macro models in ``rtl/macros`` are for simulation only. Their memory
starts unknown, a read loads ``rd_out`` one cycle later, and a write leaves
``rd_out`` unchanged.

Verification
------------

``make test-common`` generates vectors with a Python model written from the
specification's rules, which works on exact integers and uses no host
floating point. It covers zeros of both signs, subnormal inputs, infinities,
NaNs, overflow, ties to even, cancellation and products that round across the
flush boundary. The testbench streams the vectors through the three
arithmetic cells with idle cycles between them, checks each result and its
latency, calls every helper function, and runs random traffic on the FIFO
(with a reset in mid-traffic) and on three RAM mappings (flops, one small
macro, two large macros side by side) against simple models. It also checks
that the gated clock follows the enable held at the rising edge, including an
enable that changes while the clock is high, and that the synchronized reset
asserts at once and releases on the second edge. The FIFO carries bound
assertions on its flags, count and held data. The target runs twice, the
second time with the FIFO started from random flop values.
