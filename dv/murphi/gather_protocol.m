-- Gather, return and abort protocol

const
  NUM_QUEUES: 2;
  NUM_TAGS: 2;
  NUM_SLOTS: 4;
  MAX_BEATS: 2;

type
  queue_t: 0..NUM_QUEUES-1;
  tag_t: 0..NUM_TAGS-1;
  slot_t: 0..NUM_SLOTS-1;
  beats_t: 1..MAX_BEATS;
  count_t: 0..MAX_BEATS;
  tag_count_t: 0..NUM_TAGS;
  slot_count_t: 0..NUM_SLOTS;
  qstate_t: enum { ACTIVE, ABORTING, FAULTED, RESETTING };

  -- Granted burst on its way through the issuer
  grant_t: record
    queue: queue_t;
    tag: tag_t;
    slot: slot_t;
    beats: beats_t;
    doomed: boolean;
  end;

  -- Burst table entry and received count in the return buffer
  burst_t: record
    live: boolean;
    queue: queue_t;
    slot: slot_t;
    beats: beats_t;
    received: count_t;
    dead: boolean;
  end;

  -- Return-buffer slot with its data as a (tag, beat) pair
  slot_entry_t: record
    filled: boolean;
    err: boolean;
    tag: tag_t;
    beat: count_t;
    doomed: boolean;
  end;

  -- Memory side of one AXI ID
  read_t: record
    active: boolean;
    sent: count_t;
    beats: beats_t;
    doomed: boolean;
  end;

var
  -- Arbiter rings
  tag_tail: tag_t;
  tag_used: tag_count_t;
  slot_tail: slot_t;
  slot_used: slot_count_t;
  late_grant: array [queue_t] of boolean;

  -- Issuer, in grant order; entries below written have their table entry
  issue_queue: array [tag_t] of grant_t;
  issue_count: tag_count_t;
  issue_written: tag_count_t;

  -- Return buffer
  burst_table: array [tag_t] of burst_t;
  slots: array [slot_t] of slot_entry_t;
  head_slot: slot_t;
  head_tag: tag_t;
  head_beat: count_t;

  -- Memory
  reads: array [tag_t] of read_t;

  -- Fault manager
  qstate: array [queue_t] of qstate_t;

  -- Ghost owners of the reserved slots
  slot_owner: array [slot_t] of tag_t;
  slot_reserved: array [slot_t] of boolean;

-- Derived conditions

function return_drained(q: queue_t): boolean;
begin
  for t: tag_t do
    if burst_table[t].live & burst_table[t].queue = q
       & burst_table[t].received < burst_table[t].beats then
      return false;
    endif;
  endfor;
  return true;
end;

function issue_drained(q: queue_t): boolean;
begin
  for i: tag_t do
    if i < issue_count & issue_queue[i].queue = q then
      return false;
    endif;
  endfor;
  return true;
end;

function aborting(q: queue_t): boolean;
begin
  return qstate[q] = ABORTING | qstate[q] = RESETTING;
end;

-- Abort every job of a queue

procedure start_abort(q: queue_t; next: qstate_t);
begin
  qstate[q] := next;
  late_grant[q] := true;

  -- Mark the queue's live tags dead
  for t: tag_t do
    if burst_table[t].live & burst_table[t].queue = q then
      burst_table[t].dead := true;
    endif;
    if reads[t].active & burst_table[t].queue = q then
      reads[t].doomed := true;
    endif;
  endfor;

  -- Ghost marks on everything the queue still holds
  for i: tag_t do
    if i < issue_count & issue_queue[i].queue = q then
      issue_queue[i].doomed := true;
      reads[issue_queue[i].tag].doomed := true;
    endif;
  endfor;
  for s: slot_t do
    if slot_reserved[s] & burst_table[slot_owner[s]].live
       & burst_table[slot_owner[s]].queue = q then
      slots[s].doomed := true;
    endif;
  endfor;
end;

procedure pop_issue();
begin
  for i: tag_t do
    if i + 1 < issue_count then
      issue_queue[i] := issue_queue[i + 1];
    endif;
  endfor;
  issue_count := issue_count - 1;
  undefine issue_queue[issue_count];
end;

-- Arbiter grant, also one late grant while the abort is held

ruleset q: queue_t; b: beats_t do
  rule "grant"
    (qstate[q] = ACTIVE | (aborting(q) & late_grant[q]))
    & tag_used < NUM_TAGS & slot_used + b <= NUM_SLOTS
  ==>
  var s: slot_t;
  begin
    if aborting(q) then
      late_grant[q] := false;
    endif;
    issue_queue[issue_count].queue := q;
    issue_queue[issue_count].tag := tag_tail;
    issue_queue[issue_count].slot := slot_tail;
    issue_queue[issue_count].beats := b;
    issue_queue[issue_count].doomed := aborting(q);
    reads[tag_tail].doomed := aborting(q);
    issue_count := issue_count + 1;

    -- Reserve the slots
    s := slot_tail;
    for i: count_t do
      if i < b then
        if slot_reserved[s] then
          error "slot reserved twice";
        endif;
        slot_reserved[s] := true;
        slot_owner[s] := tag_tail;
        slots[s].doomed := aborting(q);
        s := (s + 1) % NUM_SLOTS;
      endif;
    endfor;
    slot_tail := s;
    slot_used := slot_used + b;
    tag_tail := (tag_tail + 1) % NUM_TAGS;
    tag_used := tag_used + 1;
  endrule;
endruleset;

-- The arbiter drops a held grant of an aborted queue

ruleset q: queue_t do
  rule "drop held grant"
    aborting(q) & late_grant[q]
  ==>
  begin
    late_grant[q] := false;
  endrule;
endruleset;

-- Issuer writes the burst table

rule "burst table write"
  issue_written < issue_count
==>
var g: grant_t;
begin
  g := issue_queue[issue_written];
  if burst_table[g.tag].live then
    error "burst table entry written while its tag is live";
  endif;
  burst_table[g.tag].live := true;
  burst_table[g.tag].queue := g.queue;
  burst_table[g.tag].slot := g.slot;
  burst_table[g.tag].beats := g.beats;
  burst_table[g.tag].received := 0;
  burst_table[g.tag].dead := aborting(g.queue);
  issue_written := issue_written + 1;
endrule;

-- AR handshake

rule "ar"
  issue_written > 0
==>
var g: grant_t;
begin
  g := issue_queue[0];
  if reads[g.tag].active then
    error "AR for an ID that is still outstanding";
  endif;
  reads[g.tag].active := true;
  reads[g.tag].sent := 0;
  reads[g.tag].beats := g.beats;
  reads[g.tag].doomed := g.doomed;
  pop_issue();
  issue_written := issue_written - 1;
endrule;

-- Memory returns the next beat of any ID, OKAY or error

ruleset t: tag_t; err: boolean do
  rule "r beat"
    reads[t].active
  ==>
  var s: slot_t;
  var e: burst_t;
  begin
    e := burst_table[t];
    if !e.live | e.received >= e.beats then
      error "R beat for an ID with no outstanding beat";
    endif;
    s := (e.slot + e.received) % NUM_SLOTS;
    if !slot_reserved[s] | slot_owner[s] != t then
      error "R beat lands in a slot its tag does not own";
    endif;
    if slots[s].filled then
      error "R beat lands in a filled slot";
    endif;
    slots[s].filled := true;
    slots[s].err := err;
    slots[s].tag := t;
    slots[s].beat := reads[t].sent;
    burst_table[t].received := e.received + 1;

    reads[t].sent := reads[t].sent + 1;
    if reads[t].sent = reads[t].beats then
      undefine reads[t];
      reads[t].active := false;
      reads[t].doomed := false;
    endif;

    -- Error beat faults its queue
    if err & !e.dead & qstate[e.queue] = ACTIVE then
      start_abort(e.queue, ABORTING);
    endif;
  endrule;
endruleset;

-- Release in ring order

rule "release"
  slots[head_slot].filled
==>
var e: burst_t;
var drop: boolean;
begin
  e := burst_table[head_tag];
  if !e.live then
    error "head slot filled but its tag is not live";
  endif;
  if slots[head_slot].tag != head_tag | slots[head_slot].beat != head_beat then
    error "head slot holds another tag's beat";
  endif;
  drop := slots[head_slot].err | e.dead;
  if !drop & slots[head_slot].doomed then
    error "beat of an aborted job released downstream";
  endif;

  -- Free the slot
  undefine slots[head_slot];
  slots[head_slot].filled := false;
  slots[head_slot].doomed := false;
  slot_reserved[head_slot] := false;
  undefine slot_owner[head_slot];
  slot_used := slot_used - 1;
  head_slot := (head_slot + 1) % NUM_SLOTS;

  -- Free the tag after the burst's last beat
  head_beat := head_beat + 1;
  if head_beat = e.beats then
    head_beat := 0;
    undefine burst_table[head_tag];
    burst_table[head_tag].live := false;
    head_tag := (head_tag + 1) % NUM_TAGS;
    tag_used := tag_used - 1;
  endif;
endrule;

-- Abort release once every unit has drained

ruleset q: queue_t do
  rule "abort release"
    aborting(q) & !late_grant[q] & issue_drained(q) & return_drained(q)
  ==>
  begin
    for t: tag_t do
      if reads[t].active & reads[t].doomed & burst_table[t].queue = q then
        error "drained while an aborted burst is outstanding";
      endif;
    endfor;
    if qstate[q] = ABORTING then
      qstate[q] := FAULTED;
    else
      qstate[q] := ACTIVE;
    endif;
  endrule;

  rule "resume"
    qstate[q] = FAULTED
  ==>
  begin
    qstate[q] := ACTIVE;
  endrule;

  rule "queue reset"
    qstate[q] = ACTIVE | qstate[q] = FAULTED
  ==>
  begin
    start_abort(q, RESETTING);
  endrule;
endruleset;

startstate
begin
  tag_tail := 0;
  tag_used := 0;
  slot_tail := 0;
  slot_used := 0;
  issue_count := 0;
  issue_written := 0;
  head_slot := 0;
  head_tag := 0;
  head_beat := 0;
  for q: queue_t do
    late_grant[q] := false;
    qstate[q] := ACTIVE;
  endfor;
  for t: tag_t do
    undefine issue_queue[t];
    undefine burst_table[t];
    burst_table[t].live := false;
    undefine reads[t];
    reads[t].active := false;
    reads[t].doomed := false;
  endfor;
  for s: slot_t do
    undefine slots[s];
    slots[s].filled := false;
    slots[s].doomed := false;
    slot_reserved[s] := false;
    undefine slot_owner[s];
  endfor;
end;

-- Ring bookkeeping agrees between arbiter and return buffer
invariant "tag ring count"
  (head_tag + tag_used) % NUM_TAGS = tag_tail;

invariant "slot ring count"
  (head_slot + slot_used) % NUM_SLOTS = slot_tail;

-- Everything eventually drains
liveness "ring empties"
  tag_used = 0 & slot_used = 0 & issue_count = 0;
