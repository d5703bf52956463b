# Slot share proofs

The proofs check `hgm_arb_slot_share` at `NUM_QUEUES` 4 and `RB_SLOTS` 64,
the sizes of the reduced build, with `WEIGHT_W` and `BEATS_W` as in `hgm_pkg`.
At this size a share has 10 bits (7 whole slots and 3 fraction bits) and the
module reads one queue per cycle and writes its new share 4 cycles later. The
harness `hgm_arb_slot_share_formal` drives every input of the module and
builds `weight_sum` from work and weights as the arbiter does, two cycles
late. It sees the ports of the module and its rotation counter `scan_queue`,
and it assumes the write lag of 4 cycles (`WRITE_LAG`), so you must change
that value if the module's pipeline changes. The step proof also reads the
read stage (`read_*`), the gap stage (`gap_valid`, `gap_share`) and
`next_share`.

You run every proof with `make formal`, which prints one `PASS` or `FAIL`
line for each `slot_share_<name>`. You can run one by hand with
`sby -f share.sby` in this directory (set `TMPDIR=/tmp`).

## Environment

The first cycle is in reset and `rst_n` is free after that.

| Input | Behaviour |
|-------|-----------|
| `weight` | Any value from 1 to 255 (a write of 0 stores 1), changing in any cycle. The share proofs take weights up to 3 |
| `work` | Any queues, changing in any cycle |
| `weight_sum` | The sum of the weights of the queues with work, two cycles after them (one cycle with `SUM_LAG` 0) |
| `largest` | Any request size, changing in any cycle |
| `slots_free` | Any count up to `RB_SLOTS` |
| `waiting` | Any queues waiting for an accumulator block |

## Properties

The module limits in a cycle in which `slots_free` is below `RB_SLOTS / 4`,
some queue waits for an accumulator block and every queue with work has a
share of at least two of its largest requests. It registers that flag and
then the limit, so the limit of cycle t follows the free slots, waiters and
shares of cycle t - 2, and the share and largest request of cycle t - 1. The exact share of queue q is `RB_SLOTS * WEIGHT[q] / W` in
slots, where `W` is the sum of the weights of the queues with work and
counts q itself. A share is exact when it equals that value rounded down to
an eighth of a slot.

| Assertion | Proof | Meaning |
|-----------|-------|---------|
| `a_limit_floor` | `limit` | After a limiting cycle the limit is at least the largest request of the cycle before, so no queue is stopped by its share |
| `a_limit_share` | `limit` | After a limiting cycle the limit is the share plus half the largest request, rounded down to a whole slot, or the largest request if that is more |
| `a_limit_closed` | `limit` | After a limiting cycle the limit is never all ones |
| `a_limit_open` | `limit` | The limit is all ones from the second cycle after limiting stops, and in the two cycles after reset |
| `a_visit_*` | `visits`, `visits_aligned` | The harness follows the rotation exactly, and counts the new shares whose read saw the whole sum: at least one in every 4 cycles from cycle `VISIT_FIRST` (9, or 7) after a change of work or weight, none before cycle 6 (4 with the sum in the same cycle) |
| `a_step_max` | `step` | A share read at most `RB_SLOTS` with a sum of at least its own weight is written back at most `RB_SLOTS` |
| `a_step_exact` | `step` | A share read exact is written back unchanged |
| `a_share_max` | `share`, `share_aligned` | No share exceeds `RB_SLOTS` |
| `a_share_halved` | `share`, `share_aligned` | After v counted visits a share is less than 2^(9 - v) eighths of a slot from exact |
| `a_share_settled` | `share`, `share_aligned` | A share is exact from cycle `SETTLE` (41, or 39 with the sum in the same cycle) after the last change of work or weight, and stays exact while they hold |

`SETTLE` is the first counted visit, at cycle 9 (7 with the sum in the same
cycle), and eight more, 4 cycles apart. A share starts at most `RB_SLOTS`
(512 eighths) from exact, and each visit halves the distance, so nine visits
are needed. With weights 1, 255, 255 and 1 and only the first three queues
at work, the share of queue 3 goes from 512 to 1 eighth and takes all nine,
so the bound cannot be lowered. The largest request and the free slots may
change while a share settles.

The share proofs take the `a_visit_*` assertions as assumptions. The visits
proofs prove them, for the same weight sum lag, without reading any share.

## Results

The limit proof uses `abc pdr`, the others k-induction with `smtbmc` and
bitwuzla (depth 12 for the visit count, 10 for the shares and 3 for one
step). A pass holds for unbounded time. The times are from one run on a
machine busy with other jobs.

| Proof | Weight sum | Result | Time |
|-------|------------|--------|------|
| `limit.sby` | Two cycles late | Pass | 8 s |
| `visits.sby` | Two cycles late | Pass | 16 s |
| `visits_aligned.sby` | Same cycle | Pass | 7 s |
| `step.sby` | Two cycles late | Pass | 14 s |
| `share.sby` | Two cycles late | Pass | 36 s |
| `share_aligned.sby` | Same cycle | Pass | 35 s |

The shares are exact and settle within `SETTLE` cycles when the weight sum is
taken in the same cycle as the work and weights. With the sum two cycles
late, a share can pass `RB_SLOTS`. When queue q gets work, or its weight is
raised, and the rotation reads q in that cycle or the next, `weight_sum`
does not yet hold the new weight of q. The module then divides by a sum
smaller than the weight of q and steps the share past `RB_SLOTS`. At full
size, queue 0 at `WEIGHT` 255 getting work while only queue 1 (`WEIGHT` 1)
has work moves its share from 510 to 1,022 slots for one rotation. Queue 0
alone with work at `WEIGHT` 1, written to 255, moves its share from 512
slots past the top bit to 0 for one rotation. The next read puts either
share back. The halving above starts from a share of at most `RB_SLOTS`, so
`share` does not establish the bound of 41 cycles either.

The share proofs take weights up to 3 only, because the solvers do not
close the induction step with larger products within the time limit
(weights up to 7 took 285 s in one run). The limit, visit and step proofs
take every weight, so for any weights a read whose sum counts its own weight
keeps the share within `RB_SLOTS`, and only the late sum lets it pass.
