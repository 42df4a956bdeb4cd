Top-p reference model
=====================

The sampler's reference model is a set of SystemVerilog classes written from
the Shrike-TOPP interface specification alone (Sampling, Passes, Errors,
Validation and Completion record). For one descriptor and one row it predicts
the completion record bit for bit. The top-level testbench takes its expected
records from it, and a NumPy program checks the model on fixed cases. The
model uses no type or constant of the design's package, and it builds its
weight table itself, so a fault in the design's generated table cannot cancel
out.

Classes
-------

The package ``shr_topp_model_pkg`` (``dv/topp/model``, listed by
``model.f``) holds the descriptor and record structs with their beat encoders
and decoders, and two classes. It includes the engine's FP32 operators
(``shr_ref_fp``), since the specification takes d and x from the engine's
adder and multiplier rules (Shrike-ATTN interface specification, Arithmetic).

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Class
     - Contents
   * - ``shr_topp_row``
     - The V logits in memory before the job, and per-sweep changes: sweep s
       (1 to 4) can read another value for any logit, and any beat of a sweep
       can answer SLVERR or DECERR. The lanes of the last beat past V are not
       held, so the testbench keeps them in its own memory
   * - ``shr_topp_model``
     - ``predict(desc, desc_index, row)`` returns the record. After each call
       it holds m, the argmax, Z, T, b1, k*, S, the nucleus count, r, the
       token, the skip flag, the status and pass, and the pass-2 key of every
       token. A value the job did not reach is zero (b1 and k* are −1).
       ``describe()`` gives them on one line for messages

``predict`` applies the validation rules in order, then runs the passes as
the specification gives them, one loop over the row per sweep. Pass p reads
sweep p, except that after a skip pass 4 reads sweep 3. Each beat is judged in
stream order, its response before its data, and in pass 4 every lane of a beat
is judged before the token is looked for in it. Passes 3 and 4 reuse the
pass-2 key of a token whose logit is unchanged, so a row of 262,144 costs one
FP32 subtract and multiply per token.

The weight table R[f] = round(2^(31 − f/512)) is built when the class is
first used, with integer arithmetic only. Each entry is round(2^30 × 2^(g/512))
with g = 512 − f, a product of the roots 2^(1/2^j) taken as floors of integer
square roots with 120 fraction bits. The product is a lower bound within 4,096
units of 2^−120, and the model stops with a fatal error if the two ends of
that interval would round to different entries. The NumPy check compares all
512 entries with an exact table.

NumPy check
-----------

``make check-topp-model`` runs ``dv/topp/tb_shr_topp_model_check.sv`` in the
simulator over ``tests/cases/topp_model_cases.txt`` and writes the weight
table and, for every case, the descriptor beat, the row, the per-sweep
changes, every intermediate value, the pass-2 keys and the record beat to
``build/topp-model/model_cases.txt``. ``dv/topp/py/check_topp_model.py``
recomputes each case from those inputs and compares bit for bit:

* status, pass, skip flag, m, argmax, Z, T, b1, k*, S, nucleus count, r and
  token, with the values of steps the job did not reach also compared;
* the key of every token of every row that finished pass 2;
* the whole record beat, encoded from the specification's field list;
* the status, pass, skip flag and token that the case file gives, where it
  gives them.

``make check-topp-model-verilator`` builds the same harness with Verilator
and requires its dump to equal the simulator's byte for byte. It is not part
of ``make test``.

The NumPy version is written differently from the model:

* Descriptor fields and validation are decoded from the dumped beat.
* The FP32 subtract and multiply work on int64 arrays: 32 guard bits and a
  sticky bit for the subtract, the 48-bit product for the multiply, then
  nearest even and the range rules on an unbounded exponent. Before the cases
  they are compared with NumPy's own float32 arithmetic on about 1.7 million
  random operations whose inputs and results lie clear of the flush and
  overflow limits.
* The key is the floor of the exact float64 value of −x × 512.
* R is the exact table from Python integers: the t with (2t − 1)^512 ≤
  2^(16384 − f) < (2t + 1)^512.
* b1 comes from k* as the definition gives it, found by a cumulative sum over
  all 16,384 keys, not from a coarse scan. On a skip the check also requires
  the nucleus of the last key of b1 to equal the one of that k*.
* The sampled token is found with a cumulative sum over the whole sweep, and
  the failing beat, if any, among the beats up to the token's.

The weights of all 16,384 keys are compared with float64 2^(31 − k/512). They
must lie within half a unit of 2^−31 for k < 512, and within one unit plus
the table's half unit shifted down by n for the others. On the random rows the
check prints how far S / Z lies above p, and fails if it lies below.

The check also fails when the cases lack any of the content they must hold:
every status code, ``CHANGED`` in passes 2, 3 and 4, both read errors in each
pass, V of 1, 15, 16, 17, 1,000, 32,768 and 262,144, a skip, a failure after a
skip, a greedy job, p of 1 and 65,536, u of 0 and 2^32 − 1, c of the smallest
normal and of the largest finite value, a nucleus of the whole row, a keyed
token of weight 0, x = −inf and x flushed to zero for finite logits, −inf
among finite logits, k* past the first coarse bin, ties at the maximum, m =
−0 at a tie, a subnormal maximum and reserved descriptor bits set.

Cases
-----

The 137 cases are:

* Random rows of V = 1, 15, 16, 17, 333, 1,000, 2,000, 4,096, 32,768 and
  262,144, from near-Gaussian, uniform, wide (any finite exponent) and tiny
  (exponent fields 0 to 6) profiles. The row of 262,144 ends exactly at 2^40.
* c of 2^−126, its next value, 1.0, log2(e), 100, 0.01, 2^126 and the largest
  finite value, p of 1, 32,768, about 0.9 and 65,536, u of 0 and 2^32 − 1.
* Five rows built so that d or x rounds at or near a tie in a way that moves a
  key: l − m exactly halfway (nearest even gives a key one lower than ties
  away from zero would), l − m just below halfway (truncation would give a
  key one lower), and d × c exactly halfway below a key boundary.
* All-equal rows, ties at the maximum of −0, +0 and subnormals, −inf masks,
  a row with one finite logit, rows of −inf only.
* Skips on rows of 1 to 32,768, with b1 = 0 and with b1 = 3 after ten tokens
  of key 0, and logits at the FP32 limits.
* Read errors in each pass, ordered against each other, against non-finite
  and changed logits in the same and in earlier beats, and on beats before,
  at and after the sampled token's, including after a skip.
* Changed logits through per-sweep overrides: above m, NaN and +inf in
  passes 2 to 4, Z = 0, a fine scan that does not reach T, pass 4 with no
  token, changes past the token's beat, and lower values that still give
  status 0 with a token drawn from the mix. After a skip, a NaN and a lost
  nucleus token in the pass-3 reads (used as pass 4) and a NaN in the
  discarded pass-4 sweep.
* Every validation rule, rules failing together, a row that ends exactly at
  2^40, greedy jobs with out-of-range c, p and u, and reserved bits set.

Results
-------

Last run of ``make check-topp-model``: 137 cases compared with no mismatch,
the FP32 self-test and both table checks passed, and the closing line was
``check-topp-model: 142 passed, 0 failed``. The weights lie within 0.498 units
of 2^−31 of float64 for k < 512 and within 1.0 for all keys. On 38 random rows
S / Z lies 0 to 0.50 above p, with a median of 0.008. The large values come
from rows whose nucleus is one token. The target takes about 3 seconds (0.6
for the simulator run, 2 for the NumPy check).
``make check-topp-model-verilator`` gave an identical dump and takes about 22
seconds, most of it the Verilator build.

To show that the check can fail, one-line faults were planted in copies of
the model and of the FP32 operators under ``build/``. These are deliberate
test bugs, run once by hand and not part of the design or of CI. Every one
failed the check.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Planted fault (deliberate test bug)
     - Checks failed
   * - Argmax takes the last of equal maxima
     - 46, and the hand expectations fail
   * - m not flushed
     - 4
   * - −0 ordered below +0
     - 5, and the hand expectations fail
   * - Key one bit too fine
     - 49
   * - −x = 32 keyed
     - 11
   * - Weight table truncated instead of rounded
     - 25
   * - Target rounded down
     - 38
   * - Fine scan stops above the target
     - 8, and the hand expectations fail
   * - Token taken at a running sum equal to r
     - 4, and the hand expectations fail
   * - Skip when b1 holds two tokens
     - 2, and the hand expectations fail
   * - Lanes of the token's beat after the token not judged
     - 2, and the hand expectations fail
   * - c checked for greedy jobs
     - 6, and the hand expectations fail
   * - Row address checked before alignment
     - 1, and the hand expectations fail
   * - Pass 4 reads sweep 4 after a skip
     - 6, and the hand expectations fail
   * - r from u × S / 2^31
     - 58, and the hand expectations fail
   * - Token, argmax, m and count kept in a failing record
     - 24
   * - FP32 ties rounded toward zero
     - 3
   * - FP32 results truncated
     - 17
   * - FP32 ties rounded away from zero
     - 2
   * - FP32 results below 2^−126 kept as the smallest normal
     - 2

Not compared: read traffic, error capture, the interrupt and timing, which
the model does not predict. A tie in the multiply that nearest even and ties
away from zero round apart never moves a key, because every key boundary has
an even significand, so no case can tell those two rules apart there.
