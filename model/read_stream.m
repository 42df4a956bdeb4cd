-- Read stream: reserved slots, a reordering memory, in-order delivery, end markers, errors and consumer stalls.

const
  SLOTS: 4;
  PAGES: 3;
  JOBS: 2;
  BURST: 2;          -- beats of a K or V burst
  FRAME_QUEUE: 3;    -- frames of pages whose V is not yet issued, plus lookahead
  BUFFERS: 2;        -- softmax logit and probability buffers

type
  slot_t: 0..SLOTS-1;
  count_t: 0..SLOTS;
  page_t: 0..PAGES-1;
  page_count_t: 0..PAGES;
  job_t: 0..JOBS-1;
  job_count_t: 0..JOBS;
  beat_t: 0..BURST;
  buffer_count_t: 0..BUFFERS;
  seq_t: 0..255;
  class_t: enum { BT, KEY, VALUE, END_MARKER };

  slot_rec: record
    used: boolean;
    class: class_t;
    job: job_t;
    page: page_t;
    beats: beat_t;      -- beats the burst has
    arrived: beat_t;    -- beats in the buffer
    failed: boolean;    -- a beat answered an error
    seq: seq_t;         -- issue number
  end;

  -- The walker issues one job at a time in the order
  -- BT(p) as credit allows, K(0), K(1), V(0), V(1), end marker.
  walker_rec: record
    job: job_count_t;
    bt_issued: page_count_t;
    frames_known: page_count_t;
    k_issued: page_count_t;
    v_issued: page_count_t;
    stopped: boolean;        -- an error notice arrived for this job
    end_issued: boolean;
  end;

  -- Multiply array, softmax and output, per the job at the head of the stream.
  datapath_rec: record
    job: job_count_t;
    dropping: boolean;       -- an error beat of this job was delivered
    k_beats: array[page_t] of beat_t;
    v_beats: array[page_t] of beat_t;
    logits_held: buffer_count_t;
    logits_ready: array[page_t] of boolean;
    probs_held: buffer_count_t;
    probs_ready: array[page_t] of boolean;
    output_busy: boolean;    -- previous job's accumulators not yet read out
    output_job_open: boolean;
  end;

var
  slot: array[slot_t] of slot_rec;
  alloc: slot_t;
  head: slot_t;
  used_count: count_t;
  head_beat: beat_t;
  next_seq: seq_t;
  delivered_seq: seq_t;
  walker: walker_rec;
  data: datapath_rec;
  errors_left: 0..1;         -- at most one injected error a run
  job_failed: array[job_t] of boolean;  -- an error beat of the job was delivered

function next_slot(s: slot_t): slot_t;
begin
  if s = SLOTS-1 then return 0; else return s+1; endif;
end;

procedure reserve(c: class_t; p: page_t; n: beat_t);
begin
  slot[alloc].used := true;
  slot[alloc].class := c;
  slot[alloc].job := walker.job;
  slot[alloc].page := p;
  slot[alloc].beats := n;
  slot[alloc].arrived := 0;
  slot[alloc].failed := false;
  slot[alloc].seq := next_seq;
  next_seq := next_seq + 1;
  alloc := next_slot(alloc);
  used_count := used_count + 1;
end;

procedure clear_datapath_job();
begin
  for p: page_t do
    data.k_beats[p] := 0;
    data.v_beats[p] := 0;
    data.logits_ready[p] := false;
    data.probs_ready[p] := false;
  endfor;
  data.logits_held := 0;
  data.probs_held := 0;
  data.dropping := false;
end;

procedure start();
begin
  for s: slot_t do
    undefine slot[s];
    slot[s].used := false;
  endfor;
  alloc := 0;
  head := 0;
  used_count := 0;
  head_beat := 0;
  next_seq := 0;
  delivered_seq := 0;
  walker.job := 0;
  walker.bt_issued := 0;
  walker.frames_known := 0;
  walker.k_issued := 0;
  walker.v_issued := 0;
  walker.stopped := false;
  walker.end_issued := false;
  data.job := 0;
  clear_datapath_job();
  data.output_busy := false;
  data.output_job_open := false;
  errors_left := 1;
  for j: job_t do
    job_failed[j] := false;
  endfor;
end;

startstate "reset"
  start();
endstartstate;

-- WALKER ISSUE

rule "issue block-table beat"
  walker.job < JOBS & !walker.stopped & !walker.end_issued &
  used_count < SLOTS & walker.bt_issued < PAGES &
  walker.bt_issued - walker.v_issued < FRAME_QUEUE
==>
begin
  reserve(BT, walker.bt_issued, 1);
  walker.bt_issued := walker.bt_issued + 1;
endrule;

rule "issue K"
  walker.job < JOBS & !walker.stopped & !walker.end_issued &
  used_count < SLOTS & walker.k_issued < PAGES &
  walker.frames_known > walker.k_issued &
  walker.k_issued <= walker.v_issued + 1
==>
begin
  reserve(KEY, walker.k_issued, BURST);
  walker.k_issued := walker.k_issued + 1;
endrule;

rule "issue V"
  walker.job < JOBS & !walker.stopped & !walker.end_issued &
  used_count < SLOTS & walker.v_issued < PAGES &
  (walker.k_issued = PAGES | walker.k_issued >= walker.v_issued + 2)
==>
begin
  reserve(VALUE, walker.v_issued, BURST);
  walker.v_issued := walker.v_issued + 1;
endrule;

rule "issue end marker"
  walker.job < JOBS & !walker.end_issued & used_count < SLOTS &
  (walker.stopped | walker.v_issued = PAGES)
==>
begin
  reserve(END_MARKER, 0, 0);
  walker.end_issued := true;
endrule;

-- The walker moves on once the marker is issued; frames still owed to the
-- old job arrive as its beats and are dropped by the job check below.
rule "next job"
  walker.job < JOBS & walker.end_issued
==>
begin
  walker.job := walker.job + 1;
  walker.bt_issued := 0;
  walker.frames_known := 0;
  walker.k_issued := 0;
  walker.v_issued := 0;
  walker.stopped := false;
  walker.end_issued := false;
endrule;

-- MEMORY

ruleset s: slot_t do
  rule "return beat"
    slot[s].used & slot[s].class != END_MARKER & slot[s].arrived < slot[s].beats
  ==>
  begin
    slot[s].arrived := slot[s].arrived + 1;
  endrule;

  rule "return error beat"
    slot[s].used & slot[s].class != END_MARKER &
    slot[s].arrived < slot[s].beats & errors_left > 0
  ==>
  begin
    slot[s].arrived := slot[s].arrived + 1;
    slot[s].failed := true;
    errors_left := errors_left - 1;
    if walker.job < JOBS & slot[s].job = walker.job then
      walker.stopped := true;
    endif;
  endrule;
endruleset;

-- SOFTMAX

ruleset p: page_t do
  rule "probabilities of a page"
    data.logits_ready[p] & data.probs_held < BUFFERS & !data.dropping
  ==>
  begin
    data.logits_ready[p] := false;
    data.logits_held := data.logits_held - 1;
    data.probs_ready[p] := true;
    data.probs_held := data.probs_held + 1;
  endrule;
endruleset;

rule "output read out"
  data.output_busy
==>
begin
  data.output_busy := false;
endrule;

-- DELIVERY

-- The head slot is delivered once all its beats are in. Each consumer takes
-- a beat only when its own rule allows, which is how the stalls are modelled.
function head_ready(): boolean;
begin
  return slot[head].used &
         (slot[head].class = END_MARKER | slot[head].arrived = slot[head].beats);
end;

procedure take_beat();
begin
  assert slot[head].seq = delivered_seq "slot delivered out of issue order";
  if slot[head].failed then
    job_failed[slot[head].job] := true;
  endif;
  if slot[head].class = END_MARKER | head_beat + 1 = slot[head].beats then
    slot[head].used := false;
    undefine slot[head];
    slot[head].used := false;
    head := next_slot(head);
    used_count := used_count - 1;
    head_beat := 0;
    delivered_seq := delivered_seq + 1;
  else
    head_beat := head_beat + 1;
  endif;
end;

rule "walker takes block-table beat"
  head_ready() & slot[head].class = BT
==>
begin
  if !slot[head].failed & walker.job < JOBS & slot[head].job = walker.job then
    walker.frames_known := walker.frames_known + 1;
  endif;
  take_beat();
endrule;

rule "array takes K beat"
  head_ready() & slot[head].class = KEY &
  (data.dropping | slot[head].failed | data.k_beats[slot[head].page] > 0 |
   data.logits_held < BUFFERS)
==>
var page: page_t;
begin
  page := slot[head].page;
  assert slot[head].job = data.job "K beat of a job the datapath has not opened";
  if slot[head].failed then
    data.dropping := true;
  endif;
  if !data.dropping then
    if data.k_beats[page] = 0 then
      data.logits_held := data.logits_held + 1;
    endif;
    data.k_beats[page] := data.k_beats[page] + 1;
    if data.k_beats[page] = BURST then
      data.logits_ready[page] := true;
    endif;
  endif;
  take_beat();
endrule;

rule "array takes V beat"
  head_ready() & slot[head].class = VALUE &
  (data.dropping | slot[head].failed |
   (data.probs_ready[slot[head].page] & !data.output_busy))
==>
var page: page_t;
begin
  page := slot[head].page;
  assert slot[head].job = data.job "V beat of a job the datapath has not opened";
  if slot[head].failed then
    data.dropping := true;
  endif;
  if !data.dropping then
    data.v_beats[page] := data.v_beats[page] + 1;
    data.output_job_open := true;
    if data.v_beats[page] = BURST then
      data.probs_ready[page] := false;
      data.probs_held := data.probs_held - 1;
    endif;
  endif;
  take_beat();
endrule;

-- The marker closes the job in every unit, whatever state an error left.
rule "array takes end marker"
  head_ready() & slot[head].class = END_MARKER & !data.output_busy
==>
begin
  assert slot[head].job = data.job "end marker of a job the datapath has not opened";
  if !job_failed[data.job] then
    for p: page_t do
      assert data.v_beats[p] = BURST "job closed with a page not accumulated";
    endfor;
  endif;
  data.output_busy := data.output_job_open;
  data.output_job_open := false;
  clear_datapath_job();
  data.job := data.job + 1;
  take_beat();
endrule;

-- FINISH

rule "run complete, start again"
  walker.job = JOBS & used_count = 0 & !data.output_busy
==>
begin
  assert data.job = JOBS "a job was not closed by the datapath";
  start();
endrule;

-- INVARIANTS

invariant "slot count matches"
  used_count = (alloc + SLOTS - head) % SLOTS |
  (used_count = SLOTS & alloc = head);

invariant "buffers within bounds"
  data.logits_held <= BUFFERS & data.probs_held <= BUFFERS;

invariant "frame queue within bounds"
  walker.job = JOBS | walker.bt_issued - walker.v_issued <= FRAME_QUEUE;
