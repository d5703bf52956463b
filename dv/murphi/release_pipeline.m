-- Return-buffer landing and release pipeline, cycle by cycle

const
  NUM_TAGS: 2;
  NUM_SLOTS: 3;
  MAX_BEATS: 2;
  OUT_DEPTH: 2;
  DRAIN_WAIT: 2;

type
  queue_t: 0..1;
  tag_t: 0..NUM_TAGS-1;
  slot_t: 0..NUM_SLOTS-1;
  beats_t: 1..MAX_BEATS;
  beat_t: 0..MAX_BEATS-1;
  count_t: 0..MAX_BEATS;
  tag_count_t: 0..NUM_TAGS;
  slot_count_t: 0..NUM_SLOTS;
  out_index_t: 0..OUT_DEPTH-1;
  out_count_t: 0..OUT_DEPTH;
  age_t: 0..DRAIN_WAIT;

  -- Beat identity as the checks see it: first slot of its burst and position
  beat_data_t: record
    first: slot_t;
    beat: beat_t;
  end;

  -- Burst record at the first slot
  record_t: record
    queue: queue_t;
    beats: beats_t;
    gen: boolean;
    doomed: boolean;
  end;

  -- A released beat
  out_t: record
    queue: queue_t;
    doomed: boolean;
  end;

  -- Registers of the return buffer
  hw_t: record
    -- ID table
    id_outstanding: array [tag_t] of boolean;
    id_armed: array [tag_t] of boolean;
    id_next: array [tag_t] of slot_t;
    id_left: array [tag_t] of count_t;
    id_dead: array [tag_t] of boolean;
    id_queue: array [tag_t] of queue_t;

    -- R input register
    in_valid: boolean;
    in_tag: tag_t;
    in_data: beat_data_t;
    in_doomed: boolean;

    -- Landing register
    land_valid: boolean;
    land_slot: slot_t;
    land_last: boolean;
    land_queue: queue_t;
    land_data: beat_data_t;

    -- Slot flags, data RAM and record RAM
    filled: array [slot_t] of boolean;
    data: array [slot_t] of beat_data_t;
    first_flag: array [slot_t] of boolean;
    records: array [slot_t] of record_t;

    -- Job slot of queue 0
    gen: boolean;
    abort_seen: boolean;
    fence: slot_count_t;

    -- Release head and RAM read stage
    head: slot_t;
    rd_valid: boolean;
    rd_slot: slot_t;
    rd_first: boolean;
    rd_data: beat_data_t;
    rd_record: record_t;

    -- Record of the burst being released
    carried_valid: boolean;
    carried: record_t;
    carried_first: slot_t;
    carried_beat: beat_t;

    -- Output FIFO
    out_data: array [out_index_t] of out_t;
    out_count: out_count_t;
  end;

  -- Arbiter, issuer, memory and fault manager around the return buffer
  env_t: record
    slot_tail: slot_t;
    slot_used: slot_count_t;
    reserved: array [slot_t] of boolean;
    owner_first: array [slot_t] of slot_t;
    ar_tags: array [tag_t] of tag_t;
    ar_count: tag_count_t;
    mem_active: array [tag_t] of boolean;
    mem_sent: array [tag_t] of count_t;
    mem_beats: array [tag_t] of beats_t;
    mem_first: array [tag_t] of slot_t;
    mem_doomed: array [tag_t] of boolean;
    was_doomed: array [tag_t] of boolean;
    job_live: boolean;
    abort: boolean;
    age: age_t;
    late_grant: boolean;
  end;

var
  hw: hw_t;
  env: env_t;

-- Return-buffer outputs and environment conditions

function drained(): boolean;
begin
  for t: tag_t do
    if hw.id_outstanding[t] & hw.id_queue[t] = 0 & hw.id_dead[t] then
      return false;
    endif;
  endfor;
  for i: out_index_t do
    if i < hw.out_count & hw.out_data[i].queue = 0 then
      return false;
    endif;
  endfor;
  return true;
end;

function issue_drained(): boolean;
begin
  for i: tag_t do
    if i < env.ar_count & hw.id_queue[env.ar_tags[i]] = 0 then
      return false;
    endif;
  endfor;
  return !env.late_grant;
end;

function abort_of(q: queue_t): boolean;
begin
  return q = 0 & env.abort;
end;

function gen_of(q: queue_t; g: boolean): boolean;
begin
  return q = 0 & g;
end;

-- Mark everything of queue 0 as aborted (ghost)

procedure mark_aborted();
begin
  for t: tag_t do
    if hw.id_outstanding[t] & hw.id_queue[t] = 0
       & (env.mem_active[t] | !hw.id_armed[t]) then
      env.mem_doomed[t] := true;
    endif;
  endfor;
  if hw.in_valid & hw.id_queue[hw.in_tag] = 0 then
    hw.in_doomed := true;
  endif;
  for s: slot_t do
    if hw.first_flag[s] & hw.records[s].queue = 0 then
      hw.records[s].doomed := true;
    endif;
  endfor;
  if hw.rd_valid & hw.rd_first & hw.rd_record.queue = 0 then
    hw.rd_record.doomed := true;
  endif;
  if hw.carried_valid & hw.carried.queue = 0 then
    hw.carried.doomed := true;
  endif;
  for i: out_index_t do
    if i < hw.out_count & hw.out_data[i].queue = 0 then
      hw.out_data[i].doomed := true;
    endif;
  endfor;
end;

-- One clock cycle. The inputs are a burst entry (write_queue 1 or 2 writes
-- for queue 0 or 1, 3 drops the grant held at the abort), an AR handshake,
-- an R beat (r_tag NUM_TAGS means none), beat.ready, a change of the abort
-- of queue 0 and a dispatch into its job slot

procedure cycle(write_queue: 0..3; write_beats: beats_t; write_tag: tag_t;
                do_ar: boolean; r_tag: 0..NUM_TAGS; ready: boolean;
                toggle_abort: boolean; dispatch: boolean);
var o: hw_t;
var e: env_t;
var a: boolean;
var rise: boolean;
var r: record_t;
var drop: boolean;
var push: boolean;
var first: slot_t;
var position: beat_t;
var p: out_t;
var slot: slot_t;
var t: tag_t;
var q: queue_t;
begin
  o := hw;
  e := env;
  a := e.abort;
  rise := a & !o.abort_seen;

  -- Advance the generation in the first cycle of the abort
  hw.abort_seen := a;
  if rise then
    hw.gen := !o.gen;
  endif;
  cover "abort rises as a last beat updates the ID table"
    rise & o.in_valid & o.id_queue[o.in_tag] = 0 & o.id_left[o.in_tag] = 1;
  cover "abort rises as a last beat is written to its slot"
    rise & o.land_valid & o.land_queue = 0 & o.land_last;
  cover "abort rises between a burst entry and its AR"
    rise & exists i: tag_t do i < e.ar_count & o.id_queue[e.ar_tags[i]] = 0 endexists;

  -- Pass a filled head slot while the output path has room
  hw.rd_valid := false;
  undefine hw.rd_slot;
  undefine hw.rd_first;
  undefine hw.rd_data;
  undefine hw.rd_record;
  if o.filled[o.head] & o.out_count + (o.rd_valid ? 1 : 0) < OUT_DEPTH then
    hw.rd_valid := true;
    hw.rd_slot := o.head;
    hw.rd_first := o.first_flag[o.head];
    hw.rd_data := o.data[o.head];
    if o.first_flag[o.head] then
      hw.rd_record := o.records[o.head];
    endif;
    hw.filled[o.head] := false;
    hw.first_flag[o.head] := false;
    undefine hw.data[o.head];
    undefine hw.records[o.head];
    hw.head := (o.head + 1) % NUM_SLOTS;
  endif;

  -- Take the record and decide in the read stage
  push := false;
  if o.rd_valid then
    if o.rd_first then
      if o.carried_valid then
        error "new burst record before the last beat of the previous one";
      endif;
      r := o.rd_record;
      first := o.rd_slot;
      position := 0;
    elsif o.carried_valid then
      r := o.carried;
      first := o.carried_first;
      position := o.carried_beat;
    else
      error "slot outside any burst reached the read stage";
    endif;
    if o.rd_data.first != first | o.rd_data.beat != position then
      error "head slot holds another burst's beat";
    endif;

    drop := r.gen != gen_of(r.queue, o.gen) | abort_of(r.queue);
    push := !drop;
    if !drop & r.doomed then
      error "beat of an aborted job released";
    endif;
    if drop & !r.doomed then
      error "beat of a running job dropped";
    endif;

    -- Carry the record to the next slot of the burst
    if position + 1 = r.beats then
      hw.carried_valid := false;
      undefine hw.carried;
      undefine hw.carried_first;
      undefine hw.carried_beat;
    else
      hw.carried_valid := true;
      hw.carried := r;
      hw.carried_first := first;
      hw.carried_beat := position + 1;
    endif;

    -- Return the slot and lower the fence
    if o.rd_slot != (e.slot_tail + NUM_SLOTS - e.slot_used) % NUM_SLOTS then
      error "slot returned out of ring order";
    endif;
    env.slot_used := env.slot_used - 1;
    env.reserved[o.rd_slot] := false;
    undefine env.owner_first[o.rd_slot];
    if r.queue = 0 then
      hw.fence := hw.fence - 1;
    endif;
  endif;

  -- Pop the output FIFO
  if o.out_count > 0 & ready then
    p := o.out_data[0];
    if p.doomed & !abort_of(p.queue) then
      error "beat of an aborted job offered after the abort";
    endif;
    for i: out_index_t do
      if i + 1 < o.out_count then
        hw.out_data[i] := o.out_data[i + 1];
      endif;
    endfor;
    hw.out_count := hw.out_count - 1;
    undefine hw.out_data[hw.out_count];
  endif;

  -- Push a released beat
  if push then
    if hw.out_count = OUT_DEPTH then
      error "output FIFO overflow";
    endif;
    hw.out_data[hw.out_count].queue := r.queue;
    hw.out_data[hw.out_count].doomed := r.doomed;
    hw.out_count := hw.out_count + 1;
  endif;

  -- Write the slot from the landing register
  hw.land_valid := false;
  undefine hw.land_slot;
  undefine hw.land_last;
  undefine hw.land_queue;
  undefine hw.land_data;
  if o.land_valid then
    slot := o.land_slot;
    if !e.reserved[slot] | e.owner_first[slot] != o.land_data.first then
      error "beat lands in a slot its burst does not own";
    endif;
    if o.filled[slot] | (o.rd_valid & o.rd_slot = slot) then
      error "beat lands in a filled slot";
    endif;
    hw.filled[slot] := true;
    hw.data[slot] := o.land_data;
  endif;

  -- Read and update the ID table for the registered beat
  undefine hw.in_tag;
  undefine hw.in_data;
  undefine hw.in_doomed;
  if o.in_valid then
    t := o.in_tag;
    if !o.id_outstanding[t] | !o.id_armed[t] | o.id_left[t] = 0 then
      error "R beat for an ID that is not outstanding";
    endif;
    hw.land_valid := true;
    hw.land_slot := o.id_next[t];
    hw.land_last := o.id_left[t] = 1;
    hw.land_queue := o.id_queue[t];
    hw.land_data := o.in_data;
    hw.id_next[t] := (o.id_next[t] + 1) % NUM_SLOTS;
    hw.id_left[t] := o.id_left[t] - 1;

    -- Free the ID on its last beat
    if o.id_left[t] = 1 then
      env.was_doomed[t] := o.in_doomed;
      hw.id_outstanding[t] := false;
      undefine hw.id_armed[t];
      undefine hw.id_next[t];
      undefine hw.id_left[t];
      undefine hw.id_dead[t];
      undefine hw.id_queue[t];
    endif;
  endif;

  -- Mark outstanding IDs of the aborted job dead
  for u: tag_t do
    if hw.id_outstanding[u] & hw.id_queue[u] = 0 & a then
      hw.id_dead[u] := true;
    endif;
  endfor;

  -- Drop the grant held when the abort began
  if write_queue = 3 then
    env.late_grant := false;
  endif;

  -- Write the burst entry into the ID table and the record RAM
  if write_queue = 1 | write_queue = 2 then
    q := write_queue - 1;
    t := write_tag;
    if e.mem_active[t] | (o.in_valid & o.in_tag = t) then
      error "ID reused while a beat of its previous burst can still land";
    endif;
    if o.first_flag[e.slot_tail] then
      error "burst record overwritten before release";
    endif;
    cover "resumed job takes the ID of an aborted burst"
      q = 0 & !a & e.was_doomed[t];
    hw.id_outstanding[t] := true;
    hw.id_armed[t] := false;
    hw.id_next[t] := e.slot_tail;
    hw.id_left[t] := write_beats;
    hw.id_dead[t] := abort_of(q);
    hw.id_queue[t] := q;
    hw.first_flag[e.slot_tail] := true;
    hw.records[e.slot_tail].queue := q;
    hw.records[e.slot_tail].beats := write_beats;
    hw.records[e.slot_tail].gen := abort_of(q) ? !gen_of(q, hw.gen) : gen_of(q, hw.gen);
    hw.records[e.slot_tail].doomed := abort_of(q);
    env.was_doomed[t] := false;
    if q = 0 then
      hw.fence := hw.fence + write_beats;
    endif;

    -- Reserve the slots
    slot := e.slot_tail;
    for k: count_t do
      if k < write_beats then
        if env.reserved[slot] then
          error "slot reserved twice";
        endif;
        env.reserved[slot] := true;
        env.owner_first[slot] := e.slot_tail;
        slot := (slot + 1) % NUM_SLOTS;
      endif;
    endfor;
    env.slot_tail := slot;
    env.slot_used := env.slot_used + write_beats;
    env.mem_beats[t] := write_beats;
    env.mem_first[t] := e.slot_tail;
    env.mem_doomed[t] := abort_of(q);
    if q = 0 & a then
      env.late_grant := false;
    endif;
  endif;

  -- Arm the ID at the AR handshake of the oldest written burst
  if do_ar then
    t := e.ar_tags[0];
    hw.id_armed[t] := true;
    env.mem_active[t] := true;
    env.mem_sent[t] := 0;
    for i: tag_t do
      if i + 1 < e.ar_count then
        env.ar_tags[i] := e.ar_tags[i + 1];
      endif;
    endfor;
    env.ar_count := e.ar_count - 1;
    undefine env.ar_tags[env.ar_count];
  endif;
  if write_queue = 1 | write_queue = 2 then
    env.ar_tags[env.ar_count] := write_tag;
    env.ar_count := env.ar_count + 1;
  endif;

  -- Register the R beat
  hw.in_valid := false;
  if r_tag < NUM_TAGS then
    t := r_tag;
    hw.in_valid := true;
    hw.in_tag := t;
    hw.in_data.first := e.mem_first[t];
    hw.in_data.beat := e.mem_sent[t];
    hw.in_doomed := e.mem_doomed[t];
    env.mem_sent[t] := e.mem_sent[t] + 1;
    if e.mem_sent[t] + 1 = e.mem_beats[t] then
      env.mem_active[t] := false;
      undefine env.mem_sent[t];
      undefine env.mem_beats[t];
      undefine env.mem_first[t];
      env.mem_doomed[t] := false;
    endif;
  endif;

  -- Raise the abort of queue 0, or end it once drained
  if a & e.age < DRAIN_WAIT then
    env.age := e.age + 1;
  endif;
  if toggle_abort & !a then
    env.abort := true;
    env.age := 0;
    env.late_grant := true;
    mark_aborted();
  elsif toggle_abort & a then
    for u: tag_t do
      if e.mem_active[u] & e.mem_doomed[u] then
        error "drained while an aborted burst is outstanding";
      endif;
    endfor;
    if o.in_valid & o.in_doomed then
      error "drained while an aborted beat is in the input register";
    endif;
    for i: out_index_t do
      if i < o.out_count & o.out_data[i].doomed then
        error "drained while an aborted beat is in the output FIFO";
      endif;
    endfor;
    env.abort := false;
    env.job_live := false;
    undefine env.age;
  endif;

  -- Dispatch a job into the job slot
  if dispatch then
    env.job_live := true;
  endif;
end;

-- Legal inputs for one cycle

function can_write(write_queue: 0..3; write_beats: beats_t; write_tag: tag_t): boolean;
begin
  if write_queue = 0 | write_queue = 3 then
    return write_beats = 1 & write_tag = 0 & (write_queue = 0 | env.late_grant);
  endif;
  return !hw.id_outstanding[write_tag]
       & env.slot_used + write_beats <= NUM_SLOTS
       & (write_queue = 2
          | (env.job_live & !env.abort) | env.late_grant)
       & (write_queue = 1 | write_beats = 1);
end;

function can_toggle(toggle_abort: boolean): boolean;
begin
  return !toggle_abort
       | (!env.abort & env.job_live)
       | (env.abort & env.age = DRAIN_WAIT & drained() & issue_drained());
end;

function can_dispatch(dispatch: boolean): boolean;
begin
  return !dispatch | (!env.job_live & !env.abort & hw.fence = 0);
end;

-- Number the inputs: write 0 is none and 1 drops the held grant, then queue,
-- beats and ID follow. Control 0 is none, 1 toggles the abort, 2 dispatches

ruleset write: 0..2 + 2 * MAX_BEATS * NUM_TAGS - 1; r_tag: 0..NUM_TAGS;
        control: 0..2; do_ar: boolean; ready: boolean do
  alias
    write_queue: (write < 2 ? (write = 1 ? 3 : 0) : (write - 2) / (MAX_BEATS * NUM_TAGS) + 1);
    write_beats: (write < 2 ? 1 : ((write - 2) / NUM_TAGS) % MAX_BEATS + 1);
    write_tag: (write < 2 ? 0 : (write - 2) % NUM_TAGS)
  do
  rule "cycle"
    can_write(write_queue, write_beats, write_tag)
    & (!do_ar | env.ar_count > 0)
    & (r_tag = NUM_TAGS | env.mem_active[r_tag])
    & can_toggle(control = 1) & can_dispatch(control = 2)
  ==>
  begin
    cover "dispatch waits on the fence"
      !env.job_live & !env.abort & hw.fence > 0;
    cycle(write_queue, write_beats, write_tag, do_ar, r_tag, ready,
          control = 1, control = 2);
  endrule;
  endalias;
endruleset;

startstate
begin
  undefine hw;
  undefine env;
  for t: tag_t do
    hw.id_outstanding[t] := false;
    env.mem_active[t] := false;
    env.mem_doomed[t] := false;
    env.was_doomed[t] := false;
  endfor;
  for s: slot_t do
    hw.filled[s] := false;
    hw.first_flag[s] := false;
    env.reserved[s] := false;
  endfor;
  hw.in_valid := false;
  hw.land_valid := false;
  hw.gen := false;
  hw.abort_seen := false;
  hw.fence := 0;
  hw.head := 0;
  hw.rd_valid := false;
  hw.carried_valid := false;
  hw.out_count := 0;
  env.slot_tail := 0;
  env.slot_used := 0;
  env.ar_count := 0;
  env.job_live := false;
  env.abort := false;
  env.late_grant := false;
end;
