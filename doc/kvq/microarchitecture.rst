Shrike-KVQ microarchitecture
============================

The quantizer is five units on one clock. The reader issues every read, the
page buffer lands page data in eight half-slots used as a ring, the quantizer
drains complete halves in ring order and the writer sends the frames and the
completion records. Job order is kept by the ring itself: every job, failed
or not, ends with an end marker in it. The types named here are in
``shr_kvq_pkg``.

.. code-block:: text

              APB                         AXI4 manager
               |              AR                 R               AW, W, B
        +------+------+   +--------+   +----------------+   +----------+
 irq <--| front end   |-->| reader |-->|  page buffer   |   |  writer  |
        | regs, jobs, |   | tables,|   | landing by ID, |   | bursts,  |
        | completions |<--| slots  |<--| 8 half-slots,  |   | B, pages,|
        +------+------+   +---+----+   | maxima         |   | jobs     |
               ^  descriptors ^ free   +-------+--------+   +----+-----+
               |              |                | halves, words   ^
               |              |        +-------v--------+        |
               |              +--------|   quantizer    |--------+
               |                       | scale, lanes,  | headers, beats
               +-- completions, done --| summary        |
                                       +----------------+

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Unit
     - Holds
   * - ``shr_kvq_frontend``
     - APB registers, descriptor fetch and validation, job table, completion
       ring, interrupt, error capture, counters, clock-enable controller
   * - ``shr_kvq_reader``
     - Job queue, block-table queue, frame addresses and the address
       fault check, half-slot allocation, end markers, the AR channel for
       every read
   * - ``shr_kvq_buffer``
     - R channel, routing of descriptor and block-table beats, landing of page
       beats by ID and beat count, sixteen one-port macros, arrival counts,
       error flags, the masked magnitude maximum of each half, the ring head
   * - ``shr_kvq_quant``
     - Scale exponent, 32 conversion lanes, packing of two words into one
       write beat, key minimum and maximum per channel, trailer beats
   * - ``shr_kvq_writer``
     - AW, W and B for frames and completions, write tracking per page, page
       and job retirement, write error events

Every signal that leaves a unit leaves a flop. Every valid and ready pair
follows the usual rule: a transfer happens on a cycle with both high, and
valid, once high, stays high with its payload steady until the transfer.

Interfaces between units
------------------------

Front end and reader
~~~~~~~~~~~~~~~~~~~~

* ``fe_reader_desc_valid`` / ``reader_fe_desc_ready`` / ``fe_reader_desc_addr``:
  one descriptor read (one beat, ID 64). The front end requests a read only
  when it has reserved room for the beat, so up to eight can be outstanding.
  The reader counts them, from its AR to ``buffer_fe_desc_valid``, only for
  its idle flag.
* ``fe_reader_job_valid`` / ``reader_fe_job_ready`` / ``fe_reader_job``
  (``kvq_job_t``): dispatch in job order. A job with a nonzero validation
  status issues no read and becomes an end marker with that status and page 0.

Page buffer and reader
~~~~~~~~~~~~~~~~~~~~~~

* ``reader_buffer_alloc_valid``, ``reader_buffer_alloc_slot`` and
  ``reader_buffer_alloc`` (``slot_entry_t``): the reader allocates the next
  half-slot of the ring and gives its entry before the slot's first AR. An
  end marker comes on the same interface with kind ``HALF_END``, takes no
  slot and has no reads. The buffer needs no ready, because the reader
  allocates only a free slot and places a marker only while the buffer's
  queue of ``JOBS`` markers has room.
* ``buffer_reader_table_valid`` / ``buffer_reader_table``: block-table beats
  (ID 65) in issue order. The reader issues a table read only when it has room
  for the beat.
* ``buffer_reader_stop_valid`` / ``buffer_reader_stop_job``: a page beat of
  this job answered SLVERR or DECERR. The reader issues no more page reads
  for the job and closes it with an end marker (status 0, since the failing
  half carries its own error).
* ``quant_reader_free``: one pulse for each slot whose drain has ended, in
  ring order. The slot can then be allocated again.
* ``buffer_reader_marker_free``: one pulse for each end marker handed to the
  quantizer. The reader counts markers from placement to this pulse.

Page buffer and front end
~~~~~~~~~~~~~~~~~~~~~~~~~

* ``buffer_fe_desc_valid`` / ``buffer_fe_desc``: descriptor beats (ID 64) with
  their response.

Page buffer and quantizer
~~~~~~~~~~~~~~~~~~~~~~~~~

* ``buffer_quant_half_valid`` / ``quant_buffer_half_ready`` /
  ``buffer_quant_half`` (``half_ready_t``): the slot at the head of the ring,
  once complete, or an end marker once every half allocated ahead of it has
  been handed over. A half is complete when its 64th beat has passed the
  maximum pipeline. The transfer of a half moves the head, and that of a
  marker does not.
* ``quant_buffer_read_valid``, ``quant_buffer_read_slot`` and
  ``quant_buffer_read_word``: a drain read of one word of a complete slot.
  ``buffer_quant_read_valid`` and ``buffer_quant_read_data`` return it
  ``BUFFER_READ_LATENCY`` cycles later, in request order, with no stall.

Quantizer and writer
~~~~~~~~~~~~~~~~~~~~

* ``quant_writer_header_valid`` / ``writer_quant_header_ready`` /
  ``quant_writer_header`` (``write_header_t``): one header for each K half
  (32 beats), V half (32 beats) and trailer (5 beats) to be written, and one
  end header a job. A half that is not written has no header. The end header
  carries the job's read status and failing page (n when it read clean).
* ``quant_writer_beat_valid`` / ``writer_quant_beat_ready`` /
  ``quant_writer_beat``: the beats of the headers, in header order.

Writer, reader and front end
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* ``writer_reader_stop_valid`` / ``writer_reader_stop_job``: a write burst of
  this job answered SLVERR or DECERR, so the reader stops it as for a read
  error.
* ``writer_fe_done_valid`` / ``writer_fe_done`` (``job_done_t``): the job's
  end header has passed and every burst of the job is answered. Jobs retire
  in job order. The front end always takes it.
* ``fe_writer_comp_valid`` / ``writer_fe_comp_ready`` / ``fe_writer_comp``
  (``completion_t``): a completion record, written as a one-beat burst on ID 0
  between frame bursts. ``writer_fe_comp_b_valid`` and
  ``writer_fe_comp_b_resp`` return its response, with the record's
  ``comp_tag_t`` on ``writer_fe_comp_b_tag``.

Status and counters
~~~~~~~~~~~~~~~~~~~

* ``reader_fe_err``, ``buffer_fe_err`` and ``writer_fe_err``
  (``err_event_t``) with their valid bits: one event per failing response,
  for the capture registers. The reader reports block-table reads, the buffer
  page reads (with the address of the burst) and the writer writes.
* ``buffer_fe_read_beat`` and ``writer_fe_write_beat``: one-cycle pulses for
  the counters.
* ``reader_fe_idle``, ``buffer_fe_idle``, ``quant_fe_idle`` and
  ``writer_fe_idle``: the unit holds no work and has no read, W beat or B
  outstanding. The front end stops the unit clocks only with all four high,
  no job in flight and no descriptor posted, fetched or being fetched.
