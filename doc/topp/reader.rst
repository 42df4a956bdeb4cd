Stream reader
=============

The stream reader (``shr_topp_reader``) owns the AR channel. It takes
dispatched jobs in order, reads each pass of a job as one sweep over the row
in bursts that stop at every 512-byte boundary, and pushes a side entry into
the stream buffer for every burst in the first cycle of its AR. Each job
ends with an end marker in the side queue. Before a burst is issued the
reader reserves its beats in the landing FIFO, its side entry and its place
among the logits reads outstanding, so ``rready`` never waits on a consumer.
The front end's descriptor reads share the channel.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Holds
   * - ``shr_topp_reader_sweep``
     - Waiting job, active job, pass schedule, next burst, issue request
   * - ``shr_topp_reader_credit``
     - Beat, entry and read credits with their room flags
   * - ``shr_topp_reader_ar``
     - AR arbitration, AR output register, side-entry register
   * - ``shr_topp_reader``
     - Descriptor request register, cut and skip flags per tag, idle flag

Jobs and sweeps
---------------

The reader holds two jobs: the active job, whose bursts it issues, and one
waiting job taken ahead of it. ``reader_fe_job_ready`` is registered from the
waiting slot after the cycle's handshake and promotion. On the handshake the
reader forms the row's beat count, ceil(V / 16), and the valid lanes of its
last beat. The waiting job becomes the active job in the cycle in which the
active job's end marker is taken into the AR register, so the next job's
first burst is offered in the following cycle and a job boundary costs one AR
cycle and no R cycle.

A greedy job issues the ``PASS_MAX`` sweep. A top-p job issues ``PASS_MAX``,
``PASS_COARSE``, ``PASS_FINE`` and ``PASS_SAMPLE`` back to back and waits for
no result. A job that failed validation issues nothing and goes straight to
its end marker, which carries its status.

Every sweep starts at beat 0 of the row. The first burst runs to the first
512-byte boundary or the row's end, and every later burst starts on a
boundary, so its address is the next 512-byte line and its length is
min(8, beats left). The next burst's address, first beat, length, beats left
and last flag are held in flops and updated when a burst is taken, with a
15-bit subtract as the only arithmetic. The first burst of a sweep is
computed once when the job is promoted and reloaded at the start of each
later sweep.

Side entries
------------

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Field
     - Burst
     - End marker
   * - ``end_marker``
     - 0
     - 1
   * - ``job``
     - tag of the job
     - tag of the job
   * - ``sweep``
     - pass the burst was issued for
     - pass in which issue ended (``PASS_MAX`` for a failed job)
   * - ``beats``
     - 1 to 8
     - 0
   * - ``first_beat``
     - row beat of the first beat
     - 0
   * - ``last``
     - the burst ends the row
     - 0
   * - ``last_mask``
     - valid lanes of the burst's last beat: the row's mask on the last
       burst, all ones otherwise
     - 0
   * - ``status``
     - ``STATUS_OK``
     - the job's validation status

A burst's entry sits in a flop beside the AR register and is pushed in the
first cycle that the AR is valid, from a flop, so the buffer holds the entry
before the handshake and before the burst's first R beat. An end marker is
loaded into the same register with ``arvalid`` low and is pushed in the
following cycle, so markers and bursts leave in issue order.

Credits
-------

.. list-table::
   :header-rows: 1
   :widths: 22 14 32 32

   * - Credit
     - Limit
     - Taken
     - Returned
   * - Landing beats
     - 512
     - a burst's beats, when it is loaded into the AR register
     - one per ``buffer_reader_beat_free``
   * - Side entries
     - 80
     - one per burst or end marker, at the same time
     - one per ``buffer_reader_entry_free``
   * - Logits reads
     - 64
     - one per burst, at the same time
     - one per ``buffer_reader_read_done``

A credit is taken when the burst enters the AR register, ahead of its
handshake. Each count is formed twice from flops, with and without the
cycle's issue, and the issue selects one, so ``arready`` reaches a
multiplexer select and no adder. The room flags are registered from the
selected counts. A burst waits until a whole 8-beat burst's worth of beats is
free, whatever its own length, so the beat compare is an OR of the upper
bits. An end marker needs only an entry credit.

Cuts and skips
--------------

The reader keeps a cut flag and a skip flag per tag. The lanes', histogram's
and selector's cut pulses set the cut flag of their tag, the histogram's skip
pulse sets the skip flag, and a job handshake clears both flags of its tag.
A tag is given out again only after every event of its previous job, so a set
and a clear of one tag never meet.

The flags act on the active job from the cycle after the pulse:

* A cut stops issue at once and the end marker is offered instead of the next
  burst.
* A skip during the ``PASS_FINE`` sweep lets the sweep run to the row's end.
  When the ``PASS_SAMPLE`` sweep would start, the skip flag stops it before
  its first burst and the end marker follows.
* A skip during the ``PASS_SAMPLE`` sweep stops it like a cut.

A burst already in the AR register when the flag is set still goes out, so at
most one burst of a job follows its cut, and at most one ``PASS_SAMPLE`` burst
follows its skip. Flags of a job that is no longer active change nothing, and
they stay set until the tag is dispatched again.

AR channel
----------

The AR register loads when it is empty or its read is accepted. A descriptor
request goes first, then the active job's burst or end marker. The front end
keeps at most four descriptor reads outstanding, and a request waits in one
register whose state drives ``reader_fe_desc_ready``, so descriptors cannot
hold the logits stream for more than a few AR cycles, against eight R cycles
per burst.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 40

   * - Read
     - ``arid``
     - ``arlen``
     - Address
   * - Descriptor
     - 1
     - 0
     - ``fe_reader_desc_addr``
   * - Logits
     - 0
     - beats − 1
     - row + 64 × first beat

``arsize`` is 6, ``arburst`` INCR, ``arcache`` 4'b0011 and ``arprot`` 0 on
every read.

Idle
----

``reader_fe_idle`` is registered and resets high. It is high when no job is
waiting or active, no descriptor request is held, the AR register is empty,
no job or descriptor is offered by the front end, and every credit has come
home. Waiting for the beat and entry credits as well as the reads keeps the
clocks running until the buffer's last return pulse has been counted.

Checker
-------

``shr_topp_reader_checker`` is bound to the unit and tracks jobs, sweeps and
credits from the unit's ports alone. It checks the AR fields and their
stability while ``arready`` is low, that no burst crosses 512 bytes, that a
burst entry is pushed in the first cycle of each logits AR and matches it,
each burst's address, length, last flag and mask against the row, that
sweeps follow pass order from beat 0, that the three credits are never
exceeded, that every job ends with one end marker with its status after all
its bursts and early only after a cut or a skip, the bounds after cuts and
skips given above, descriptor reads in request order, and that the unit is
idle only with nothing outstanding.
