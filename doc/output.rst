Output unit
===========

The output unit (``shr_output``) accumulates the PV products of every job in
4 × 128 FP32 accumulators, forms each head's reciprocal of the running sum
with one Newton step, and writes the BF16 output in one burst of four beats
per head. The arithmetic follows the Shrike-ATTN interface specification
(section Output) to the bit.

Accumulators
------------

A V beat carries one group of 32 channels for all four heads, so the unit has
128 adders (``shr_fp32_add``), one per head and lane. Each adder reads the
accumulator of the beat's group, rescaled by the head's shift on the first
token of a page, and adds the product. The adders are built with
``ROUND_STAGE``, so they take four cycles, and the group travels beside them
in a ``shr_delay_line`` of ``FP32_ADD_ROUND_LATENCY`` stages. A sum is written
to its accumulator on the edge that ends the cycle in which the adder gives
it.

The next beat of the same group comes four beats later at the earliest, which
is the cycle in which the previous sum of that group leaves its adder. That
read takes the sum straight from the adder instead of the accumulator. The
checker asserts that no beat reads a group that is in any earlier adder
stage. A group that has not been written in the current job reads as +0, so no
clear of the array is needed between jobs.

Reciprocal
----------

``shr_output_recip`` shares one FP32 multiplier and one adder among the heads:

* The first products l × r0 are issued one head a cycle.
* Each product is negated and added to 2.0.
* The sum 2 − l × r0 is held in a flop for one cycle and then multiplied by
  r0. The adder's last stage and the multiplier's operand select do not fit in
  one cycle together.
* Zero, infinite and NaN sums bypass the Newton step.

The first Newton operand arrives a multiply, an add and the holding flop after
the first issue, by when the last of at most four first products has gone in,
so the two kinds of issue never meet. The head and the Newton flag of each
multiply, and the head of each add, travel in delay lines whose depths are
``FP32_MUL_LATENCY`` and ``FP32_ADD_LATENCY`` from ``shr_fp_pkg``.

Write-back
----------

``shr_output_writer`` multiplies each accumulator by its head's reciprocal,
rounds once to BF16 and writes one burst of four 512-bit beats per active
head. Products of the next job wait in the multiply array until the
accumulators have been read out.

Timing
------

``make synth-unit-output`` synthesizes the unit alone with the port budgets of
a unit between other units' flops. Its path report's worst slack is −14.4 ps
(total negative slack −85.7 ps), from an adder's round stage through the read that takes the
sum straight from the adder and the rescale into the next add. It was
−103.1 ps before these changes, from the adder's last stage into the accumulator,
and the reciprocal's adder to multiplier operand path was the worst of this
unit in the whole design's report. With the Newton operand registered,
OpenSTA's ``report_checks`` on a netlist of this unit gave the multiplier's
operand flops at least +1,446 ps. The round stage costs 6,416 registers
(47,793 against 41,377) and the area grows from 35,087 to 37,881 um². The
remaining negative path is a known issue.

Verification
------------

``make test-output`` drives the unit from a generated scenario and compares
every output beat and completion report with a Python model of the
specification's arithmetic. It runs twice, from the unknown state and again
with every flop of the unit started from a random value.
