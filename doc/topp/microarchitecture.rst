Shrike-TOPP microarchitecture
=============================

The sampler has six units on one clock. The front end runs on the free clock,
and the other five each run on their own gated clock. The types that cross a
unit boundary are in ``shr_topp_pkg``, and every signal that leaves a unit
leaves a flop, except the unit clock enables, which the front end's common
clock-enable cell holds high during reset through a gate so that every unit's
flops see the reset edges.

.. code-block:: text

                APB                      AXI4 manager
                 |            AR              R                 AW, W, B
          +------+-----+  +--------+   +-------------+             |
   irq <--| front end  |->| reader |-->|   buffer    |             |
          | regs, jobs,|  | passes,|   | landing FIFO|             |
          | records    |<-| bursts |<--| side queue, |             |
          +--+---------+  +---^----+   | holds, drops|             |
             |  ^  ^          | cuts,  +------+------+             |
             |  |  +----------|--------------(descriptor beats)    |
             |  |             | skips         | beats              |
             |  |        +----+----+   +------v------+             |
             |  |        | selector|<--|    lanes    |             |
             |  |        | r, token|   | max, keys,  |             |
             |  |        +----^----+   | weights     |             |
             |  |             |        +------+------+             |
             |  |             |  Z, k* +------v------+             |
             |  +-- results --+--------|  histogram  |             |
             +--- records on AW, W, B  | bins, scans |             |
                                       +-------------+

We use the words below for the whole document:

* A **sweep** is one read of the row, issued for one pass.
* A **beat** is one 64-byte R beat of logits, 16 lanes of FP32.
* A **cut** ends the rest of one job: no further burst of it is issued, and
  every beat of it still in the stream is dropped.
* A **hold** keeps the beats of a pass at the buffer's output until the result
  of the previous pass is known.

Stream order
------------

The reader issues the sweeps of one job, in pass order, before any sweep of
the next job, and closes each job with an end marker. Everything downstream
of the reader sees the jobs one after the other, so the lanes, the histogram
and the selector keep the state of one job only, apart from the per-tag job
parameters that the front end sends at dispatch. Each of them stamps its own
findings on the end marker as it passes and hands it on, and the selector
turns the end marker into the job's result for the front end.

A beat's pass is judged by the unit that uses it last: the lanes for pass 1,
the histogram for passes 2 and 3 and the selector for pass 4. The judge takes
the flags of a beat (read error, non-finite, changed) in stream order, so the
status of a job does not depend on timing. A judge that cuts a job ignores
every later beat of that job until the job's end marker.

Interfaces
----------

Dispatch
~~~~~~~~

``fe_reader_job`` is a valid/ready handshake of ``topp_job_t``. A job that
failed validation carries its status and only gets an end marker. On the
cycle after the handshake the front end pulses ``fe_units_job_valid`` with
the same job. The buffer, lanes and selector take the job's parameters from
it and the buffer and reader clear the tag's cut, skip and hold state. A tag
comes back only after the record of its previous job was issued, which is
after every cut, skip and hold event of that job.

Side queue
~~~~~~~~~~

The reader pushes one ``side_entry_t`` into the buffer for every burst it
issues, from a flop in the first cycle that the burst's AR is valid (so
before its handshake and its R beats), and one end marker per job after its
last burst. The ``sweep`` of an end marker is the pass in which issue
ended. The buffer always accepts. The reader keeps two
credits: beats (512, taken by a burst's beats at issue and returned by
``buffer_reader_beat_free`` one beat at a time as beats leave the FIFO,
delivered or dropped) and side entries (80, returned by
``buffer_reader_entry_free``). ``buffer_reader_read_done`` pulses on every
logits R beat with ``rlast``, so the reader keeps at most 64 logits reads
outstanding.

Delivered beats
~~~~~~~~~~~~~~~

``buffer_lanes_beat`` carries one ``stream_beat_t`` a cycle at most, with no
ready. Beats of a job come in row order within a pass and pass after pass,
then the end marker. The buffer marks the first and last beat of each pass
and sets ``mask`` from the entry's ``last_mask`` on the last beat of the row.
A beat of pass 2 waits for the max-ready event of its job, pass 3 for the
bin-ready event and pass 4 for the sample-ready event. A beat of a cut job
is dropped without waiting. After a skip, the job's ``PASS_FINE`` sweep is
delivered as ``PASS_SAMPLE`` and its ``PASS_SAMPLE`` sweep is dropped. A
delivered end marker carries its job and status, with the other fields zero
and its data meaningless.

Lanes
~~~~~

The lanes find m and the argmax in pass 1 and judge pass 1. On the last beat
of pass 1 of a top-p job that has a finite logit they pulse the max-ready
event. For passes 2 to 4 they compute keys and weights and pass each beat,
with its read error and changed flags, to the histogram (passes 2 and 3, and
every end marker) or to the selector (pass 4). They stamp the end marker with
the status, pass, argmax and m.

Histogram
~~~~~~~~~

The histogram judges passes 2 and 3. On the first beat of pass 2 or pass 3
that reaches it, it clears every valid bit and the lane totals. After the
last beat of pass 2 it sends Z to the selector (``hist_select_total``), takes
the target back (``select_hist_target``) and runs the coarse scan. It then
either pulses the bin-ready event (pass 3 runs) or, when bin b1 holds one
token, pulses the skip to the reader and buffer and sends the nucleus to the
selector at once. After the last beat of pass 3 it runs the fine scan and
sends the nucleus. It stamps the end marker and forwards it to the selector
(``hist_select_end``), always after every beat of the job that the lanes sent
to the selector. End markers wait while the histogram finishes a level, so a
job's nucleus or cut reaches the selector before its end marker.

Selector
~~~~~~~~

The selector forms the target from Z and p, and r from u and S, on one
multiplier, then pulses the sample-ready event. It judges pass 4, cuts the
job at the sampled token, and turns each end marker into a ``job_result_t``
for the front end once every pass-4 beat ahead of the marker has been
judged.

Cuts, skips and holds
~~~~~~~~~~~~~~~~~~~~~

Cut events come from the lanes, the histogram and the selector, skips from
the histogram, each a one-cycle pulse with the job's tag. The reader and the
buffer keep a cut bit per tag, set by a cut and cleared at dispatch. A cut
that arrives after the reader has finished a job's sweeps changes nothing
there. The buffer keeps a hold-released bit per tag and pass, set by the
ready events and cleared at dispatch.

Front end
~~~~~~~~~

The front end takes descriptors from the buffer (``buffer_fe_desc``, in
order on their own ID), checks them as they enter the job table, dispatches
jobs in order, and writes each job's record in job order once the selector's
result for it has arrived. A result comes after the job's end marker left
the buffer, so no read of the job is outstanding then. The front end owns the
AW, W and B channels.
