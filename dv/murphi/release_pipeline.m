-- Return-buffer landing and release pipeline, cycle by cycle

const
  NUM_QUEUES: 2;
  NUM_TAGS: 2;
  NUM_SLOTS: 4;
  MAX_BEATS: 2;
  OUT_DEPTH: 3;

type
  queue_t: 0..NUM_QUEUES-1;
  tag_t: 0..NUM_TAGS-1;
  slot_t: 0..NUM_SLOTS-1;
  beats_t: 1..MAX_BEATS;
  count_t: 0..MAX_BEATS;
  beat_t: 0..MAX_BEATS-1;
  tag_count_t: 0..NUM_TAGS;
  slot_count_t: 0..NUM_SLOTS;
  out_index_t: 0..OUT_DEPTH-1;
  out_count_t: 0..OUT_DEPTH;
  path_count_t: 0..OUT_DEPTH+1;
  pending_t: 0..NUM_SLOTS;

  -- Beat contents as the checks see them
  beat_data_t: record
    tag: tag_t;
    beat: beat_t;
    doomed: boolean;
  end;

  -- A beat past the release decision
  path_data_t: record
    queue: queue_t;
    doomed: boolean;
  end;

  -- Registers of the design
  hw_t: record
    -- tag table
    tag_live: array [tag_t] of boolean;
    tag_queue: array [tag_t] of queue_t;
    tag_slot: array [tag_t] of slot_t;
    tag_beats: array [tag_t] of beats_t;
    tag_count: array [tag_t] of count_t;
    tag_dead: array [tag_t] of boolean;

    -- slot table and data RAM
    filled: array [slot_t] of boolean;
    err: array [slot_t] of boolean;
    data: array [slot_t] of beat_data_t;

    -- R input register
    in_valid: boolean;
    in_err: boolean;
    in_data: beat_data_t;

    -- release head
    head: slot_t;
    head_tag: tag_t;
    head_beat: beat_t;

    -- RAM read stage
    rd_valid: boolean;
    rd_tag: tag_t;
    rd_data: path_data_t;
    rd_slot_free: boolean;
    rd_tag_free: boolean;

    -- output FIFO
    out_data: array [out_index_t] of path_data_t;
    out_count: out_count_t;

    -- drain counters
    pending: array [queue_t] of pending_t;
    in_path: array [queue_t] of path_count_t;
  end;

  -- Arbiter, issuer and memory around the design
  env_t: record
    tag_tail: tag_t;
    tag_used: tag_count_t;
    slot_tail: slot_t;
    slot_used: slot_count_t;
    ar_tag: tag_t;
    ar_count: tag_count_t;
    mem_active: array [tag_t] of boolean;
    mem_sent: array [tag_t] of count_t;
    doomed: array [tag_t] of boolean;
    owner: array [slot_t] of tag_t;
    reserved: array [slot_t] of boolean;
    abort: boolean;
  end;

var
  hw: hw_t;
  env: env_t;

-- Only queue 0 is ever aborted, so queue 1 shows any interference

function abort_of(q: queue_t): boolean;
begin
  return q = 0 & env.abort;
end;

function drained(): boolean;
begin
  return !env.abort | (hw.pending[0] = 0 & hw.in_path[0] = 0);
end;

function issue_holds_aborted(): boolean;
var t: tag_t;
begin
  t := env.ar_tag;
  for i: tag_count_t do
    if i < env.ar_count then
      if hw.tag_queue[t] = 0 then
        return true;
      endif;
      t := (t + 1) % NUM_TAGS;
    endif;
  endfor;
  return false;
end;

-- One clock cycle. The inputs are a burst-table write (write_queue 0 means
-- none), an AR handshake, an R beat (r_tag NUM_TAGS means none), beat.ready
-- and a request to toggle the abort of queue 0

procedure cycle(write_queue: 0..NUM_QUEUES; write_beats: beats_t; do_ar: boolean;
                r_tag: 0..NUM_TAGS; r_err: boolean; ready: boolean;
                toggle_abort: boolean);
var o: hw_t;
var e: env_t;
var slot: slot_t;
var th: tag_t;
var drop: boolean;
var go: boolean;
var space: boolean;
var q: queue_t;
var d: beat_data_t;
var p: path_data_t;
var wq: queue_t;
var wt: tag_t;
begin
  o := hw;
  e := env;

  -- Release decision
  th := o.head_tag;
  drop := o.filled[o.head]
          & (o.err[o.head] | o.tag_dead[th] | abort_of(o.tag_queue[th]));
  space := o.out_count + (o.rd_valid ? 1 : 0) < OUT_DEPTH;
  go := o.filled[o.head] & (drop | space);
  hw.rd_valid := false;
  hw.rd_slot_free := false;
  hw.rd_tag_free := false;
  undefine hw.rd_tag;
  undefine hw.rd_data;
  if go then
    d := o.data[o.head];
    if d.tag != th | d.beat != o.head_beat then
      error "head slot holds another beat";
    endif;
    if !drop & e.doomed[th] then
      error "beat of an aborted job enters the release path";
    endif;
    hw.filled[o.head] := false;
    undefine hw.err[o.head];
    undefine hw.data[o.head];
    hw.head := (o.head + 1) % NUM_SLOTS;
    hw.rd_slot_free := true;
    if o.head_beat + 1 = o.tag_beats[th] then
      hw.head_beat := 0;
      hw.head_tag := (th + 1) % NUM_TAGS;
      hw.tag_live[th] := false;
      undefine hw.tag_queue[th];
      undefine hw.tag_slot[th];
      undefine hw.tag_beats[th];
      undefine hw.tag_count[th];
      undefine hw.tag_dead[th];
      env.doomed[th] := false;
      hw.rd_tag_free := true;
    else
      hw.head_beat := o.head_beat + 1;
    endif;
    if !drop then
      hw.rd_valid := true;
      hw.rd_tag := th;
      hw.rd_data.queue := o.tag_queue[th];
      hw.rd_data.doomed := d.doomed;
      hw.in_path[o.tag_queue[th]] := hw.in_path[o.tag_queue[th]] + 1;
    endif;
  endif;

  -- Output FIFO pop
  if o.out_count > 0 & ready then
    p := o.out_data[0];
    if p.doomed & !abort_of(p.queue) then
      error "beat of an aborted job released after the abort";
    endif;
    for i: out_index_t do
      if i + 1 < o.out_count then
        hw.out_data[i] := o.out_data[i + 1];
      endif;
    endfor;
    hw.out_count := hw.out_count - 1;
    undefine hw.out_data[hw.out_count];
    hw.in_path[p.queue] := hw.in_path[p.queue] - 1;
  endif;

  -- Output FIFO push from the RAM read stage
  if o.rd_valid then
    if hw.out_count = OUT_DEPTH then
      error "output FIFO overflow";
    endif;
    hw.out_data[hw.out_count] := o.rd_data;
    hw.out_count := hw.out_count + 1;
  endif;

  -- Free pulses reach the arbiter
  if o.rd_slot_free then
    env.slot_used := env.slot_used - 1;
    slot := (env.slot_tail + NUM_SLOTS - e.slot_used) % NUM_SLOTS;
    env.reserved[slot] := false;
    undefine env.owner[slot];
  endif;
  if o.rd_tag_free then
    env.tag_used := env.tag_used - 1;
  endif;

  -- Landing
  if o.in_valid then
    if !o.tag_live[o.in_data.tag] | o.tag_count[o.in_data.tag] >= o.tag_beats[o.in_data.tag] then
      error "known ID taken as unknown";
    endif;
    slot := (o.tag_slot[o.in_data.tag] + o.tag_count[o.in_data.tag]) % NUM_SLOTS;
    if !e.reserved[slot] | e.owner[slot] != o.in_data.tag then
      error "beat lands in a slot its tag does not own";
    endif;
    if o.filled[slot] then
      error "beat lands in a filled slot";
    endif;
    hw.filled[slot] := true;
    hw.err[slot] := o.in_err;
    hw.data[slot] := o.in_data;
    hw.tag_count[o.in_data.tag] := o.tag_count[o.in_data.tag] + 1;
    q := o.tag_queue[o.in_data.tag];
    hw.pending[q] := hw.pending[q] - 1;
  endif;

  -- Dead marks on live tags of aborted queues
  for t: tag_t do
    if o.tag_live[t] & hw.tag_live[t] & abort_of(o.tag_queue[t]) then
      hw.tag_dead[t] := true;
    endif;
  endfor;

  -- Burst table write
  if write_queue > 0 then
    wq := write_queue - 1;
    wt := e.tag_tail;
    if o.tag_live[wt] then
      error "burst table write to a live tag";
    endif;
    if o.rd_valid & o.rd_tag = wt then
      error "burst table write while the tag's metadata read is in flight";
    endif;
    hw.tag_live[wt] := true;
    hw.tag_queue[wt] := wq;
    hw.tag_slot[wt] := e.slot_tail;
    hw.tag_beats[wt] := write_beats;
    hw.tag_count[wt] := 0;
    hw.tag_dead[wt] := abort_of(wq);
    hw.pending[wq] := hw.pending[wq] + write_beats;
    env.doomed[wt] := abort_of(wq);
    slot := e.slot_tail;
    for i: count_t do
      if i < write_beats then
        if e.reserved[slot] then
          error "slot reserved twice";
        endif;
        env.reserved[slot] := true;
        env.owner[slot] := wt;
        slot := (slot + 1) % NUM_SLOTS;
      endif;
    endfor;
    env.slot_tail := slot;
    env.slot_used := env.slot_used + write_beats;
    env.tag_tail := (wt + 1) % NUM_TAGS;
    env.tag_used := env.tag_used + 1;
  endif;

  -- AR handshake a cycle or more after the write
  if do_ar then
    env.mem_active[e.ar_tag] := true;
    env.mem_sent[e.ar_tag] := 0;
    env.ar_tag := (e.ar_tag + 1) % NUM_TAGS;
    env.ar_count := env.ar_count - 1;
  endif;
  if write_queue > 0 then
    env.ar_count := env.ar_count + 1;
  endif;

  -- R beat into the input register
  hw.in_valid := false;
  undefine hw.in_err;
  undefine hw.in_data;
  if r_tag < NUM_TAGS then
    hw.in_valid := true;
    hw.in_err := r_err;
    hw.in_data.tag := r_tag;
    hw.in_data.beat := e.mem_sent[r_tag];
    hw.in_data.doomed := e.doomed[r_tag];
    env.mem_sent[r_tag] := e.mem_sent[r_tag] + 1;
    if e.mem_sent[r_tag] + 1 = o.tag_beats[r_tag] then
      env.mem_active[r_tag] := false;
      undefine env.mem_sent[r_tag];
    endif;
  endif;

  -- Abort of queue 0 rises, or falls once every unit has drained
  if toggle_abort & !e.abort then
    env.abort := true;
    for t: tag_t do
      if hw.tag_live[t] & hw.tag_queue[t] = 0 then
        env.doomed[t] := true;
      endif;
    endfor;
    if hw.in_valid & hw.tag_queue[hw.in_data.tag] = 0 then
      hw.in_data.doomed := true;
    endif;
    for s: slot_t do
      if hw.filled[s] & hw.tag_queue[hw.data[s].tag] = 0 then
        hw.data[s].doomed := true;
      endif;
    endfor;
    if hw.rd_valid & hw.rd_data.queue = 0 then
      hw.rd_data.doomed := true;
    endif;
    for i: out_index_t do
      if i < hw.out_count & hw.out_data[i].queue = 0 then
        hw.out_data[i].doomed := true;
      endif;
    endfor;
  elsif toggle_abort & e.abort then
    for t: tag_t do
      if e.mem_active[t] & e.doomed[t] then
        error "drained while an aborted burst is outstanding";
      endif;
    endfor;
    if o.in_valid & o.in_data.doomed then
      error "drained while an aborted beat is in the input register";
    endif;
    if o.rd_valid & o.rd_data.doomed then
      error "drained while an aborted beat is in the read stage";
    endif;
    for i: out_index_t do
      if i < o.out_count & o.out_data[i].doomed then
        error "drained while an aborted beat is in the output FIFO";
      endif;
    endfor;
    env.abort := false;
  endif;
end;

-- Legal inputs for one cycle

function can_write(write_queue: 0..NUM_QUEUES; write_beats: beats_t): boolean;
begin
  return write_queue = 0
       | (env.tag_used < NUM_TAGS & env.slot_used + write_beats <= NUM_SLOTS);
end;

function can_return(r_tag: 0..NUM_TAGS): boolean;
begin
  return r_tag = NUM_TAGS | env.mem_active[r_tag];
end;

function can_toggle(toggle_abort: boolean): boolean;
begin
  return !toggle_abort | !env.abort
       | (drained() & !issue_holds_aborted());
end;

ruleset write_queue: 0..NUM_QUEUES; write_beats: beats_t; do_ar: boolean;
        r_tag: 0..NUM_TAGS; r_err: boolean; ready: boolean;
        toggle_abort: boolean do
  rule "cycle"
    can_write(write_queue, write_beats) & (!do_ar | env.ar_count > 0)
    & can_return(r_tag) & can_toggle(toggle_abort)
    & (write_queue > 0 | write_beats = 1) & (r_tag < NUM_TAGS | !r_err)
  ==>
  begin
    cycle(write_queue, write_beats, do_ar, r_tag, r_err, ready, toggle_abort);
  endrule;
endruleset;

startstate
begin
  undefine hw;
  undefine env;
  for t: tag_t do
    hw.tag_live[t] := false;
    hw.tag_dead[t] := false;
    env.mem_active[t] := false;
    env.doomed[t] := false;
  endfor;
  for s: slot_t do
    hw.filled[s] := false;
    env.reserved[s] := false;
  endfor;
  hw.in_valid := false;
  hw.head := 0;
  hw.head_tag := 0;
  hw.head_beat := 0;
  hw.rd_valid := false;
  hw.rd_slot_free := false;
  hw.rd_tag_free := false;
  hw.out_count := 0;
  for q: queue_t do
    hw.pending[q] := 0;
    hw.in_path[q] := 0;
  endfor;
  env.tag_tail := 0;
  env.tag_used := 0;
  env.slot_tail := 0;
  env.slot_used := 0;
  env.ar_tag := 0;
  env.ar_count := 0;
  env.abort := false;
end;

-- Everything eventually drains
liveness "ring empties"
  env.tag_used = 0 & hw.out_count = 0 & !hw.rd_valid & !env.abort;
