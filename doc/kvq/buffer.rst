Page buffer
===========

The page buffer (``shr_kvq_buffer``) owns the R channel. It routes descriptor
and block-table beats to their consumers, lands page beats in eight half-slots
of SRAM, keeps each half's arrival count, error flags and largest magnitude,
and offers complete halves to the quantizer in ring order. The reader reserves
room for every beat before it issues a read, so ``rready`` never waits.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Module
     - Holds
   * - ``shr_kvq_buffer``
     - R input stage, routing, beat counts per ID, slot state, error events,
       ring head, idle flag
   * - ``shr_kvq_buffer_max``
     - Lane filter and the 32-way magnitude maximum, three stages
   * - ``shr_kvq_buffer_store``
     - Eight 64 x 512 RAMs and the drain read path

R channel and routing
---------------------

``m_axi_rready`` is the unit's synchronized reset, so it is low in reset and
high from then on, also while the unit clock is stopped. Every accepted beat
is registered and gives one ``buffer_fe_read_beat`` pulse. In the next cycle ID
64 goes to the front end (``buffer_fe_desc``) and ID 65 to the reader
(``buffer_reader_table``), both from one shared data register. IDs 0 to 63 are
page beats.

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
write. An end marker is complete from its allocation.

The status offered with a failing half is ``0x20 + c`` if any of its beats
answered DECERR and ``0x10 + c`` otherwise, with c = 3 for K and 4 for V.

Ring head
---------

The head pointer follows the ring. The head slot is offered from flops once it
is allocated and complete, with its entry, maximum, error flag and status.
In the cycle of a transfer the slot after it is loaded, so complete halves can
go out back to back.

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
allocation and its head transfer, no beat is in the input stage, the maximum
pipeline or the drain path, no allocation or drain request is being presented
and the head offer is empty. It resets high.
