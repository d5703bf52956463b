# Return buffer proofs

The proofs check `hgm_return_buf` at `NUM_QUEUES` 2, `RB_SLOTS` 8 and
`NUM_TAGS` 4 (one run uses 4 slots and 2 IDs to reach further). The harness
`hgm_return_buf_formal` plays the gather issuer, the arbiter, the memory, the
consumer of `beat` and the fault manager. The checker `hgm_return_buf_chk` is
bound to the return buffer as in simulation and holds every property. Both
see the ports only, so the proofs do not depend on how the buffer is built.

You run every proof with `make formal`. Each proof prints
`PASS: formal_return_buf_<name>` or a `FAIL` line with the reason and the
log. You can run one by hand with `sby -f records.sby` in this directory
(set `TMPDIR=/tmp`).

## Environment

The first cycle is in reset and `rst_n` is free after that, so resets in
mid-traffic are covered (except in `records_long`).

| Role | Behaviour |
|------|-----------|
| Issuer | Writes one burst entry per cycle at most, on any ID of its free pool. The pool starts with every ID and gets an ID back on `free.tag_valid`. A request of up to 4 beats is one burst or two bursts written one after the other |
| Arbiter | Reserves the burst's slots at the ring tail while the ring has room, counting a `free.slot_valid` in its own cycle |
| AR | Any written ID whose AR has not been sent, at least one cycle after its entry |
| Memory | Any armed ID with beats left, in any order across IDs, with any response and one or two data bits. `m_gather_rlast` is correct, except in `unknown_id`, where the ID and `m_gather_rlast` are free |
| Consumer | `beat.ready` is free |
| Jobs | A job is dispatched into a job slot only while `abort.fence` of that slot is low and no abort of it is held. It may end at any time outside an abort |
| Aborts | `abort.jobs` rises only for a job slot that holds a job, `abort.flush` at any time. Both are held until the harness ends the queue's abort, which it may do only while `abort.drained[DRAIN_RETURN]` is high, the queue's `abort.jobs` and `abort.flush` have not changed since the cycle before, and the queue has no burst waiting for its AR. The report is a register, so a new abort shows in it one cycle late, as the fault manager allows for |

Unreset registers and RAM words start at zero, so Yosys can remove the data
bits that stay constant. Every slot and ID is written before the design or the
checker reads it.

## Properties

The checker keeps a shadow of the ID table, the slots and the released beats,
built from the ports. The landing events are checked 2 cycles after the R
handshake (`FREE_LAG`, `EVENT_LAG`, `ERROR_LAG`, `FAULT_LAG`). A slot counts
as passed in the cycle before its `free.slot_valid`.

| Group | Proof | Meaning |
|-------|-------|---------|
| `a_slot_*` | `slots` | A slot passes the head only once it is filled, in ring order, with its queue on `free.slot_valid`. The output path never holds more than 8 beats, and a stalled beat is held |
| `a_reuse_*` | `id_reuse` | An ID returns to the pool only after every beat of its burst has been accepted and has landed |
| `a_free_*` | `id_free` | `free.tag_valid` pulses exactly once per burst, 2 cycles after its last beat, with its ID |
| `a_record_*` | `records`, `records_long` | Every beat on `beat` is the next live record in ring order, with its data, `meta_t` and index. A record is live when it has no error beat, its job was not under abort when it passed the head, and no abort of its job slot began after it was written. No beat is offered after an abort of its job has ended. `abort.fence` is high exactly while the ring holds a slot of the job slot |
| `a_drain_*` | `drain` | `abort.drained[DRAIN_RETURN]` is low in the cycle after one in which the queue had a dead ID with beats to come or a released beat of a job under abort |
| `a_event_*` | `unknown_id` | `free.beat_valid` and `status.beat_event` follow every landed beat, `status.gather_id_error` every beat of an ID that is not outstanding and every wrong `m_gather_rlast`, and the fault follows every error beat of a live ID with its queue, job and row |
| `a_progress_*` | `progress` | While the consumer stalls at most 2 cycles and the head slot's beat comes within 3 cycles, a slot passes within 12 cycles and a released beat leaves within 6 |
| `a_write_*` | none | Checks of the issuer and the arbiter. The harness keeps to them, so they run only in simulation |

## Results

Every proof is a bounded model check from reset with smtbmc and bitwuzla, so
it shows that no property fails within its depth. None is proved for
unbounded time, because k-induction needs invariants on the buffer's own
registers, which these proofs do not read.

| Proof | Depth (cycles) | Result | Time |
|-------|----------------|--------|------|
| `slots.sby` | 14 | Pass | 61 s |
| `records.sby` | 14 | Pass | 260 s |
| `records_long.sby` (4 slots, 2 IDs, one-beat bursts, no reset) | 18 | Pass | 102 s |
| `id_reuse.sby` | 18 | Pass | 30 s |
| `id_free.sby` | 18 | Pass | 25 s |
| `unknown_id.sby` | 14 | Pass | 24 s |
| `progress.sby` | 14 | Pass | 28 s |
| `drain.sby` | 10 | Pass | 25 s |
| `cover.sby` | 20 | All 13 covers reached | 43 s |

The cover run reaches a full slot ring, a full ID pool, a slot and an ID
written again, a stray beat on a freed ID, an error fault, a released beat,
the end of an abort and a dispatch held by the fence. It also reaches, by
cycle 13, an abort that ends while records of its job are still in the ring,
a second abort or queue reset of the same job slot, and those records passing
the head after that abort has ended too. With one-bit generations this is the
case in which a stale record could look current. `records_long` reaches the
same case by cycle 13 at its own size and finds no such record released
within 18 cycles.

As a check that `records` reaches the generation drop, a copy of the checker
that ignores aborts begun after a record was written fails
`a_record_beat_match` at cycle 11. That copy still drops records with an error
beat or with an abort of their job held as they pass the head. Its
counterexample writes a record, holds an abort of its job slot for two
cycles, and lets the record pass the head after the abort has ended. The
buffer drops the record and the copy expects it.

The times are from one run on a machine busy with other jobs. The depths are
set so that each proof ends well inside the 600 s limit, and each further
cycle costs about twice the time of the one before.
