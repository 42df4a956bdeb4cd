Softmax unit
============

The softmax unit (``shr_softmax``) turns each page of logits from the multiply
array into a page of FP32 probabilities, and keeps per head the integer running
maximum m and the running sum l of the job. The arithmetic is the one given in
the interface specification (Arithmetic, Softmax and exp2), bit for bit. The
unit works on pages in order and never reorders jobs.

Pipeline
--------

A page passes through four steps, each with its own storage, so that up to
four pages are in the unit at once:

.. code-block:: text

   logit_t -> scale (4 x mul) -> logit buffer 0/1 -> issue -> 4 x (add -m, exp2)
                  |                                               |
                  +--> ceiling, page maximum                      v
                                                      staging buffer -> output
                                                                          |
                                           running sums (1 adder) <-------+
                                                   |
                                                sums_t

* **Scale.** Every accepted token starts one three-stage multiplier per active
  head (s = logit × C). Masked tokens, inactive heads and end markers load no
  operands. The multiplier rounds after its last flop, so each product is
  registered once more before it is written into the logit buffer that the
  page fills. The page maximum is updated one cycle after the write.
* **Page maximum.** We take clamp(ceil(s)) of every unmasked s that is not NaN
  and keep the largest per head, starting at −512. Ceiling and clamp are
  monotonic, so this equals clamp(ceil(M)) and the running compare is 10 bits
  wide. The token with ``last_token`` closes the page.
* **Issue.** A closed page waits in a queue until the staging buffer is free.
  One setup cycle forms m_new = max(m_old, page maximum), the shift
  d = m_new − m_old (saturated at 255) and −m_new in FP32. Then one token a
  cycle goes to four lanes, one per head. Each lane is an FP32 adder (s − m_new,
  three stages), a register and exp2 (twelve stages). The register is needed
  because the adder rounds after its last flop and exp2 shifts its input
  before its first. The logit buffer is released with the last token's read.
* **Staging and output.** Results land in the staging buffer. When the page is
  complete and the output register is free, the page moves to the output
  register, which drives ``softmax_mul_prob`` and its valid.
* **Running sums.** A single adder adds the page into l. It first rescales
  each active head's l by the page's shift, then takes slot (token, head) in
  token-major order, one slot a cycle. Each head therefore gets a term every
  four cycles whatever H is, and the three-stage add closes its loop. Masked
  tokens and inactive heads issue nothing but keep their slots.

The output register is freed when the multiply array has taken the page and
the sums have read it.

Buffers
-------

.. list-table::
   :header-rows: 1
   :widths: 24 16 60

   * - Storage
     - Bits
     - Use
   * - Logit buffers
     - 2 × 2,048
     - s per token and head of two pages, with each page's job, page, active
       heads, masked tokens and page maximum
   * - Staging buffer
     - 2,048
     - Probabilities of the page being computed
   * - Output register
     - 2,048
     - The offered ``prob_page_t``, held until taken and summed
   * - Page queue, sum queue
     - 8 entries each
     - Pages and end markers in order between scale and issue, and between
       issue and the running sums

All of these are flops. The two queues are instances of the shared FIFO cell
``shr_fifo``, each as wide as its entry. They need at most six entries, two
pages and one end marker for each of the four jobs in flight.

* An entry can leave a queue in the cycle after it is pushed, because the
  FIFO loads its valid flop together with the entry.
* Issue holds the head of the page queue while the sum queue is full, also
  in a cycle where the running sums pop an entry.
* The page queue is never stalled. It relies on the bound above, and a push
  while it is full would be lost.

Flow control
------------

``softmax_mul_logit_ready`` is low only while both logit buffers hold a closed
page, that is a page whose last token was accepted and whose issue has not
finished. It is low in reset and rises on the first edge after it. End markers
need no buffer but wait with the pages in the queue.

Probabilities of a masked token and of an inactive head are +0, and the shift of
an inactive head is 0. An inactive head's sum stays +0.

End markers
-----------

A ``logit_t`` with ``end_marker`` passes the scale step in order and follows the
job's pages through both queues:

* At the page maximum it drops any partial page of the job (tokens without
  ``last_token``). The next page overwrites the buffer.
* At issue it resets every head's running maximum to −512.
* At the running sums, once the job's last page is added, it loads
  ``softmax_output_sums`` with the job's l per head and resets l to +0. It
  waits there while the previous sums are not taken.

The marker's status matters only for one case. After an error the multiply
array takes no more pages of the job, so when an error marker reaches the
running sums and the output register still offers a page of that job, the
offer is withdrawn. We rely on the array sending no logits of a job after the
first page that it does not take, which holds because K(p + 2) follows V(p) in
the stream.

Timing of a page
----------------

With the last token of a page accepted in cycle t, the page's maximum is known
at t + 5, setup is at t + 7, tokens issue from t + 8 to t + 23, the last
probability lands at t + 39 and the page is offered at t + 41 when the output
register is free. The output register is handed to the next page two cycles
after the array takes it, which V of a job's last page sees as a short wait
after V of the page before. The running sums then take 69 cycles from one page's start
to the next (start, rescale, 64 slots, drain). Issue takes 17 cycles per page,
so the sums set the unit's rate at one page every 69 cycles, against the 128
cycles that K and V of a page take on the stream.

Measured figures
----------------

.. list-table::
   :header-rows: 1
   :widths: 52 18 30

   * - Figure
     - Value
     - Measured by
   * - Last logit of a page to its probabilities, H = 4, one token every four
       cycles
     - 41 cycles (budget 64)
     - ``make test-softmax-unit``
   * - Cycles V of a page waits for its probabilities in stream order, H = 4
     - 0 on inner pages, 6 on a job's last page
     - ``make test-softmax-unit``
   * - Largest relative error of exp2 against 2^x over the sweep
     - 3.2e-7 (2^-21.6)
     - ``make test-softmax-exp2``

Verification
------------

``make test-softmax`` runs four checks:

* ``test-softmax-table`` regenerates the exp2 and reciprocal-seed tables into
  the build folder and compares them with the committed package.
* ``test-softmax-exp2`` drives about 481,000 inputs through ``shr_softmax_exp2``
  with random gaps and compares every result with a Python implementation of
  the exp2 algorithm. The inputs cover every 2^-10 step from −130 to 130,
  every table index and remainder step in [−1, 1), random bit patterns and the
  range edges. It also measures the relative error against the simulator's
  float64 2^x wherever both are normal, and fails at 2^-20 or more.
* ``test-softmax-unit`` drives 65 jobs (H from 1 to 4, up to six pages, masked
  tokens on the last page with NaN, infinities and garbage in masked rows and
  inactive heads, −Inf and large logits, and aborted jobs with a partial page
  and an error marker) and compares every offered page and every sum with the
  Python reference, with random backpressure on the probability and sums
  channels. Three jobs paced at one token every four cycles, with every page
  taken at once, measure the latency above. Two more run in stream order, where
  page p is taken 64 cycles after the later of its offer and the end of
  K(p + 1), and the test fails if V of an inner page waits. Before the checked
  traffic, unchecked traffic is cut by an asynchronous reset with pages in
  flight, and the first checked token is offered in the first cycle after
  reset. The test fails if the traffic never filled both logit buffers or
  never withdrew a page.
* ``test-softmax-random-start`` repeats the unit test with every flop of the
  unit starting from a random value.

The bound checker ``shr_softmax_checker`` asserts the handshakes (held offers,
ready low only with both buffers closed), queue bounds, the alignment of the
multiplier, exp2 and sum pipelines with their side pipes, and that no head's sum
gets a new term before its previous add has returned. The FIFO checker
``shr_fifo_checker`` binds to both queues in the unit test and at the top level,
and asserts their flags, count and held head.
