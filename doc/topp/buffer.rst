Stream buffer
=============

The stream buffer (``shr_topp_buffer``) owns the R channel. It passes
descriptor beats to the front end, lands logits beats in a 512-beat FIFO on
one-port macros, and delivers them to the lanes in issue order, one a cycle,
tagged with their job and pass from the side queue. Beats of a pass wait at
the output for the result that the pass needs, and beats of a cut job are
dropped there. The reader reserves room for every beat before it issues the
read, so ``m_axi_rready`` never waits.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Holds
   * - ``shr_topp_buffer``
     - R input stage, routing, error events, per-tag hold, cut and skip bits,
       the drain decision, bank read stage, output register, credits, idle
       flag
   * - ``shr_topp_buffer_side``
     - Side queue: 80 burst entries with a landing and a delivery pointer,
       and a queue of end markers
   * - ``shr_topp_buffer_store``
     - Landing FIFO: two banks of 256 x 512 bits through ``shr_ram_1p``
       (four ``fakeram7_256x256``), the response of every beat in flops

R channel and routing
---------------------

``m_axi_rready`` is a flop that resets low and loads 1 on every edge, so it
rises on the first unit clock edge after reset and stays high while the unit
clock is stopped. Every accepted beat is registered (s0) and gives one
``buffer_fe_read_beat`` pulse from that register.

- ID 1 beats go to the front end as ``buffer_fe_desc`` straight from s0, in
  the cycle after the handshake. The data register is shared with the
  landing; the response has its own two flops, loaded only on descriptor
  beats, because the landing copy fans out to every response flop.
- ID 0 beats are logits. ``buffer_reader_read_done`` pulses in the cycle
  after each one with ``rlast``, so that the reader can count its outstanding
  reads.
- Other IDs are never issued and are ignored.

Landing
-------

A logits beat is written in s0 at the FIFO's write pointer, with no
condition: beat n of the FIFO is word n / 2 of bank n mod 2, and its response
goes into flop n of a 512 x 2 array. The landing count rises by one in the
next cycle, and from then on the drain can read the beat.

Logits beats of one ID return in issue order, so the landing walks the side
queue with its own pointer, which moves on at every beat with ``rlast``. A
beat answered SLVERR or DECERR gives, two cycles after its handshake, one
``buffer_fe_err`` event with the job of its burst, the response and the
burst's first beat, from which the front end forms the address.

Side queue
----------

The reader pushes one entry per burst in the first cycle that the burst's
``arvalid`` is high, before the AR handshake, and one end marker per job after
its last burst. Pushes are always taken. Inside the unit the two kinds are
kept apart:

- Bursts go into an 80-entry array (job, sweep, beats, first beat, last flag,
  last-beat mask). The landing pointer and the delivery pointer each read it
  through an AND-OR over the entries, so that no pointer value reads past the
  array's end.
- End markers go into a queue of ``JOBS`` (4) entries with their job,
  status and the count of bursts pushed ahead of them, modulo 128. A tag comes
  back only after its job's marker has left the buffer, so no more than four
  markers can wait.

A marker is due once the count of bursts that have left equals its own count,
that is once every burst pushed ahead of it has left. The same two counts
show an empty burst array when they are equal, since the array holds fewer
than 128 bursts. The reader's credit of 80 entries counts bursts and markers
together, so the burst array cannot overflow either.

Drain
-----

The drain decides on one item a cycle, from registered state only. A due
marker goes first. Otherwise the beat at the read pointer is taken once it
has landed, and then:

- it is dropped at once, with no read, when its job is cut, or when the job
  was skipped and the beat belongs to the sample sweep;
- it is read from its bank when the hold of its pass is released, unless the
  landing writes the same bank in that cycle. The read then waits one cycle.

The pass of a beat is the sweep of its burst, except that after a skip the
fine sweep is delivered as ``PASS_SAMPLE``. The holds are:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Pass delivered
     - Waits for
   * - ``PASS_MAX``, end marker
     - Nothing
   * - ``PASS_COARSE``
     - ``lanes_buffer_max_ready`` of its job
   * - ``PASS_FINE``
     - ``hist_buffer_bin_ready`` of its job
   * - ``PASS_SAMPLE``
     - ``select_buffer_sample_ready`` of its job

Each tag has three released bits, a cut bit and a skip bit. The events set
them a cycle after their pulse, and ``fe_units_job_valid`` for the tag clears
all five, winning over an event in the same cycle.

Every beat taken, read or dropped, gives one ``buffer_reader_beat_free``
pulse in the next cycle, and the last beat of a burst or a marker gives one
``buffer_reader_entry_free`` pulse with it. At most one item is taken a
cycle, so the two pulses never need to count more than one.

A released pass leaves at one beat a cycle. While the landing writes every
cycle and the drain reads every cycle, the two alternate banks in step, so a
read waits at most once in each run of landing writes. Drops also go at one
a cycle.

Bank read stage and output
--------------------------

A read's data comes out of the macro in the next cycle (s1), where it passes
a two-to-one bank select into the output register. The fields are formed
from the burst entry: ``beat`` is the first beat plus the offset in the burst,
``first`` marks beat 0, ``last`` the last beat of a burst that ends the row,
and ``mask`` is the entry's last-beat mask on that beat and all ones on every
other. ``error`` and ``resp`` come from the response flops. An end marker
carries its job and status, with the other fields zero and the data register
left as it was.

A cut that arrives while a beat is in s1 still stops it there, by the pulse
itself as well as the bit. No beat of a cut job is therefore delivered in
any cycle after the cut pulse, and a beat delivered in the cycle of the pulse
had already left. The beat was counted free when it was taken, so nothing
else changes. An item taken in cycle t is on ``buffer_lanes_beat`` in cycle
t + 2.

A skip needs no such stop. A beat of the sample sweep is read only after the
sample-ready event of its job, which the selector raises at least six cycles
after the nucleus that comes with the skip. By then the skip bit is set, and
it drops every beat of that sweep at the head without a read, so none of them
reaches s1. The checker asserts this.

Idle
----

``buffer_fe_idle`` is registered. It is high when the burst array, the
marker queue and the FIFO are empty, no push is being presented, and neither
s1 nor the output register holds an item. It resets high.

Verification
------------

The bound checker (``shr_topp_buffer_checker``) keeps its own model of the
side queue, the landed beats and the per-tag state from the ports alone. It
also reads the drain decisions, and the landing count and bank enables of
``shr_topp_buffer_store``, inside the unit. It checks:

- ``m_axi_rready`` low in reset and never falling after it, including while
  the unit clock is stopped;
- routing, the read-beat, read-done and error-event pulses against the R
  handshakes;
- every logits beat written to its bank in the cycle after it came, the
  landing count, and every macro enable matched by an access with no read
  and write on one bank in a cycle;
- that no push overflows the side queue, the marker queue or the FIFO, and
  that a tag is dispatched only with none of its entries in the buffer;
- every beat taken once, in landing order and only once landed, dropped only
  for a cut or skip, read only when released, and a marker taken exactly when
  due;
- no beat of the sample sweep of a skipped job in s1;
- that a droppable beat, a due marker and a released beat whose bank is free
  never wait;
- the credit pulses, the delivered item and its fields two cycles after the
  take, and from the ports alone that no beat of a cut job or of a held pass
  is delivered;
- the idle flag against the model.

The unit testbench (``dv/topp/unit/buffer``) models the reader, the memory,
the front end and the three consumers. Its expected stream comes from the
bursts it pushed and the rules above, not from the unit, and it checks order,
content, the timing of holds, cuts and skips against its own pulses, the
credits, descriptor beats, error events and the idle flag. It runs eight
phases: smoke, back-to-back landing against the drain, long holds that fill
the FIFO (with the full-rate check of each pass), slow memory with late
holds, cuts, skips on short and long rows, read errors with many descriptor
beats, and everything at random. It fails if the run lacks any of bank
meetings, a full FIFO, drops of held and of released beats, skips before and
after the sample sweep landed, descriptor beats inside a burst, delivered
error beats, cuts from two units at once, late releases or full-rate passes.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Target
     - Run
   * - ``test-topp-buffer``
     - All phases, seed 1
   * - ``test-topp-buffer-random-start``
     - The same from a random start state of every flop in the unit, seed 5
   * - ``test-topp-buffer-reset``
     - A reset after 20,000 delivered items, then every phase again with
       traffic from the first cycle out of reset, seed 3
   * - ``test-topp-buffer-verilator``
     - The first run built by Verilator, for coverage
