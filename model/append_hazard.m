-- Append read-modify-write against the summary hazard table, cycle by cycle.

const
  JOBS: 4;           -- job order: appends to slots 0, 1 and 2 of one frame, then an attend
  ENTRIES: 4;        -- hazard table
  READS: 3;          -- reads in flight per job at most (block table, key, summary)
  KEYS: 4;           -- summary bits: slot 0, 1, 2 and the previous owner's keys
  STALE: 3;

type
  job_t: 0..JOBS-1;
  job_count_t: 0..JOBS;
  entry_t: 0..ENTRIES-1;
  summary_t: array[0..KEYS-1] of boolean;
  kind_t: enum { BT_READ, KEY_READ, SUMMARY_READ, END_MARKER };
  stage_t: enum { ISSUE_BT, WAIT_BT, ISSUE_KEY, ISSUE_SUMMARY, ISSUE_END, ISSUED };
  outcome_t: enum { PENDING, SUCCEEDED, FAILED };

  read_rec: record
    kind: kind_t;
    job: job_t;
    serviced: boolean;    -- the memory has answered
    failed: boolean;
    value: summary_t;     -- summary seen by a summary read
  end;

  entry_rec: record
    valid: boolean;
    job: job_t;
  end;

var
  stream: array[0..JOBS*READS+JOBS-1] of read_rec;   -- in issue order
  issued: 0..JOBS*READS+JOBS;
  delivered: 0..JOBS*READS+JOBS;
  memory: summary_t;
  table: array[entry_t] of entry_rec;
  walker_job: job_count_t;
  stage: stage_t;
  job_error: array[job_t] of boolean;   -- an error beat of the job was delivered
  merged: array[job_t] of summary_t;    -- write data formed at the merge stage
  merged_valid: array[job_t] of boolean;
  write_queue: array[job_t] of boolean; -- summary write issued, not yet in memory
  write_done: array[job_t] of boolean;  -- in memory, B not yet returned
  b_order: job_count_t;                 -- next job whose B may return
  outcome: array[job_t] of outcome_t;
  errors_left: 0..1;

function is_append(j: job_t): boolean;
begin
  return j < JOBS-1;
end;

function slot_of(j: job_t): 0..KEYS-1;
begin
  return j;
end;

-- Summary a job must see: earlier successful appends applied in job order.
function expected(j: job_t): summary_t;
var value: summary_t;
begin
  for k: 0..KEYS-1 do value[k] := (k = STALE); endfor;
  for i: job_t do
    if i < j & is_append(i) & outcome[i] = SUCCEEDED then
      if slot_of(i) = 0 then
        for k: 0..KEYS-1 do value[k] := false; endfor;
      endif;
      value[slot_of(i)] := true;
    endif;
  endfor;
  return value;
end;

function same(a: summary_t; b: summary_t): boolean;
begin
  for k: 0..KEYS-1 do
    if a[k] != b[k] then return false; endif;
  endfor;
  return true;
end;

function table_match(j: job_t): boolean;
begin
  for e: entry_t do
    if table[e].valid & table[e].job != j then return true; endif;
  endfor;
  return false;
end;

function table_full(): boolean;
begin
  for e: entry_t do
    if !table[e].valid then return false; endif;
  endfor;
  return true;
end;

procedure push(k: kind_t);
begin
  stream[issued].kind := k;
  stream[issued].job := walker_job;
  stream[issued].serviced := (k = END_MARKER);
  stream[issued].failed := false;
  for b: 0..KEYS-1 do stream[issued].value[b] := false; endfor;
  issued := issued + 1;
end;

procedure clear_entry(j: job_t);
begin
  for e: entry_t do
    if table[e].valid & table[e].job = j then
      table[e].valid := false;
      undefine table[e].job;
    endif;
  endfor;
end;

startstate "reset"
begin
  for i: 0..JOBS*READS+JOBS-1 do undefine stream[i]; endfor;
  issued := 0;
  delivered := 0;
  for k: 0..KEYS-1 do memory[k] := (k = STALE); endfor;
  for e: entry_t do
    table[e].valid := false;
    undefine table[e].job;
  endfor;
  walker_job := 0;
  stage := ISSUE_BT;
  for j: job_t do
    job_error[j] := false;
    undefine merged[j];
    merged_valid[j] := false;
    write_queue[j] := false;
    write_done[j] := false;
    outcome[j] := PENDING;
  endfor;
  b_order := 0;
  errors_left := 1;
end;

-- WALKER ISSUE

-- An attend has only its summary read. An append's block-table read waits
-- for the previous job's reads, which job order gives here.
rule "issue block-table read"
  walker_job < JOBS & stage = ISSUE_BT
==>
begin
  if is_append(walker_job) then
    push(BT_READ);
    stage := WAIT_BT;
  else
    stage := ISSUE_SUMMARY;
  endif;
endrule;

rule "issue key read, make entry"
  walker_job < JOBS & stage = ISSUE_KEY & !table_full()
==>
var placed: boolean;
begin
  push(KEY_READ);
  placed := false;
  for e: entry_t do
    if !placed & !table[e].valid then
      table[e].valid := true;
      table[e].job := walker_job;
      placed := true;
    endif;
  endfor;
  if slot_of(walker_job) = 0 then stage := ISSUE_END; else stage := ISSUE_SUMMARY; endif;
endrule;

rule "issue summary read"
  walker_job < JOBS & stage = ISSUE_SUMMARY & !table_match(walker_job)
==>
begin
  push(SUMMARY_READ);
  stage := ISSUE_END;
endrule;

rule "issue end marker"
  walker_job < JOBS & stage = ISSUE_END
==>
begin
  push(END_MARKER);
  walker_job := walker_job + 1;
  stage := ISSUE_BT;
endrule;

-- MEMORY

ruleset r: 0..JOBS*READS+JOBS-1 do
  rule "answer read"
    r < issued & !stream[r].serviced
  ==>
  begin
    stream[r].serviced := true;
    if stream[r].kind = SUMMARY_READ then
      stream[r].value := memory;
      assert same(stream[r].value, expected(stream[r].job)) "summary read saw a stale or lost key";
    endif;
  endrule;

  rule "answer read with an error"
    r < issued & !stream[r].serviced & errors_left > 0 & stream[r].kind != BT_READ
  ==>
  begin
    stream[r].serviced := true;
    stream[r].failed := true;
    errors_left := errors_left - 1;
  endrule;
endruleset;

ruleset j: job_t do
  rule "write reaches memory"
    write_queue[j]
  ==>
  begin
    memory := merged[j];
    write_queue[j] := false;
    write_done[j] := true;
  endrule;
endruleset;

-- One write ID: B responses return in job order.
rule "B response"
  b_order < JOBS & write_done[b_order]
==>
begin
  write_done[b_order] := false;
  clear_entry(b_order);
  outcome[b_order] := SUCCEEDED;
  b_order := b_order + 1;
endrule;

rule "skip B of a job that writes nothing"
  b_order < JOBS & (outcome[b_order] = FAILED | (!is_append(b_order) & outcome[b_order] = SUCCEEDED))
==>
begin
  b_order := b_order + 1;
endrule;

-- DELIVERY TO THE WALKER

rule "deliver"
  delivered < issued & stream[delivered].serviced
==>
var j: job_t;
begin
  j := stream[delivered].job;
  if stream[delivered].failed then job_error[j] := true; endif;
  switch stream[delivered].kind
  case BT_READ:
    if !job_error[j] then
      assert walker_job = j & stage = WAIT_BT "block-table beat with no waiting job";
      stage := ISSUE_KEY;
    endif;
  case KEY_READ:
    if !job_error[j] & slot_of(j) = 0 then
      for k: 0..KEYS-1 do merged[j][k] := (k = 0); endfor;
      merged_valid[j] := true;
    endif;
  case SUMMARY_READ:
    if !job_error[j] & is_append(j) then
      merged[j] := stream[delivered].value;
      merged[j][slot_of(j)] := true;
      merged_valid[j] := true;
    endif;
  case END_MARKER:
    if job_error[j] then
      clear_entry(j);
      outcome[j] := FAILED;
    elsif is_append(j) then
      assert merged_valid[j] "append closed without merged data";
      write_queue[j] := true;
    else
      outcome[j] := SUCCEEDED;
    endif;
  endswitch;
  delivered := delivered + 1;
endrule;

-- On an error notice the walker stops issuing for the job and closes it with
-- its end marker.
rule "error notice closes the job"
  walker_job < JOBS & (stage = WAIT_BT | stage = ISSUE_KEY | stage = ISSUE_SUMMARY) & exists r: 0..JOBS*READS+JOBS-1 do
    r < issued & stream[r].job = walker_job & stream[r].failed endexists
==>
begin
  stage := ISSUE_END;
endrule;

rule "all jobs complete, start again"
  walker_job = JOBS & delivered = issued & b_order = JOBS
==>
begin
  for e: entry_t do
    assert !table[e].valid "hazard entry left behind";
  endfor;
  for k: 0..KEYS-1 do memory[k] := (k = STALE); endfor;
  issued := 0;
  delivered := 0;
  walker_job := 0;
  stage := ISSUE_BT;
  for j: job_t do
    job_error[j] := false;
    undefine merged[j];
    merged_valid[j] := false;
    outcome[j] := PENDING;
  endfor;
  for i: 0..JOBS*READS+JOBS-1 do undefine stream[i]; endfor;
  b_order := 0;
  errors_left := 1;
endrule;

invariant "every entry belongs to an unresolved append"
  forall e: entry_t do
    !table[e].valid | (is_append(table[e].job) & outcome[table[e].job] = PENDING)
  endforall;
