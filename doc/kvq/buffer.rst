Page buffer
===========

The page buffer (``shr_kvq_buffer``) owns the R channel. It routes descriptor
and block-table beats to their consumers, lands page beats in eight half-slots
of SRAM, keeps each half's arrival count, error flags and largest magnitude,
and offers complete halves and end markers to the quantizer in ring order.
The reader reserves room for every beat before it issues a read, so
``rready`` never waits.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Module
     - Holds
   * - ``shr_kvq_buffer``
     - R input stage, routing, beat counts per ID, slot state, error events,
       marker queue, ring head, idle flag
   * - ``shr_kvq_buffer_max``
     - Lane filter and the 32-way magnitude maximum, three stages
   * - ``shr_kvq_buffer_store``
     - Eight 64 x 512 RAMs and the drain read path

R channel and routing
---------------------

``m_axi_rready`` is the unit's synchronized reset, so it is low in reset and
high from then on, also while the unit clock is stopped. Every accepted beat
is registered and gives one ``buffer_fe_read_beat`` pulse. ID 64 goes to the
front end (``buffer_fe_desc``) straight from that input register, in the cycle
after the handshake, so that the unit clocks can stop by the third edge after
the last descriptor beat of a halt. ID 65 goes to the reader
(``buffer_reader_table``) a cycle later from the stage-1 data register. IDs 0
to 63 are page beats.

Landing
-------

A page beat of ID i belongs to slot i / 8 and burst i mod 8. A 3-bit count per
ID gives its beat number, so it lands at word burst × 8 + count of its slot.
Bursts may arrive in any order and interleaved, and no ``rlast`` is needed.
The count wraps after eight beats and is ready for the next burst of the ID.

Each slot is one ``shr_ram_1p`` of 64 words of 512 bits, which the RAM wrapper
maps to two ``fakeram7_64x256`` macros. A slot's chip enable is high only on a
cycle with a landing write or a drain read of that slot. The landing writes
only slots that are not complete and the drain reads only slots that the
quantizer has taken, so the two never address one slot in the same cycle and
landing never stalls.

Maximum and completion
----------------------

The beat's token is word / 4 of the half, and it is masked when it is at or
past the slot entry's token count. Each of the 32 BF16 lanes enters the
maximum as its 15-bit magnitude, or as 0 if its exponent field is 0 or 255 or
the token is masked. A tree of two-input maxima reduces the lanes in three
stages (32 to 16, 16 to 4, 4 to 1), and the result is merged into the slot's
maximum. The merge also counts the beat and records SLVERR or DECERR. The half
is complete on the edge of its 64th merge, four cycles after its last landing
write.

The status offered with a failing half is ``0x20 + c`` if any of its beats
answered DECERR and ``0x10 + c`` otherwise, with c = 3 for K and 4 for V.

End markers
-----------

An end marker takes no half-slot, so a one-page job holds two slots. The
reader sends the marker on the allocation interface with kind ``HALF_END``
and the slot pointer as it stands, and the buffer writes no slot state for
it. The marker goes into a queue of ``JOBS`` (8) entries with its job, format,
page, destination frame and status. Its tag is the count of halves allocated
before it, kept modulo 16 so that a full ring and an empty one differ. The
head keeps the same count of halves handed over.

Each marker transfer gives a ``buffer_reader_marker_free`` pulse one cycle
later. The reader counts markers from placement to that pulse and places
none while ``JOBS`` are counted, so the queue cannot overflow. A job's tag is
held until its completion record issues, which is after its marker has
passed, so at most ``JOBS`` markers exist at once and the reader does not
wait in practice.

Ring head
---------

The head pointer follows the ring of halves. The offer register holds either
the oldest marker or the head slot:

- the oldest marker is offered once its tag equals the count handed over,
  that is once every half allocated ahead of it has gone. It goes ahead of
  the head slot, which was allocated after it;
- otherwise the head slot is offered once it is allocated and complete, with
  its entry, maximum, error flag and status.

In the cycle of a transfer the next item is chosen, so complete halves and
due markers go out back to back. Markers of jobs that failed validation can
be due together, and they leave one a cycle. A marker queued in one cycle is
seen in the next, which costs nothing because no half allocated after it can
be complete by then. A marker transfer moves neither the head nor any slot
state.

A read error that arrives after the job's marker is placed (the last page of
a one-page job) gives the usual stop pulse and error event, and no marker.
The failing half is still ahead of the marker in ring order, so the
quantizer sees the error before the end.

Drain
-----

A drain read enables the slot's RAM in the cycle of the request. The word
comes out of the macro a cycle later and passes an 8:1 select into a register,
so it returns ``BUFFER_READ_LATENCY`` (2) cycles after the request, in request
order, with no stall.

Read errors
-----------

A page beat with SLVERR or DECERR gives, two cycles after its handshake, a stop
pulse to the reader with the slot's job and an error event to the front end
with the response, the job, the read class (K or V) and the address of the
beat's burst. Both come before the half can complete.

Idle
----

``buffer_fe_idle`` is registered and is high when no slot is between its
allocation and its head transfer, no marker is queued, no page or block-table
beat is in the input stage, the maximum
pipeline or the drain path, no allocation or drain request is being presented
and the head offer is empty. It resets high.
