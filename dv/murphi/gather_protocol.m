-- Gather, return and abort protocol

const
  NUM_QUEUES: 2;
  JOB_SLOTS: 2;
  NUM_TAGS: 2;
  NUM_SLOTS: 3;
  MAX_BEATS: 2;
  SLOT_CAP: 2;

type
  queue_t: 0..NUM_QUEUES-1;
  job_t: 0..JOB_SLOTS-1;
  tag_t: 0..NUM_TAGS-1;
  slot_t: 0..NUM_SLOTS-1;
  beats_t: 1..MAX_BEATS;
  beat_t: 0..MAX_BEATS-1;
  count_t: 0..MAX_BEATS;
  tag_count_t: 0..NUM_TAGS;
  slot_count_t: 0..NUM_SLOTS;
  qstate_t: enum { ACTIVE, ABORTING, FAULTED, RESETTING };

  -- Request shapes: one burst of one beat, one burst of two, two of one
  shape_t: 0..2;

  -- Granted burst in the issuer, in grant order
  burst_t: record
    queue: queue_t;
    job: job_t;
    first: slot_t;
    beats: beats_t;
    written: boolean;
    tag: tag_t;
    doomed: boolean;
  end;

  -- ID table entry of the return buffer
  id_entry_t: record
    outstanding: boolean;
    armed: boolean;
    next: slot_t;
    left: count_t;
    dead: boolean;
    queue: queue_t;
    job: job_t;
  end;

  -- Burst record kept at the first slot
  record_t: record
    queue: queue_t;
    job: job_t;
    beats: beats_t;
    gen: boolean;
    doomed: boolean;
  end;

  -- Slot flags, with the beat identity as data
  slot_entry_t: record
    filled: boolean;
    err: boolean;
    first: slot_t;
    beat: beat_t;
    tag: tag_t;
  end;

  -- Memory side of one AXI ID
  read_t: record
    active: boolean;
    sent: count_t;
    beats: beats_t;
    first: slot_t;
    doomed: boolean;
  end;

var
  -- Fault manager and dispatch
  qstate: array [queue_t] of qstate_t;
  live: array [queue_t] of array [job_t] of boolean;
  jobs: array [queue_t] of array [job_t] of boolean;

  -- Arbiter
  free_ids: tag_count_t;
  slot_tail: slot_t;
  slot_used: slot_count_t;
  slot_count: array [queue_t] of slot_count_t;
  beat_count: array [queue_t] of slot_count_t;
  late_grant: array [queue_t] of array [job_t] of boolean;

  -- Issuer and its ID pool
  issue: array [tag_t] of burst_t;
  issue_count: tag_count_t;
  fresh: tag_count_t;
  pool: array [tag_t] of tag_t;
  pool_count: tag_count_t;

  -- Return buffer
  ids: array [tag_t] of id_entry_t;
  first_flag: array [slot_t] of boolean;
  records: array [slot_t] of record_t;
  slots: array [slot_t] of slot_entry_t;
  gen: array [queue_t] of array [job_t] of boolean;
  stale: array [queue_t] of array [job_t] of boolean;
  fence: array [queue_t] of array [job_t] of slot_count_t;
  head_slot: slot_t;
  head_valid: boolean;
  head_record: record_t;
  head_first: slot_t;
  head_beat: beat_t;

  -- Memory
  reads: array [tag_t] of read_t;

  -- Ghost owners of the reserved slots
  reserved: array [slot_t] of boolean;
  owner_first: array [slot_t] of slot_t;
  owner_queue: array [slot_t] of queue_t;

-- Derived conditions

-- Queue 1 runs one job slot and is never aborted, so it shows interference
function used(q: queue_t; j: job_t): boolean;
begin
  return q = 0 | j = 0;
end;

function under_abort(q: queue_t; j: job_t): boolean;
begin
  return jobs[q][j] | qstate[q] = RESETTING;
end;

function return_drained(q: queue_t): boolean;
begin
  for t: tag_t do
    if ids[t].outstanding & ids[t].queue = q & ids[t].dead then
      return false;
    endif;
  endfor;
  return true;
end;

function issue_drained(q: queue_t): boolean;
begin
  for i: tag_t do
    if i < issue_count & issue[i].queue = q & under_abort(q, issue[i].job) then
      return false;
    endif;
  endfor;
  for j: job_t do
    if late_grant[q][j] then
      return false;
    endif;
  endfor;
  return true;
end;

function job_idle(q: queue_t; j: job_t): boolean;
begin
  for i: tag_t do
    if i < issue_count & issue[i].queue = q & issue[i].job = j then
      return false;
    endif;
  endfor;
  return fence[q][j] = 0;
end;

function any_abort(q: queue_t): boolean;
begin
  for j: job_t do
    if jobs[q][j] then
      return true;
    endif;
  endfor;
  return false;
end;

function any_live(q: queue_t): boolean;
begin
  for j: job_t do
    if live[q][j] then
      return true;
    endif;
  endfor;
  return false;
end;

function unwritten_bursts(): tag_count_t;
var count: tag_count_t;
begin
  count := 0;
  for i: tag_t do
    if i < issue_count & !issue[i].written then
      count := count + 1;
    endif;
  endfor;
  return count;
end;

function slots_held(q: queue_t): slot_count_t;
var count: slot_count_t;
begin
  count := 0;
  for s: slot_t do
    if reserved[s] & owner_queue[s] = q then
      count := count + 1;
    endif;
  endfor;
  return count;
end;

-- Mark what the job slot holds as aborted

procedure mark_aborted(q: queue_t; j: job_t);
begin
  -- Mark its outstanding IDs dead
  for t: tag_t do
    if ids[t].outstanding & ids[t].queue = q & ids[t].job = j then
      ids[t].dead := true;
      if reads[t].active then
        reads[t].doomed := true;
      endif;
    endif;
  endfor;

  -- Mark its bursts and records (ghost)
  for i: tag_t do
    if i < issue_count & issue[i].queue = q & issue[i].job = j then
      issue[i].doomed := true;
    endif;
  endfor;
  for s: slot_t do
    if first_flag[s] & records[s].queue = q & records[s].job = j then
      records[s].doomed := true;
    endif;
  endfor;
  if head_valid & head_record.queue = q & head_record.job = j then
    head_record.doomed := true;
  endif;
end;

-- Start the abort of one job slot. Advance the generation only when no stale
-- record of the slot is left, because a second advance would make such a
-- record current again, and a queue reset after a fault (or during its abort)
-- would then release the faulted job's beats.
procedure abort_job(q: queue_t; j: job_t);
begin
  if !under_abort(q, j) then
    if !stale[q][j] then
      gen[q][j] := !gen[q][j];
    endif;
    stale[q][j] := true;
    late_grant[q][j] := live[q][j];
    mark_aborted(q, j);
  endif;
  jobs[q][j] := true;
end;

-- Clear the stale flag once the slot is neither aborted nor fenced
procedure clear_stale_flags();
begin
  for q: queue_t do
    for j: job_t do
      if !under_abort(q, j) & fence[q][j] = 0 then
        stale[q][j] := false;
      endif;
    endfor;
  endfor;
end;

-- Fault a live job, and the other job slot when it is younger

procedure fault_job(q: queue_t; j: job_t; younger: boolean);
begin
  if live[q][j] & !jobs[q][j] & qstate[q] != RESETTING then
    qstate[q] := ABORTING;
    abort_job(q, j);
    if younger & live[q][1 - j] then
      abort_job(q, 1 - j);
    endif;
  endif;
end;

-- Abort both job slots on a queue reset

procedure reset_queue(q: queue_t);
begin
  for j: job_t do
    abort_job(q, j);
  endfor;
  qstate[q] := RESETTING;
end;

-- Dispatch, complete and fault jobs

ruleset q: queue_t; j: job_t do
  rule "dispatch"
    used(q, j) & qstate[q] = ACTIVE & !live[q][j] & !under_abort(q, j) & fence[q][j] = 0
  ==>
  begin
    live[q][j] := true;
  endrule;

  rule "complete"
    live[q][j] & !under_abort(q, j) & job_idle(q, j)
  ==>
  begin
    live[q][j] := false;
  endrule;

  rule "fault of the older job"
    q = 0 & live[q][j] & !jobs[q][j] & qstate[q] != RESETTING
  ==>
  begin
    fault_job(q, j, true);
  endrule;

  rule "fault of the younger job"
    q = 0 & live[q][j] & !jobs[q][j] & qstate[q] != RESETTING
  ==>
  begin
    fault_job(q, j, false);
  endrule;

  -- Drop the grant held when the abort began
  rule "drop held grant"
    late_grant[q][j]
  ==>
  begin
    late_grant[q][j] := false;
  endrule;
endruleset;

-- Grant a request, or one late request of an aborted job

ruleset q: queue_t; j: job_t; shape: shape_t do
  rule "grant"
    ((live[q][j] & !under_abort(q, j)) | late_grant[q][j])
    & free_ids >= (shape = 2 ? 2 : 1)
    & slot_used + (shape = 0 ? 1 : 2) <= NUM_SLOTS
    & slot_count[q] + (shape = 0 ? 1 : 2) <= SLOT_CAP
  ==>
  var count: tag_count_t;
  var beats: beats_t;
  var s: slot_t;
  begin
    count := (shape = 2 ? 2 : 1);
    beats := (shape = 1 ? 2 : 1);
    late_grant[q][j] := false;

    -- Queue the bursts and reserve their slots
    for i: tag_count_t do
      if i < count then
        issue[issue_count].queue := q;
        issue[issue_count].job := j;
        issue[issue_count].first := slot_tail;
        issue[issue_count].beats := beats;
        issue[issue_count].written := false;
        issue[issue_count].doomed := under_abort(q, j);
        issue_count := issue_count + 1;
        s := slot_tail;
        for k: count_t do
          if k < beats then
            if reserved[slot_tail] then
              error "slot reserved twice";
            endif;
            reserved[slot_tail] := true;
            owner_first[slot_tail] := s;
            owner_queue[slot_tail] := q;
            slot_tail := (slot_tail + 1) % NUM_SLOTS;
          endif;
        endfor;
      endif;
    endfor;

    -- Take the counts
    free_ids := free_ids - count;
    slot_used := slot_used + (shape = 0 ? 1 : 2);
    slot_count[q] := slot_count[q] + (shape = 0 ? 1 : 2);
    beat_count[q] := beat_count[q] + (shape = 0 ? 1 : 2);
  endrule;
endruleset;

-- Take an ID and write the burst entry

rule "burst entry"
  exists i: tag_t do i < issue_count & !issue[i].written endexists
==>
var i: tag_count_t;
var t: tag_t;
var b: burst_t;
var reused: boolean;
begin
  -- Find the oldest unwritten burst
  i := 0;
  while issue[i].written do
    i := i + 1;
  endwhile;
  b := issue[i];

  -- Pop an ID, never-used ones first
  if fresh < NUM_TAGS then
    t := fresh;
    fresh := fresh + 1;
    reused := false;
  elsif pool_count > 0 then
    t := pool[0];
    for k: tag_t do
      if k + 1 < pool_count then
        pool[k] := pool[k + 1];
      endif;
    endfor;
    pool_count := pool_count - 1;
    undefine pool[pool_count];
    reused := true;
  else
    error "ID pool empty at issue";
  endif;

  -- Check that the ID has nothing left to land
  if ids[t].outstanding then
    error "burst entry written to an outstanding ID";
  endif;
  if reads[t].active then
    error "ID reused while a beat of its previous burst can still land";
  endif;
  cover "ID reused while its earlier beats wait in the ring"
    reused & exists s: slot_t do slots[s].filled & slots[s].tag = t endexists;

  -- Write the ID table entry
  ids[t].outstanding := true;
  ids[t].armed := false;
  ids[t].next := b.first;
  ids[t].left := b.beats;
  ids[t].dead := under_abort(b.queue, b.job);
  ids[t].queue := b.queue;
  ids[t].job := b.job;

  -- Write the record at the first slot
  if first_flag[b.first] then
    error "burst record overwritten before release";
  endif;
  first_flag[b.first] := true;
  records[b.first].queue := b.queue;
  records[b.first].job := b.job;
  records[b.first].beats := b.beats;
  records[b.first].gen := under_abort(b.queue, b.job)
                          ? !gen[b.queue][b.job] : gen[b.queue][b.job];
  records[b.first].doomed := b.doomed;
  fence[b.queue][b.job] := fence[b.queue][b.job] + b.beats;

  issue[i].written := true;
  issue[i].tag := t;
endrule;

-- Send the AR of the oldest burst

rule "ar"
  issue_count > 0 & issue[0].written
==>
var b: burst_t;
begin
  b := issue[0];
  if ids[b.tag].armed | reads[b.tag].active then
    error "AR for an ID that is already armed";
  endif;
  ids[b.tag].armed := true;
  reads[b.tag].active := true;
  reads[b.tag].sent := 0;
  reads[b.tag].beats := b.beats;
  reads[b.tag].first := b.first;
  reads[b.tag].doomed := b.doomed;

  for i: tag_t do
    if i + 1 < issue_count then
      issue[i] := issue[i + 1];
    endif;
  endfor;
  issue_count := issue_count - 1;
  undefine issue[issue_count];
endrule;

-- Return the next beat of any ID, OKAY or error, and land it

ruleset t: tag_t; err: boolean; younger: boolean do
  rule "r beat"
    reads[t].active & (err | !younger) & (!err | ids[t].queue = 0)
  ==>
  var e: id_entry_t;
  var s: slot_t;
  begin
    e := ids[t];
    if !e.outstanding | !e.armed | e.left = 0 then
      error "R beat for an ID that is not outstanding";
    endif;
    if (e.left = 1) != (reads[t].sent + 1 = reads[t].beats) then
      error "RLAST disagrees with the beat count";
    endif;

    -- Land at the next slot
    s := e.next;
    if !reserved[s] | owner_first[s] != reads[t].first then
      error "R beat lands in a slot its burst does not own";
    endif;
    if slots[s].filled then
      error "R beat lands in a filled slot";
    endif;
    slots[s].filled := true;
    slots[s].err := err;
    slots[s].first := reads[t].first;
    slots[s].beat := reads[t].sent;
    slots[s].tag := t;
    ids[t].next := (s + 1) % NUM_SLOTS;
    ids[t].left := e.left - 1;
    beat_count[e.queue] := beat_count[e.queue] - 1;

    reads[t].sent := reads[t].sent + 1;
    if reads[t].sent = reads[t].beats then
      undefine reads[t];
      reads[t].active := false;
    endif;

    -- Free the ID on its last beat
    if e.left = 1 then
      undefine ids[t];
      ids[t].outstanding := false;
      pool[pool_count] := t;
      pool_count := pool_count + 1;
      free_ids := free_ids + 1;
    endif;

    -- Fault the job of a live error beat
    if err & !e.dead then
      if !live[e.queue][e.job] | under_abort(e.queue, e.job) then
        error "live ID of a job that is not running";
      endif;
      fault_job(e.queue, e.job, younger);
    endif;
  endrule;
endruleset;

-- Release one slot at the head

rule "release"
  slots[head_slot].filled
==>
var r: record_t;
var drop: boolean;
begin
  -- Take the record at a burst's first slot
  if first_flag[head_slot] then
    if head_valid then
      error "new burst record before the last beat of the previous one";
    endif;
    head_valid := true;
    head_record := records[head_slot];
    head_first := head_slot;
    head_beat := 0;
    first_flag[head_slot] := false;
    undefine records[head_slot];
  elsif !head_valid then
    error "head slot outside any burst";
  endif;
  r := head_record;

  -- Check the beat identity
  if slots[head_slot].first != head_first | slots[head_slot].beat != head_beat then
    error "head slot holds another burst's beat";
  endif;

  -- Drop by error, generation or a live abort
  drop := slots[head_slot].err | r.gen != gen[r.queue][r.job]
          | under_abort(r.queue, r.job);
  if !drop & r.doomed then
    error "beat of an aborted job released";
  endif;
  if drop & !r.doomed then
    error "beat of a running job dropped";
  endif;

  -- Return the slot
  undefine slots[head_slot];
  slots[head_slot].filled := false;
  reserved[head_slot] := false;
  undefine owner_first[head_slot];
  undefine owner_queue[head_slot];
  slot_used := slot_used - 1;
  slot_count[r.queue] := slot_count[r.queue] - 1;
  fence[r.queue][r.job] := fence[r.queue][r.job] - 1;
  head_slot := (head_slot + 1) % NUM_SLOTS;

  -- Let go of the record after its last beat
  if head_beat + 1 = r.beats then
    head_valid := false;
    undefine head_record;
    undefine head_first;
    undefine head_beat;
  else
    head_beat := head_beat + 1;
  endif;
  clear_stale_flags();
endrule;

-- Release the abort once every unit has drained

ruleset q: queue_t do
  rule "abort release"
    (any_abort(q) | qstate[q] = RESETTING) & issue_drained(q) & return_drained(q)
  ==>
  begin
    for t: tag_t do
      if reads[t].active & reads[t].doomed & ids[t].queue = q then
        error "drained while an aborted burst is outstanding";
      endif;
    endfor;
    for j: job_t do
      if under_abort(q, j) then
        jobs[q][j] := false;
        live[q][j] := false;
      endif;
    endfor;
    if qstate[q] = RESETTING then
      qstate[q] := ACTIVE;
    endif;
    clear_stale_flags();
  endrule;

  rule "fault record"
    qstate[q] = ABORTING & !any_abort(q) & !any_live(q)
  ==>
  begin
    qstate[q] := FAULTED;
  endrule;

  rule "resume"
    qstate[q] = FAULTED
  ==>
  begin
    qstate[q] := ACTIVE;
  endrule;

  rule "queue reset"
    q = 0 & qstate[q] != RESETTING
  ==>
  begin
    reset_queue(q);
  endrule;
endruleset;

startstate
begin
  free_ids := NUM_TAGS;
  slot_tail := 0;
  slot_used := 0;
  issue_count := 0;
  fresh := 0;
  pool_count := 0;
  head_slot := 0;
  head_valid := false;
  undefine head_record;
  undefine head_first;
  undefine head_beat;
  for q: queue_t do
    qstate[q] := ACTIVE;
    slot_count[q] := 0;
    beat_count[q] := 0;
    for j: job_t do
      live[q][j] := false;
      jobs[q][j] := false;
      late_grant[q][j] := false;
      gen[q][j] := false;
      stale[q][j] := false;
      fence[q][j] := 0;
    endfor;
  endfor;
  for t: tag_t do
    undefine issue[t];
    undefine pool[t];
    undefine ids[t];
    ids[t].outstanding := false;
    undefine reads[t];
    reads[t].active := false;
  endfor;
  for s: slot_t do
    first_flag[s] := false;
    undefine records[s];
    undefine slots[s];
    slots[s].filled := false;
    reserved[s] := false;
    undefine owner_first[s];
    undefine owner_queue[s];
  endfor;
end;

-- Check the arbiter counts against the pool and the ring
invariant "free ID count"
  free_ids + unwritten_bursts() = NUM_TAGS - fresh + pool_count;

invariant "slot ring count"
  (head_slot + slot_used) % NUM_SLOTS = slot_tail;

invariant "queue slot counts"
  forall q: queue_t do
    slot_count[q] <= SLOT_CAP & slot_count[q] = slots_held(q)
  endforall;

-- Scenarios the run must reach
cover "dispatch waits on the fence"
  exists q: queue_t do exists j: job_t do
    qstate[q] = ACTIVE & !live[q][j] & !under_abort(q, j) & fence[q][j] > 0
  endexists endexists;

-- Everything eventually drains
liveness "ring empties"
  slot_used = 0 & issue_count = 0
  & forall q: queue_t do qstate[q] = ACTIVE | qstate[q] = FAULTED endforall;
