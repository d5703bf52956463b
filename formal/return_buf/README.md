# Return buffer proofs

The proofs check `hgm_return_buf` at `RB_SLOTS` 8, `NUM_TAGS` 4 and
`NUM_QUEUES` 2. The wrapper `hgm_return_buf_formal` instantiates the return
buffer, writes the burst table from its own tag and slot rings, and keeps a
shadow of every slot: reserved or not, filled or not, its tag, its beat index in
the burst and whether it holds the last beat. Properties compare the design
with this shadow every cycle. The wrapper reads the design's internal signals
by hierarchical reference, so it needs no change to the RTL.

You run every proof with `make formal` once `formal/formal.mk` is included
from the Makefile. Each proof prints `PASS: formal_return_buf_<name>` or a
`FAIL` line with the reason and the log. You can run one proof by hand with
`sby -f slots.sby` in this directory (set `TMPDIR=/tmp`).

## Environment

The first cycle is in reset and `rst_n` is free after that, so resets in
mid-traffic are covered. R responses, `rlast`, `beat.ready`, the burst
metadata and the abort and flush inputs of both queues are free inputs.

| Input | Constraint |
|-------|------------|
| Burst table write | Next tag and next slot of the rings, at least one beat, never more slots or tags than the arbiter holds free |
| Arbiter free count | Written minus `free.slot_valid` and `free.tag_valid`, with a free pulse usable in its own cycle |
| AR handshake | Free, for the oldest written tag whose AR has not been accepted, at least one cycle after its write |
| R beat | Only for a tag whose AR was accepted in an earlier cycle and that has a beat still to arrive, in order within the tag (except in `unknown_id`) |
| R with an unknown ID (`unknown_id` only) | Any ID, including the tag being written in the same cycle and a written tag whose AR has not been accepted |

The free pulse is taken one cycle earlier than the arbiter takes it, so the
rings are reused as early as the interface allows.

## Properties

| Property | Meaning |
|----------|---------|
| `a_land_expected` | Every expected R beat lands, and nothing else does |
| `a_land_slot` | A beat lands at `slot + beats received` of its tag |
| `a_fill_once` | The landing slot is reserved for that tag and still empty |
| `a_filled_match` | The design's filled flags equal the shadow |
| `a_beat_event` | `free.beat_valid` follows every landed beat |
| `a_unknown_dropped` | An R with no outstanding beat for its ID does not land |
| `a_unknown_flagged` | `status.gather_id_error` pulses for exactly those beats |
| `a_release_filled` | The head leaves only a filled slot |
| `a_release_ring` | The head is the oldest reserved slot |
| `a_release_beat` | The head tag, beat index and burst end match the slot |
| `a_slot_event` | `free.slot_valid` follows every slot passing the head |
| `a_slot_free_released` | A freed slot has left the buffer |
| `a_write_slots_idle` | A write never reserves a reserved or filled slot |
| `a_out_room` | The output FIFO never overflows |
| `a_tag_live_match` | The live tags equal the tags with reserved slots |
| `a_tag_free_released` | `free.tag_valid` frees a tag whose last beat has left |
| `a_write_tag_idle` | A write never reuses a live tag |
| `a_tag_sent_match` | The design's sent flag of every live tag equals the shadow |
| `a_head_progress` | A filled head slot stalls at most one cycle with `beat.ready` high |
| `a_ring_progress` | While slots are reserved, the head moves within 6 cycles |

`a_ring_progress` counts a cycle only while the environment is fair: the
consumer holds `beat.ready` low for at most 2 consecutive cycles of
`beat.valid`, and the beat of the head slot arrives within 3 cycles of the
slot becoming the head. The property is therefore a bounded response under
those gaps and needs no assumption. The cover run reaches a wait of 5 cycles,
so the bound of 6 is tight, and it reaches the wait of one ready cycle of
`a_head_progress`. The `a_owned_*`, `a_head_match`, `a_*_held`,
`a_pend_match`, `a_out_credit`, `a_tag_sent_order`, `a_unsent_*` and `a_ring_*` assertions are invariants that
make the induction succeed. They are proved as well.

Each property is also written as concurrent SVA in `hgm_return_buf_chk`,
which runs in `make unit-return_buf` at 64 slots and 16 tags.

## Results

| Proof | Engine | Result | Time |
|-------|--------|--------|------|
| `slots.sby` | smtbmc bitwuzla, k-induction, base case depth 8 | Proved, unbounded | 73 s |
| `unknown_id.sby` | smtbmc bitwuzla, k-induction, base case depth 8 | Proved, unbounded | 83 s |
| `progress.sby` | smtbmc bitwuzla, k-induction, base case depth 8 | Proved, unbounded | 78 s |
| `cover.sby` | smtbmc bitwuzla, cover to depth 16 | All 10 covers reached | 38 s |

The times are from one run on a machine busy with other jobs. Each prove run
uses two solver processes (base case and induction). `abc pdr` did not converge
within 7 minutes on the slot properties, so the proofs use k-induction with the
invariants above.
