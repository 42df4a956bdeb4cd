Quantizer reference model
=========================

The quantizer's reference model is a set of SystemVerilog classes written
from the interface specification alone. It predicts, for one descriptor, the
completion record and every line the job writes, bit for bit. The top-level
testbench and the quantizer unit's own testbench take their expected values
from it, and a NumPy program checks the model itself on fixed cases. The model
uses no type or constant of the design's package, so a fault there cannot
cancel out.

Classes
-------

The package ``shr_kvq_model_pkg`` (``dv/kvq/model``) holds four classes. A
separate package, ``shr_kvq_stim_pkg``, holds the seeded generator, a sparse
line memory and the BF16 value profiles that the testbenches share.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Class
     - Contents
   * - ``shr_kvq_mem_view``
     - Abstract view of memory: the content of a 64-byte line, the response
       to a read beat of a line, and the response to a write burst by its
       first address. Each testbench implements it over its own memory model
       and error ranges
   * - ``shr_kvq_desc``
     - Descriptor fields, with packing to and from the 64-byte line. Bits the
       layout leaves unused can be filled to show that they are ignored
   * - ``shr_kvq_expect``
     - Outcome of one job: status, ``PAGES``, ``NONFINITE``, the failing page
       of each kind, the record line for a ring index, the lines that must be
       written in write order, the lines that may be written, and the ranges
       whose contents are undefined
   * - ``shr_kvq_ref_model``
     - ``run(desc, desc_index)`` and the static arithmetic: the masked largest
       magnitude and scale exponent of a half, the scale's FP32 bits, the BF16
       to FP8 conversion, the code order of the key summary, and the code and
       trailer beats

Conversion works on integers only. A finite normal BF16 value is taken as its
8-bit significand with the exponent reduced by the scale. The number of bits
dropped for the format (four for E4M3, five for E5M2, more below the smallest
normal) is rounded off to nearest even, and a carry out of the significand
moves into the exponent field by itself.

Jobs
----

``run`` first applies the validation rules in order. A job that passes is
walked page by page. For each page the model reads the two block-table beats,
forms both frame addresses at full width and applies the read rules in the
specification's order (source table, destination table, source fault,
destination fault, K, V), with DECERR winning over SLVERR within one read or
half. The first failing page ends the walk. The write rule then looks for the
first burst that answers an error in write order (four K bursts, four V
bursts, the trailer) over the pages before the read failure, plus the K
bursts of the failing page when its rule is V. The lower of the two failing
pages decides the status and ``PAGES``, and the read failure wins a tie.
``NONFINITE`` is taken over the counted pages only.

The lines of the counted pages are listed in write order. The frames of
the pages from ``PAGES`` on are undefined: whole frames for pages that read
clean, and only the K region of a page whose V read failed. The K codes of
that page are also given as lines that may be written, with their data. A
line inside an undefined range is left out of the required lines, also when
an earlier page on the same frame wrote it. Two pages on one frame appear in
page order, so the later line is the final content.

The model does not predict read traffic, error-capture registers, the
interrupt or timing. The top-level testbench checks those against the
specification's rules itself.

Ring-level outcomes
-------------------

The scoreboard of the top-level testbench builds the outcomes that span jobs
from the model's outcome of each job, with these rules:

* Every posted descriptor is taken into the job table exactly once, in ring
  order. A descriptor discarded at a halt takes no tag and is taken again
  after the restart, so a job's tag is its place in ring order since reset,
  modulo 8. ``ERR_INFO.JOB`` of a page, table or write error is the tag of
  the failing job.
* Records are written in ring order, one per descriptor, with the model's
  record line. A second record for a descriptor lands on the next job's
  slot and fails its comparison.
* ``PERF_PAGES`` is the sum of the model's ``PAGES`` over the records whose
  AW has been presented, so it is exact after read and write errors and
  after a failed completion write.
* After a descriptor read error, the jobs of the descriptors ahead of the
  failed one complete before the halt and the others have no record until
  the restart.

NumPy check
-----------

``make check-kvq-model`` runs ``dv/kvq/tb_shr_kvq_model_check.sv`` in the
simulator over ``tests/cases/kvq_model_cases.txt`` and writes every input and
result to ``build/kvq-model/model_cases.txt``. ``py/check_kvq_model.py``
recomputes the results with NumPy and ml-dtypes and compares them bit for bit.
``make check-kvq-model-verilator`` builds the same dump with Verilator and
requires it to be identical byte for byte (it is not part of ``make test``).

The cases are of three kinds:

* Halves: 36 halves of 16 tokens by 128 channels, drawn from twelve value
  profiles in both formats, nine of them with masked tokens that hold the
  largest BF16 value, infinities and NaNs.
* Conversions: every BF16 value at five scales of each format, including the
  clamped scale of −126 and the largest scales (120 and 113).
* Jobs: 55 descriptors with their memory, covering each validation rule,
  tables that end exactly at 2^40, read errors on both tables, K and V with
  both responses, address faults and the frames just inside the limit,
  write errors on K, V and trailer bursts, every ordering of a read and a
  write failure, two pages on one frame and non-finite values in counted and
  uncounted pages. Each job line also carries the status, page count and
  non-finite flag worked out by hand from the specification, and both the
  model and the NumPy version must agree with it.

The NumPy version is written differently from the model:

* The scale is the smallest integer s for which the half's largest finite
  normal magnitude, as a float, does not exceed 2^s times the format's largest
  finite value, found by a search with ``ldexp`` and then clamped at −126.
* Codes come from an ml-dtypes cast of the exact float64 value x × 2^−s to
  ``float8_e4m3fn`` or ``float8_e5m2``. Before the cast, BF16 subnormals are
  flushed, because ml-dtypes keeps them. After it, a zero takes the input's
  sign, an E4M3 infinity becomes ±448 (ml-dtypes gives NaN), and a NaN takes
  the specification's code with the input's sign.
* Minimum and maximum codes are chosen by the values ml-dtypes gives the
  codes, with −0 ordered below +0 and NaN codes left out.
* Job outcomes, record lines, every written line and the undefined ranges
  are recomputed from the memory contents and responses that the testbench
  dumps, not from the model's walk.

The check also fails when the cases lack any of the content they must hold,
for each format: infinities and NaNs of both signs, subnormal and zero inputs
of both signs, FP8 subnormal results, normal inputs that round to zero, ties
at every rounding position (4 to 8 dropped bits for E4M3, 5 to 8 for E5M2),
the largest BF16 input and the largest FP8 result, a half of subnormals only
(scale 0), a half with infinities, NaNs or subnormals among normal values, a
masked half and a clamped scale.

Not compared: read order and traffic, the error-capture registers and the
interrupt, which the model does not predict, and reserved descriptor bits
beyond the one case that fills them.

Result of the last run of ``make check-kvq-model``: 36 halves, 339,984 single
conversions and 55 jobs with 16,981 written lines compared, no mismatch. The
simulator run takes about a second and the NumPy check about seven.

To show that the check can fail, one-line faults were planted in copies of
the model under ``build/``. These are deliberate test bugs, run once by hand
and not part of the design or of CI.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Planted fault (deliberate test bug)
     - Result
   * - Ties rounded away from zero
     - 7,419 mismatches
   * - Scale rounded up at a fraction of exactly 0x60
     - 16,669 mismatches
   * - Scale clamped at −127
     - 3,284 mismatches
   * - E4M3 infinity to NaN
     - 1,131 mismatches
   * - Subnormal inputs not flushed
     - 786 mismatches
   * - Masked tokens converted
     - 8,879 mismatches, and the hand expectations fail
   * - −0 and +0 ordered alike in the summary
     - 46 mismatches
   * - Format byte of the trailer holds the token count
     - 40 mismatches
   * - SLVERR after DECERR in a half reported as SLVERR
     - 4 mismatches, and the hand expectations fail
   * - Destination table checked before the source table
     - 4 mismatches, and the hand expectations fail
   * - Write failure wins a tie with a read failure
     - 2 mismatches, and the hand expectations fail
   * - ``NONFINITE`` over every page read
     - 2 mismatches, and the hand expectations fail
   * - Source fault one byte early
     - 3 mismatches, and the hand expectations fail

Replacing ``≥`` by ``>`` in either address-fault test changes nothing,
because frame addresses are 512-byte aligned and no last byte can fall
exactly on 2^40.

Quantizer unit testbench
------------------------

``dv/kvq/unit/quant`` drives ``shr_kvq_quant`` alone, connected as in the top.
The testbench plays the page buffer and the writer:

* Complete halves and end markers are offered in ring order on slots 0 to 7,
  each slot again only after its free pulse, back to back or after random
  gaps. Drain reads return the word the slot held two edges after the
  request, with no stall.
* Header and beat ready follow five phases of random backpressure: none,
  light, heavy, beats only (headers taken at once), and light.

Every header and every beat is compared with the stream that the model's
static functions give: K and V headers with their 32 code beats, a trailer
header with the page's non-finite flag and five beats after each clean V
half, and one end header per job with the job's first failing status and page,
or the page count and status 0. A failed half ends the job's output, and the
halves after it are drained without output. The testbench also checks the
valid and ready rule on both outputs, that no drain read names a slot the
unit does not hold, that frees never outrun the halves taken, and that
``quant_fe_idle`` is high only with every slot freed and every expected header
and beat sent. A mismatch prints the job, page, half, token, channel, input
value, largest magnitude and profile with both codes.

Each run draws 160 jobs: clean jobs of one to four pages, a failing half with
up to four halves issued after it, an end marker with a table or fault status,
a validation failure, and a failing half followed by a failing end marker.
Every half takes one of the twelve value profiles. The run fails if any
profile, either format, a masked last page, a failed half or a job kind is
missing from what it wrote.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Target
     - Run
   * - ``test-kvq-quant``
     - Seed 1
   * - ``test-kvq-quant-random-start``
     - Seed 5, every flop of the unit starting from a random value
   * - ``test-kvq-quant-reset``
     - Seed 3, a reset after 4,000 beats with halves held and beats waiting,
       every output valid, ready and free checked low while it is held, then
       80 new jobs from an empty ring, the first half offered on the unit's
       first edge out of reset
   * - ``test-kvq-quant-verilator``
     - Seed 1 on a Verilator build (about two minutes to build); not part of
       ``make test``

The testbench takes the end marker's page field as the page count n when the
job read clean, which the specification leaves to the design. Every run
releases reset between edges with the first half already offered.
