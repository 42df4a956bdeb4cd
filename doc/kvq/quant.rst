Quantizer
=========

The quantizer (``shr_kvq_quant``) takes complete halves from the page buffer in
ring order, drains each one a word a cycle, converts 32 BF16 lanes a cycle to
FP8 and hands the writer a stream of headers and 64-byte beats. It also keeps
the key summary of the page in flight and builds the five trailer beats.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Module
     - Holds
   * - ``shr_kvq_quant``
     - Half intake, job state, drain sequencer, credits, read-latency delay,
       lane operands, packing, trailer and the two write queues
   * - ``shr_kvq_quant_scale``
     - Scale exponent and lane offset of a half from its maximum
   * - ``shr_kvq_quant_lane``
     - One BF16 to FP8 conversion lane, two stages
   * - ``shr_kvq_quant_summary``
     - Minimum and maximum key codes of the 128 channels, trailer read port
   * - ``shr_kvq_quant_beats``
     - Beat queue whose tail can leave slots for the trailer

Halves and the drain
--------------------

A half taken from the buffer waits in one register (``next``) while the half
before it drains, so the ring head moves and the next half's first read
follows the last read of the previous one with no gap. The scale exponent is
formed as the half enters that register.

The sequencer issues one item a cycle. A half that is written gives 64 drain
reads, words 0 to 63, where word ``4t + g`` holds channels ``32g`` to
``32g + 31`` of token t. A half that is not written and an end marker each
give one item with no read. Items pass through a delay line of
``BUFFER_READ_LATENCY`` stages and meet their data, so the free pulse of every
slot (after word 63, or at once for a half with no reads) leaves in ring
order.

End markers come on the same interface as halves, with kind ``HALF_END``, in
their place in ring order. A marker holds no slot, so its item gives no free
pulse and its slot field is not used. It leaves as the job's end header
(``WHDR_END``).

Reads are issued against credits, never against the state of later stages.
A beat credit is taken with every odd word and six with word 63 of V (its own
beat and the trailer), and a header credit with word 0 and with word 63 of V
and with each end marker. Credits return when the writer takes the beat or
header. Every stage behind the reads therefore moves every cycle, and the
drain stalls only on room in the writer. A credit comes back about eight
cycles after its read, so about four beats are in flight at half a beat a
cycle, and the trailer takes six more at once. The beat queue holds 12 beats,
which covers both with two to spare for a writer that pauses, so the trailer
costs no drain cycle and a page can drain in 128 cycles.

The beat queue takes a pair beat and a trailer beat in the same cycle and
gives one a cycle, so its 12 entries are registers rather than a RAM. Its
head is copied into an output register, so the writer port leaves a flop and
not the entry mux.

Pipeline
--------

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - s0
     - Drain read and its item registered (``quant_buffer_read_*``)
   * - s1
     - Lane operands loaded from the returned word (``operand_load_s1``);
       valid flag ``word_valid_s1``
   * - s2
     - Per lane: class (zero or subnormal, infinity, NaN), target FP8
       exponent, right shift
   * - s3
     - Per lane: the FP8 code. Packing, summary update, header push and the
       trailer work from this stage

Operands and the s2 and s3 lane registers are enabled only by a valid word,
so the lanes load on exactly the cycles that carry a drained word.

Conversion
----------

For a half with maximum M the scale module computes s as the specification
gives it and passes the lanes a constant offset ``k = bias - 127 - s`` (bias
7 or 15). A lane with exponent field E then has the biased FP8 exponent
``E + k``, one 10-bit add. When that is 1 or more the value is normal and the
significand ``1.f`` is shifted right by 4 (E4M3) or 5 (E5M2). Otherwise it is
shifted by ``1 - (E + k)`` more, capped at 9, which leaves the value below half
the smallest subnormal. Round to nearest even uses the guard bit and the OR of
the bits below it. The exponent field is ORed above the kept fraction and the
round bit is added, so a carry out of the fraction moves the exponent up and a
subnormal that rounds up becomes the smallest normal. No valid value can
exceed the largest finite code by the choice of s. Masked tokens, zeros and
subnormals, NaNs and infinities are chosen by a mux after the rounder.

Each stage has about 15 levels: the add, compare and shift count in s2, the
barrel shift, sticky OR and 7-bit increment in s3.

Key summary and trailer
-----------------------

Codes are compared through an 8-bit order (``{1, magnitude}`` for a positive
code, ``{0, ~magnitude}`` for a negative one), in which -0 sits just below +0
and E5M2 infinities fall at the ends. Token 0 of a key half loads the 32
channels of its group and later tokens compare against them. A NaN code or a
masked token leaves the channel unchanged. Order 0xFF would be +NaN, so a
minimum still at 0xFF after the half means that no number was seen, and both
trailer codes become the format's NaN.

When word 63 of V reaches s3 the beat queue places V's last beat and skips
five slots. The trailer fills them in the next five cycles: beats 0 to 3 from
summary groups 0 to 3, then beat 4 with the two scales, the token count and
the format. The next key half's word j reaches s3 at the earliest in the same
cycle as trailer beat j is read, and its update lands only at the end of that
cycle, so the summary needs no second copy. The queue hands the writer a beat
only once its slot is filled. The trailer header, with the page's non-finite
flag, is pushed in the cycle of V's last word.

Failed halves and ends
----------------------

The first half of a job with its error flag set, or an end marker with a
nonzero status, fixes the job's read status and failing page. That half and
every later half of the job are freed with no reads and no header. K of a
page is written before V is known, so a V error leaves K of that page
written and no trailer. The end header carries the read status and the
failing page, or the page count seen when the job read clean.
