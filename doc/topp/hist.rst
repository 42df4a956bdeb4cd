Histogram
=========

The histogram (``shr_topp_hist``) judges the beats of passes 2 and 3, keeps a
histogram of the keyed tokens in each of the 16 lanes and turns it into Z,
the threshold bin b1 and the nucleus. It sees one job at a time, in stream
order, and stamps each end marker on its way to the selector.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Module
     - Holds
   * - ``shr_topp_hist``
     - Judgement, job state, phase, update stage, outcomes, end-marker queue,
       output registers
   * - ``shr_topp_hist_lane``
     - One lane: 128 bins on ``shr_ram_1r1w``, valid bits, the update
       pipeline with forwarding, the lane total
   * - ``shr_topp_hist_scan``
     - Scan reads, the 16-lane adder tree, running sum and stop, the pass of
       the lane totals that gives Z

Levels
------

A level is the coarse histogram of pass 2 or the fine histogram of pass 3.
The coarse level takes every keyed token into bin k[13:7]. The fine level
takes only keyed tokens with k[13:7] = b1, into bin k[6:0]. A bin holds its
lane's weight sum (46 bits) and token count (15 bits) in one 61-bit word of
a 128 × 64 register file, one file a lane.

The register files are not reset and a level can end early, so we never
trust their contents across levels. Each bin has a valid bit in flops, reset
to zero. When the first beat of a level (``first`` set on a pass-2 or pass-3
beat that is judged) enters the update stage, all 2,048 valid bits and the
16 lane totals clear in that cycle. A bin whose valid bit is clear reads as
zero, so its first update writes the token's own weight.

Each lane updates one bin a cycle:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - s1
     - Read of the bin; valid-bit lookup
   * - s2
     - Read data, gated by the valid bit, into the read data register, or the
       sum forwarded from s4 or s5 in their place
   * - s3
     - Read data register, or the sum forwarded from s4, plus the weight
   * - s4
     - Write of the new sum and count; the valid bit sets
   * - s5
     - The word just written, held for the read on the write's edge

The word written in s4 is not in the file for the reads of the two updates
behind it, and the read of the third one behind falls on the edge of the
write, which gives undefined data from the macro. An update therefore takes
the sum of the nearest update of its bin ahead of it:

* one behind, from s4 into its adder in s3;
* two behind, from s4 into its read data register in s2;
* three behind, from s5 into its read data register in s2.

Four or more behind, the file has the word. Back-to-back updates of one bin
thus each add exactly once, at every distance. The forward selects are formed
a stage early from the bins alone. The loop through s4 is one 46-bit add and a
2:1 select. The RTL gives the forwarded sum its own adder, but synthesis
shares one adder behind the select, so the select's fan-out is in the loop.

The lane total adds the weight into a 32-bit word and counts its carries in
a 14-bit word one cycle later, so the loop is a 32-bit add. The total is
settled two cycles after the last update, before the last write lands.

The stream never brings the first beat of a level while updates of the level
before are in flight: a new level follows a scan or a job boundary, both many
cycles away. The lane checker asserts this.

Scans
-----

A scan reads bin j of all 16 lanes in one cycle, j from 0 up. The read data
are gated and registered in the lanes as for an update, and go from those
registers through an adder tree of one level a cycle (pairs, quads, halves,
whole bin), so the scan has these stages:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - s1
     - Read of bin j in every lane
   * - s2
     - Read data, gated by the valid bits, into the read data registers
   * - s3
     - First tree level
   * - s4 to s6
     - Tree levels
   * - s7
     - Weight and count of bin j; one step of the running sum
   * - s8
     - Whether bin j reached the target; the stop
   * - s9
     - Result registers (``done_*``)

The running sum keeps ``remaining = T - 1 - weight so far`` next to the
weight and count so far. Bin j reaches the target exactly when the subtract
``remaining - weight(j)`` borrows, so the stop needs one 50-bit subtract and
no compare after it. The step's bin is held a cycle and the results load from
registers, so the borrow drives no wide enable. Reads go on until the stop
is known, so up to seven bins past the stop are read and dropped. These reads
count as scan work for the register-file enables.

Z uses the same tree. A total pass loads the 16 lane totals, with counts of
zero, into the read data registers in s2 and goes on from s3 like a bin.

Outcomes
--------

After the last beat of pass 2 the update pipeline drains and Z leaves on
``hist_select_total``. Z = 0 ends the job with ``CHANGED`` at pass 2. The
target comes back on ``select_hist_target`` and the coarse scan runs from bin
0 and zero weight. It gives b1, the weight and count up to and including b1,
and those of b1 alone.

* If b1 holds one token, the skip pulses with the job's tag and the nucleus
  leaves in the same cycle: k* = {b1, 127}, S = the weight up to and
  including b1, the count up to and including b1, ``skipped`` set.
* Otherwise the bin-ready event pulses, and the weight and count below b1
  are kept for the fine scan.

After the last beat of pass 3 the fine scan runs from the weight and count
below b1 and stops at the first fine bin j where the running sum reaches T.
The nucleus is {b1, j} with the weight and count up to and including j. A
fine scan that passes bin 127 below T ends the job with ``CHANGED`` at pass
3. A coarse scan that passes bin 127 below T does the same at pass 2; it
cannot happen with T ≤ Z.

Every ending by ``CHANGED`` pulses ``hist_stream_cut`` with the tag, so that
the buffer drops the job's held beats. A job that reaches pass 2 gets exactly
one nucleus or one cut.

Judgement and end markers
-------------------------

Beats of passes 2 and 3 are judged in stream order. The first with
``error`` set ends the job with ``read_status(resp)``, and otherwise the
first with ``changed`` set ends it with ``CHANGED``, both at the beat's
pass. The failure pulses ``hist_stream_cut``, no update is made for the
beat, and every later beat of the job is ignored until its end marker. No
scan and no result of the job follow.

End markers enter a four-entry queue and leave on ``hist_select_end`` in
arrival order, at the earliest two cycles after they arrive. The queue moves
only while no level is being finished (drain, Z, target or scan), so a
marker that arrives early leaves after its job's nucleus or cut. A marker
that arrives with a nonzero status leaves unchanged. For a job that reached
the histogram, a marker with status 0 takes the histogram's status, its pass
(pass 2 or 3: the last level judged, or the pass of the failure) and the
skip flag. A marker of a job that never reached the histogram (greedy, failed
validation or failed in pass 1) leaves as it came. Markers can arrive in any
phase and back to back, and the queue holds one per job in flight.

Enables and idle
----------------

A lane's register file reads only in the cycle after a keyed token of the
level reaches it, and during a scan, and writes only in s4 of an update.
Updates and scans never meet on a port: a level's beats come only after the
scan before it stopped. Nothing enables a register file in pass 1 or 4 or
while idle. The wrapper drives every write-mask bit and takes ``ren_in``,
``wen_in`` and ``wmask_in`` as active high, since the platform's Liberty
gives no polarity.

``hist_fe_idle`` is registered and reset high. It is high when no beat or
marker arrived, the update pipeline is empty, no level is being finished, the
scan is empty, the marker queue is empty and no output pulses.

Timing
------

Apart from the forwarding loop's select, every adder of the unit takes its
operands straight from flops. The register files' read data reach only the
valid-bit gate and one select before the read data registers, and the lane
totals of a total pass enter through the same select, so the tree has no slot
select of its own. The scan's base is registered at the level's first beat,
so the start of the running sum adds two registers. The clear and the total
load are each held in 16 copies, one a lane, because a single flop would drive
all 2,048 valid bits or all 976 register bits.

``make synth-topp-unit-hist`` gave 291 ps of setup slack at the slow corner in
the path report, worst on the forwarding loop through s4, and 17.8 ps in the
layout estimate, worst on the scan's running-sum loop. The next paths of the
estimate are 50-bit adds between registers (34.6 ps to 43.5 ps). The unit has
41,813 cells, 10,007 registers and 16 ``fakeregfile_128x64`` macros.

Synthesis builds paths between registers to 85% of the period, and the wide
adds come out as carry chains that just meet that aim, so each ends a few tens
of picoseconds inside the estimate. In ``make synth-topp`` the same forwarding
loop showed 14.8 ps in one lane and 64.0 ps in another, so we read these
figures to within about 50 ps.

Verification
------------

The unit testbench stands in for the lanes, the buffer's holds and the
selector. Its model is written from the specification: Z, T = ceil(p × Z /
2^16) and k* by the definition, the coarse bin and skip rule, and the fine
scan over pass-3 tokens in bin b1. Where pass 3 carries the same tokens as
pass 2, the model also checks that the bin scans give the definition's k*,
S and count. Where a scan must stop at a chosen key, the testbench's selector
returns a target inside that key's weight instead of one made from p.
Lanes that are not keyed carry garbage keys and weights, and so do idle
cycles of every input.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Target
     - Content
   * - ``test-topp-hist``
     - Scans stopping at every coarse and every fine bin; skips in bins 0
       and 127; same-bin updates one to four beats apart in every lane;
       fine scans that miss; tokens moved within b1; failures first,
       in the middle and last of pass 2 and pass 3 with up to six ignored
       beats after them; Z = 0; end markers alone, with a status, and early;
       a random mix; 16,384 beats of weight 2^31 in every lane (Z = 2^49,
       262,144 tokens in the nucleus)
   * - ``test-topp-hist-random-start``
     - A random mix from a random state of every flop and register-file word
   * - ``test-topp-hist-reset``
     - Four resets 300 beats apart, with beats arriving, a scan reading, Z
       sent and the target awaited, and a marker or nucleus leaving, each
       followed by a beat on the first edge out of reset
   * - ``test-topp-hist-verilator``
     - ``test-topp-hist`` built by Verilator, for coverage runs

The lane checker keeps a shadow of each lane's bins, updated once per update
as it enters s1 and cleared at a level start. Every write must equal the
shadow's sum and count, every scan read the shadow bin, and every lane total
the shadow total, so a token added twice or lost fails at once. A total pass
must find the total settled and pass it on as read data. The checker also
holds each of the three forward selects to an update of the same bin exactly
that far ahead, and checks the clear of the valid bits, no update during a
scan or a total pass, and read enables only for updates and scans.
The unit checker checks the stream's assumptions, one outcome per job that
reaches pass 2 before its end marker, end markers in order with their stamps,
the skip with its nucleus, and the idle flag.
