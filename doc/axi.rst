AXI engine
==========

The AXI engine (``shr_axi``) owns the block's AXI4 manager. On the read side it
gives every request a reorder-buffer slot, issues the burst with the slot as its
ID, stores the R beats in two SRAM banks in whatever order they arrive and
delivers them as one stream in slot order. On the write side it takes whole
bursts from four clients, sends them with one write ID and routes each B
response back to its client. It also reports every failing response to the
front end as an error event and keeps the busy flag that the front end uses to
stop the unit clocks.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Holds
   * - ``shr_axi_rd_issue``
     - Request arbitration, slot ring, slot tables, AR queue
   * - ``shr_axi_rob``
     - R input stage, beat placement, skid queues, the two banks, drain,
       per-job error status, output queue
   * - ``shr_axi_write``
     - Burst arbitration, AW and W queues, B routing
   * - ``shr_axi_queue``
     - Flop queue whose head entry is a register, used for every channel
   * - ``shr_axi``
     - The three parts above, the error event and the busy flag

Read requests and slots
-----------------------

The front end and the walker each present ``rd_req_t`` requests. We take at
most one a cycle. The two readies are flops, so the choice for cycle t + 1 is
made in cycle t from the valids seen then: a port that is valid gets the ready
if the other port is idle or if it did not win the last transfer. A port that
keeps its valid high is served every cycle while the other is idle, so one port
can issue a request a cycle.

Slots form a ring of 64. A request takes the slot after the one taken before
it, whatever its port, and ``arid`` is that slot. Slots are freed in ring
order, so the slot is free exactly when fewer than 64 slots are in use, and the
ready is only raised when that holds after the transfer of the current cycle.
A slot freed in the current cycle is not counted until the next one. Each slot
keeps its tag, status, length, address, whether it is an end marker and the bank
of its first beat.

A read request pushes ``{slot, addr, len}`` into a three-entry AR queue whose
head drives the AR channel. ``arsize`` is 6, ``arburst`` INCR, ``arcache``
4'b0011 and ``arprot`` 0. An end marker (``CLASS_END_ATTEND`` or
``CLASS_END_APPEND``) takes a slot and pushes nothing.

Reorder buffer
--------------

The buffer holds 512 beats in two banks of 256 words of 512 bits, each a
``shr_ram_1p`` that maps to two ``fakeram7_256x256`` macros side by side. Slot s
owns words 4s to 4s + 3 of both banks. Beat b of slot s is placed as follows:

* bank = first_bank(s) XOR (b mod 2)
* word = 4s + floor(b / 2)

first_bank(s) is the bank after the last beat of the previous read slot in ring
order. A read of odd length moves it to the other bank, a read of even length
keeps it, and an end marker leaves it as it was. The in-order drain therefore
alternates banks on every beat, also across slots of one beat.

An R beat is registered first. In the next cycle its beat number is looked up
in the slot's arrival count (beats of one ID arrive in order), its bank and
word are formed and it is pushed into that bank's skid queue. A skid queue
holds four beats and writes its head into the bank in any cycle where the drain
does not read that bank. A per-slot count of beats still to be written starts
at len + 1 (0 for an end marker) and falls as beats are written. A slot is
complete when it reaches 0.

``rready`` is a flop. It stays high while each skid queue has room for the
beat being pushed, the beat accepted in this cycle and one more. It falls only
when one bank receives beats faster than its free cycles can absorb them.

Delivery
--------

The drain keeps a pointer to the next slot and beat to read. In a cycle where
that slot is allocated and complete and the output queue has room for this
beat and the one already read, it reads the beat's bank (no read for an end
marker), moves to the next beat or slot and passes the beat's tag, beat index,
error flag and status to a data stage. One cycle later the bank data joins
them and the beat enters a three-entry output queue. Its head is the stream
seen by the consumers, with one valid per consumer.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Classes
     - Consumer
   * - ``DESC``
     - front end
   * - ``BT_PASS1``, ``BT_PASS2``, ``BT_APPEND``, ``APPEND_KEY``,
       ``APPEND_SUMMARY``, ``END_APPEND``
     - walker
   * - ``QUERY``, ``SUMMARY``, ``KEY``, ``VALUE``, ``END_ATTEND`` and any
       other code
     - multiply array

An end marker is delivered as one beat with beat index 0, ``error`` 0 and data
0. A slot is freed in the cycle its last beat, or its end marker, is taken by
the consumer.

Errors
------

* An R beat whose ``rresp`` is SLVERR or DECERR is delivered with ``error`` =
  1 and ``status`` = ``read_status(class, resp)``. Other beats carry status 0.
* One cycle after such a beat is accepted, ``axi_walker_rd_error_valid``
  pulses with the slot's job, for every class except ``DESC``. A burst with
  several failing beats gives one pulse per beat.
* Per job we keep the status of the first failing beat in delivery order,
  descriptor beats excepted. The job's end marker carries that status, or the
  status of the marker's own request when there was none, and clears the
  entry.
* Every failing R beat and every failing B response gives one error event on
  ``axi_fe_err``, whose ``valid`` is high for exactly one cycle, two cycles
  after the handshake. The capture registers are held in the front end, on the
  free-running clock (Front end, section Error capture), so a clear written
  while this unit is asleep takes effect. When a read and a write failure are
  seen in the same cycle, the read gives the event and the write failure is
  not reported. ``addr`` is the burst address, ``source`` the class or the
  client number, and ``job`` the slot's job for a read and the burst's job for
  a write.
* Busy covers the cycle before every event (see Busy), so the event never
  stays high under a stopped clock.

Write path
----------

A client is chosen round robin among those with a valid first beat, once the
previous burst has passed its last beat to the W queue. Choosing it pushes its
address and length into a two-entry AW queue and its client number, job and
address into an eight-entry route queue, so AW reaches the port no later than
the first W beat and at most eight bursts are awaiting B. The chosen client's ready is
then high while the three-entry W queue has room, and every beat goes out with
all strobes set. Each write uses ID 0, so B responses return in AW order. Each
B pops the route queue and pulses the client's ``b_valid`` with ``bresp`` one
cycle later. ``bready`` is high whenever the block is out of reset.

Busy
----

``axi_fe_busy`` is high while a slot is in use (end markers included) or the
route queue holds an entry, and in the cycle after every B handshake. A burst
takes its route entry when it is chosen and gives it back on its B, so the
route queue covers a burst being taken from its client, queued AW and W beats
and B responses still due. It is computed from the next-cycle state, so it is
high in the cycle after a request or a burst is accepted.

The front end stops the clock one cycle after busy falls. The extra cycle after
a B keeps the clock running until the error event of a failing B has been
raised and dropped. A read failure needs no extension because its slot stays in
use until the beat is delivered.

Rules for the read-stream model
-------------------------------

The read-stream model must follow these rules, which are the ones the RTL
implements.

#. At most one request is accepted a cycle. The readies for cycle t + 1 are
   decided in cycle t. The port with a valid wins if the other has none, and
   when both have one the port that did not win the last transfer wins.
#. A request takes slot ``accepted mod 64``, counting from reset. It is
   accepted only while fewer than 64 slots are in use, and a slot freed in the
   cycle before the transfer is not yet counted as free. The AR queue must also
   have room.
#. A read issues AR with ``arid`` = slot. An end marker issues nothing and is
   complete at once.
#. R beats of any ID arrive in any order and interleave. Beat b of a slot is
   the b-th beat received with that ID.
#. A slot is delivered when every earlier slot has been delivered and all its
   beats are in the buffer. Its beats go out in order, one a cycle at most.
#. Only the consumer of the head beat can stall the stream, and a later slot
   never passes it.
#. A slot is freed as its last beat is taken. The next request can use it one
   cycle later.
#. ``rready`` never depends on a consumer.

Decisions the specification left open
-------------------------------------

* ``rready`` is a flop and falls one beat before a skid queue could overflow.
* A descriptor read error marks its beat and gives an error event, but gives no
  walker notice and does not enter any job's error status.
* Classes outside the table above go to the multiply array.
* ``m_axi_bid`` and ``m_axi_rlast`` are not used. Bursts are counted by their
  length.

Verification
------------

``make test-axi`` runs the unit testbench on fixed seeds, each test from X and
again from a random start state. The memory model takes the AR and AW
addresses and answers with data derived from the beat address, answers
SLVERR or DECERR at chosen beat addresses and, for writes, at chosen burst
addresses, and applies random backpressure on AR, AW and W and random gaps on R
and B. The scoreboard builds the expected stream from the accepted requests in
the order they were taken and checks every delivered beat (consumer, tag, beat
index, error, status, data), every AR, every walker error notice, every
written burst and every B pulse, and checks the error event cycle by cycle
against the failures it saw, fields included. At the end of a run the events
plus the write failures met by a read failure must equal the failures. The
bound checker holds the handshake, ID, order, queue and busy assertions, and
asserts that each event follows a failure two cycles back, that ``valid`` is a
one-cycle pulse unless a new failure follows, and that busy was high in the
cycle before every event.

.. list-table::
   :header-rows: 1
   :widths: 14 56 30

   * - Test
     - Traffic
     - Result
   * - random
     - Latency 1 to 300, interleaved beats, random backpressure everywhere,
       errors and end markers
     - 0 failures
   * - stress
     - Heavy backpressure on every channel and consumer, 5% read errors
     - 0 failures
   * - errors
     - 15% read and 60% write failures. Fails unless a read and a write
       failure meet in one cycle at least once
     - 0 failures
   * - fast
     - Latency up to 20 with no backpressure
     - 0 failures
   * - skid
     - One-beat reads returned in random order at full rate
     - 0 failures
   * - reset
     - Reset at cycle 3,000 with 295 beats and 8 write bursts outstanding
     - 0 failures
   * - rate8
     - 8-beat reads, 300-cycle latency, no backpressure
     - 100.0% of cycles deliver a beat
   * - rate7
     - 7-beat reads, 300-cycle latency, no backpressure
     - 100.0%
   * - rate1
     - 1-beat reads, 40-cycle latency, no backpressure
     - 100.0%

The rate tests count beats from 1,000 cycles after the first delivery to the
last and fail below 98%. One-beat reads cannot reach that rate at a 300-cycle
latency, because 64 slots of one beat cover a round trip of 64 cycles at most.
Run at 300 cycles (``+latency=300``) the rate1 test delivers on 20.7% of cycles.
The mission's reads are 8-beat summary, K and V bursts, and the test at 40
cycles checks that one-beat slots alternate banks.
