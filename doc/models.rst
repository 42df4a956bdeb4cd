Protocol models
===============

Two Murphi models check the ordering rules that the design rests on, at the
smallest sizes where requests collide. ``make model`` builds each with Rumur,
compiles the verifier with ``-O2 -mcx16`` and runs it; a run passes only when
the verifier reports no error, and the state count is printed. The models run
outside CI.

Read stream
-----------

``model/read_stream.m`` has four reorder-buffer slots, a memory that answers
the beats of any outstanding burst in any order, in-order delivery by slot,
two attend jobs of three selected pages each, and the walker's issue rules
(block-table reads on a frame-queue credit of three, K(0), K(1), V(0), K(2),
V(1), V(2), end marker). The consumers stall only where the plan allows: a K
page needs a free logit buffer, V(p) waits for the probabilities of page p, a
page's probabilities need a free probability buffer, and the output unit holds
a job's products while the previous job is read out. One read may answer with
an error, which stops the walker's issue for that job.

It checks that slots are delivered in issue order, that every slot is
delivered once, that every job is closed by its end marker with all its pages
accumulated unless it failed, the buffer and frame-queue bounds, and freedom
from deadlock. The run explores 68,033 states.

Left out: the append path (modelled below), descriptor reads (the front end
keeps room for every descriptor it asks for, so they never stall), data
values, and bursts longer than two beats.

Append hazard
-------------

``model/append_hazard.m`` runs appends to slots 0, 1 and 2 of one frame and
then an attend on it, with the hazard table of four entries, the block-table
read, key read, summary read, merge, summary write and B response of each
append, the memory answering reads in any order, and one read that may fail.
Summaries are sets of keys, with one bit for the keys of the frame's previous
owner. When the memory answers a summary read, the model checks that the value
equals the sequential result of every earlier append of that frame that
succeeded. It also checks that no entry is left once every job has completed,
that every entry belongs to an unresolved append, and freedom from deadlock.
The run explores 947 states.

Left out: more than one frame (the table compares whole frame addresses, so
other frames only add entries), appends to more than three slots, and attends
with more than one summary read.

What the models settled
-----------------------

* Every consumer must drop, not stall on, a job's data after an error beat.
  A variant in which the multiply array kept waiting for the probabilities of
  a page whose K had failed deadlocked. The microarchitecture states the rule.
* The end marker must close a job in every unit whatever state the error left
  (a logit buffer held by a half-received page is freed by the marker).
* An error notice may arrive while the walker waits on the hazard table for
  the same job. The walker may stop waiting and close the job, because the
  failed job writes nothing.

Each fix was checked by running the model with it removed, in copies made
under ``build/`` for that purpose; these variants are deliberate test bugs and
are not part of the design. A one-line block-table store (review finding 3),
a slot-0 append that makes no entry (finding 1), an entry that is not freed
on an error end marker (finding 2) and the array stall above each gave a
deadlock or a failed check. The same cases are directed tests of the walker's
and multiply array's own testbenches.
