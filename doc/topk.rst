Top-k selector
==============

The selector keeps the k best pages of a job's pass-1 scores in a pipelined
min-heap and, beside it, a page bitmap that always holds the heap's pages.
Once the last score is in, we scan the bitmap in page order and hand the pages
to the walker. Heap and bitmap work on one job at a time.

Ranking
-------

A score is turned into a 32-bit rank as it arrives, and the heap compares
ranks as unsigned numbers with the page index below them:

* NaN gets rank 0, below −Inf.
* −0 and subnormals get the rank of +0, as the arithmetic rules take a
  subnormal input as zero.
* Other values get the usual ordered key (sign bit set for positive values,
  all bits inverted for negative ones).

Among equal ranks the lower page ranks above, so two pages never tie. The
root is the weakest entry. A new page replaces it only when it ranks above it,
and since pages arrive in ascending order a later page never displaces an
equal score.

Heap levels
-----------

The heap size is the selector's parameter ``HEAP_SIZE``, a power of two from 8
to 256, and k must not exceed it. The top instantiates the selector with 256.
A heap of ``HEAP_SIZE`` = 2\ :sup:`n` entries is a binary heap of positions 1
to 2\ :sup:`n` in n + 1 levels. Levels 0 to n − 2 are in flops, level n − 1
is in a one-port RAM and level n, the leaf, holds position 2\ :sup:`n` only,
because k never exceeds the heap size. ``shr_topk_heap`` chains levels 0 to
n − 3 and ``shr_topk_tail`` holds the last three. Each level has its own
storage and its own pipeline stage, which writes that level and reads the two
children one level down. The rest of this section gives the figures of the
256-entry heap (n = 8).

.. list-table::
   :header-rows: 1
   :widths: 12 20 16 52

   * - Level
     - Positions
     - Bits
     - Storage
   * - 0 to 5
     - 1 to 63
     - 2,835
     - Flops, one array per level, read combinationally by the stage above
   * - 6
     - 64 to 127
     - 2,880
     - Flops
   * - 7
     - 128 to 255
     - 5,760
     - ``shr_ram_1p`` of 128 × 45 bits (one fakeram7_128x64)
   * - 8
     - 256
     - 45
     - Flops; only position 256 is ever used because k ≤ 256

An entry is the 32-bit rank and the 13-bit page.

Operations
----------

While the heap holds fewer than k entries a score is inserted at position
count + 1. Once it is full a score either replaces the root or is dropped. Both
operations walk from the root down, one level per stage:

* An insert compares its item with the node on the path to the target
  position, leaves the weaker of the two there and carries the other on. At the
  target it writes the item into the empty position.
* A replace compares the item with the weaker child. If that child ranks below
  the item, the child moves up and the item walks on into its place, else the
  item is written and the operation ends.

The cycle figures below are those of the 256-entry heap. A smaller heap has
fewer levels in front of the tail, so its operations end earlier, and the
spacing of four holds for every size because the tail is the same.

Levels 0 to 5 take one cycle each. Level 6 takes three, because its children
sit in the level-7 RAM and need two reads, one per sibling. Level 7 writes its
RAM and, at node 128, the leaf in the same cycle. An operation accepted in
cycle A steps through level L in cycle A + 1 + L for L ≤ 5, level 6 in A + 9
and level 7 and the leaf in A + 10.

Levels 0 to 5 write their entry one cycle after their step. The step
registers the position, the item, the weaker child and whether the child moves
up, and the write cycle picks the entry from them. The registers load on the
operation's valid alone, so the two compares of a step reach neither the
enables of the level's flops nor a wide select in front of them. Only the
write's own valid bit waits on them. The operation register of each stage also
loads on its valid alone, so the compares reach only its data inputs and the
stage's own valid. Level 6 writes
in its step, because at a spacing of four level 5 reads it in the next
cycle. Its second child comes straight from the RAM in the step, so the first
child is compared with the item when it is read, one cycle earlier, and the
step compares the second child with the first and with the item side by side. Every compare of two entries splits the 45-bit key in three parts that
are compared at once, since synthesis built the whole compare as one long
carry chain.

Operations enter at most every four cycles. The level-7 RAM has one port and
needs three accesses per operation (reads in A + 7 and A + 8, the write in
A + 10). At a spacing of four, every stage reads its own level and the level
below after the previous operation has written them, so there is no
forwarding. The root, which the selector compares with each new score, is
written in A + 2. Scores come at most one per 8 cycles, so
``topk_mul_score_ready`` drops only in the three cycles after an operation
enters, and only a faster source sees it.

Page bitmap
-----------

The bitmap is 128 words of 64 bits in ``shr_ram_1p`` (one fakeram7_128x64),
word ``page[12:6]``, bit ``page[5:0]``. It is updated in pass 1, in step with
the heap, so no drain is needed after the last score:

* Every operation that enters the heap leaves a record: set the new page and,
  for a replace, clear the evicted root page.
* A record takes one read and one write per page, at most four cycles, which
  the operation spacing covers. A set into a word that is not live needs no
  read and takes one cycle.
* The page being updated (the set page, then the evicted page while clearing)
  is held in a register of its own, so the live-flag select and the RAM
  address start at a flop.
* A live flag per word (128 flops) marks the words written in this job. All
  flags clear in one cycle when a job opens, and a word whose flag is clear
  counts as zero whatever the RAM holds. The flags stand in for a clearing
  pass, so the RAM is never cleared and no cycles are spent on it.
* A write that leaves a word zero clears its flag.

Scan
----

After the last score the selector waits for the last record, which ends a few
cycles after the last operation. The scan then takes the lowest live word,
clears its flag and reads it, and sends its set bits in ascending order, one
page a cycle, as ``scan_t`` items through the output flop. The next live word
is read as the current word's last bit is sent, so each word costs one extra
cycle. The item that carries the k-th page has ``last`` set. Empty words are
never read.

For the standard job (k = 256, 8,187 scored pages, walker always ready) the
first page leaves 5 cycles after the last score is accepted and the last page
370 cycles after it (``make test-topk``, job 0). Pass 2 takes a page every 128
cycles or so, so the walker never waits on the scan after its first page.

End markers
-----------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Marker arrives
     - Selector
   * - With no job open
     - Sends one item with ``none`` and ``last``
   * - In pass 1
     - Drops the job and sends one item with ``none`` and ``last``
   * - After the last score, before the scan ends
     - Accepts it and finishes the scan, then takes no score until the scan
       ends
   * - After the scan
     - Closes the job

A full-select job has no scores, so its marker always finds no job open and
gets the item too. Every attend job therefore gets exactly one item with
``last``, in job order, and the walker counts on this to tell jobs with the
same tag apart (Page walker, section Errors). The marker rules read nothing
from the job table, because a marker can wait in the score queue behind a long
scan until the front end has completed its job and given the tag to the next
one.

The same wait can hold a failed job's first score, so k, which is read from
the job table with that score, can be another job's field, or the field of an
append or an invalid descriptor. The selector therefore holds it to 1 to
``HEAP_SIZE``. The failed job's items are dropped by the walker, and its scan
still ends with exactly one item with ``last``.

Operations and records still in flight when a job is dropped run to their end
and are harmless, because the next job clears the count and the live flags.
The selector takes a new job's first score only once the heap pipeline, the
record and the output flop are empty.

Verification
------------

``make test-topk`` runs the unit testbench on score streams from a generator
that selects the expected pages by sorting in Python (higher score first, NaN
last, zero signs and subnormals equal, lower page first), or expects the one
item with ``none`` and ``last`` by the end-marker rules. The 40 jobs cover k
from 1 to 256, k fields of 0 and 300 (held to 1 and 256), up to 8,187 scored pages, wide random scores with NaN, ±0, ±Inf
and subnormals, few distinct values, all scores equal, ascending and
descending streams, back-to-back jobs on all four tags, aborted jobs,
``full_select`` jobs, end markers during the scan, jobs whose tag is given to a
job with the other ``full_select`` flag and another k before the marker
arrives, a reset in pass 1 and one in the scan, and random and bursty walker
backpressure. ``make
test-topk-random-start`` runs another seed's jobs from a random state of
every selector flop. ``make test-topk-verilator`` runs the seed-1 jobs of
``make test-topk`` on Verilator, and ``make coverage`` merges the line and
branch data of the same run on a coverage build with the top-level tests.

The score driver keeps ``mul_topk_score_valid`` high between back-to-back
scores and drops it only before a wait. Dropping it and raising it again in
one time step would leave it low under Verilator, whose timing mode commits
the two assignments of a resumed process out of order. The driver would then
count a score as taken that the selector never saw, and the job would wait for
a last page that never comes.

The checker ``shr_topk_checker`` asserts the following.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Assertion
     - Property
   * - ``score_hold``, ``scan_hold``
     - A score or scan item is held until taken
   * - ``op_only_on_handshake``, ``op_spacing``
     - Operations enter only on an accepted score and at least four cycles
       apart
   * - ``heap_size``, ``topk_within_heap``
     - The heap never holds more than k entries, and k never exceeds
       ``HEAP_SIZE``
   * - ``record_not_overrun``
     - Bitmap records are never overrun
   * - ``ram_level_port``
     - The RAM level sees one access a cycle
   * - ``ram_read_matches_shadow``
     - A read of the RAM level returns the last word written there since
       reset, as kept in a shadow copy from the level's write port
   * - ``heap_order``
     - With no operation in flight, no kept entry of any level ranks below
       its parent. The flop levels are read as stored, the RAM level from the
       shadow copy and the leaf from its flops.
   * - ``heap_kept_exact``
     - Once the heap settles after an operation, positions 1 to count hold
       exactly the entries that entered in this job less the evicted roots,
       each once and with its rank
   * - ``root_above_dropped``
     - The root ranks above every score of the job that was dropped or
       evicted
   * - ``scan_ascending``, ``none_is_last``
     - Scan items leave in strictly ascending page order, and an item with
       ``none`` is the last
   * - ``abort_item_answers_marker``
     - A marker taken with no job open, or before the job's last score, is
       answered two cycles later by an item of its job with ``none`` and
       ``last``
   * - ``abort_item_only_when_owed``, ``one_abort_owed``
     - No other item carries ``none``, and no marker is taken while such an
       item is still owed

``make formal`` checks heap order and the kept set on the whole heap at 8
entries, RAM level and leaf included (Formal proofs, section Heap).
