Fair arbiter
~~~~~~~~~~~~

``hgm_fair_arb`` decides which request goes to the gather issuer next and hands
it the resources it needs: a run of return-buffer slots, one gather ID per
burst and, for the first request of a row slice, an accumulator block. The
arbiter only counts the gather IDs. The gather issuer takes the IDs themselves
from its own pool. The arbiter grants at most one request per cycle and can
grant in every cycle. It is built from nine sub-modules:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Contents
   * - ``hgm_arb_offer``
     - Offer register pair of one (queue, stream), with kill marks
   * - ``hgm_arb_drr``
     - Deficit counters, round-robin pointer, stream rotation and the grant
   * - ``hgm_arb_acc_alloc``
     - Free bitmap, per-class candidates, owner RAMs and abort sweep
   * - ``hgm_arb_block_search``
     - Two-stage search for one size class of the shared space
   * - ``hgm_arb_share``
     - Shared vectors held per queue, the weight sum and the under-share flags
   * - ``hgm_arb_slot_share``
     - Slot share and slot limit of every queue
   * - ``hgm_arb_waiters``
     - Waiters for shared accumulator space by age, their eligibility and the
       first waiter
   * - ``hgm_arb_claim``
     - Search and hold of the first waiter's claim
   * - ``hgm_arb_credit_scan``
     - Credit and deficit limit of every queue, with marks for changed
       weights and quanta

Offer registers and payload RAM
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A request is split in two. The offer (``offer_t``, 23 bits) holds what
arbitration reads: job slot, empty, first, last, beats, bursts, block class,
``write_beats`` and a payload slot. The payload (``payload_t``, 142 bits) holds
what only the gather issuer reads: row, slice, row nonzero count, column,
weight and ``addr_low``. Offers wait in registers. Payloads wait in one RAM
behind ``hgm_ram_1r1w`` with ``PAYLOAD_SLOTS`` (4) entries per (queue, stream),
256 entries at full size, addressed by ``{queue, stream, slot}``.

The CSR streamer pushes offers into an offer register queue per (queue,
stream) at index ``queue * STREAMS + stream`` of ``req_if``. Each queue is
``OFFER_ENTRIES`` (3) entries deep, one more than ``OFFER_DEPTH`` (2), because
``take`` and ``drop`` reach the streamer a cycle after the entry leaves. The
oldest entry always sits in the head register, so arbitration reads flops
without a select. The streamer drives ``push`` and ``offer`` from flops and
never has more than ``OFFER_ENTRIES`` entries of a stream whose ``take`` or
``drop`` it has not yet seen. The payload of each request is written through a single write port,
one request per cycle, as the streamer's refill pipeline produces them:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Signal
     - Meaning
   * - ``payload_valid``
     - Write ``payload`` into entry (``payload_index``, ``payload_slot``)
   * - ``payload_index``
     - Offer index, ``queue * STREAMS + stream``
   * - ``payload_slot``
     - Slot of the stream, the same value that the offer will carry
   * - ``payload``
     - Row, slice, row nonzero count, column, weight and ``addr_low``

The streamer must write a payload no later than the cycle its offer is pushed,
and must not write that slot again before the cycle after the offer is taken
or dropped. Each stream allocates its own slots from a mask of the slots that
its staged and pushed requests hold, so a request dropped out of order (an
aborted job in staging, a flushed queue, a drop in the arbiter) frees its slot
without disturbing the others. A stream holds at most ``STREAM_DEPTH`` (4)
requests in its refill pipeline, staging and offer registers together, each
counted until its ``take`` or ``drop`` arrives, so a fill always finds a free
slot.

The arbiter answers offers with one-cycle pulses on the same index. Both are
driven from flops, one cycle after the arbiter grants or drops the entry:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Signal
     - Meaning
   * - ``take``
     - The oldest entry of the stream was granted in the previous cycle. At
       most one ``take`` is high per cycle
   * - ``drop``
     - The oldest entry of the stream was discarded in the previous cycle
       because its job is in ``abort.jobs`` or its queue is in
       ``abort.flush``
   * - ``backlog``
     - From the streamer, per queue. The queue has a running job whose
       requests are not all pushed yet
   * - ``job_backlog``
     - From the streamer, per queue and job slot. The slot's job has
       requests not yet pushed, from the cycle after its dispatch through
       the cycle of its last push

Each stream is taken oldest first, so CSR order within a stream holds. An
entry can be granted from the cycle after its push. The push that refills a
stream follows the ``take``, so it reaches the arbiter at the earliest three
cycles after the grant it replaces. The third entry covers that cycle, and one
stream can be granted in every cycle while its pushes keep up. A first request that cannot
get an accumulator block stays in its register while the queue's other streams
are served. Within a queue the streams are served in rotation, starting after
the stream granted last, so that consecutive nonzeros of one row stay spread.

Pipeline
^^^^^^^^

Every decision is taken in one cycle from registers, and ``take`` and ``drop``
leave from flops, so neither an input port nor the decision reaches an output.
In each cycle the head of every stream is checked in parallel. A
head is ready when it is live (not killed), its job slot is not barred by an
abort or a sweep, it fits the queue's caps, and, if it needs a block, a block
is available from the queue's own reservation or from the shared candidate of
its class. It fits when the free ID and slot counts cover it.

The queue that holds the turn keeps it while it has a ready head whose cost is
within its deficit, and the first such head in stream rotation is chosen. When
it has none, the turn changes in the same cycle to the first queue after the
pointer, in round-robin order with the old pointer last, that has a ready head
within its deficit plus one credit. The chosen request is granted when it fits
and the grant path has room (see below). Otherwise it is held: the pointer
stays on its queue, no other queue is chosen, and the same request is chosen
again in the next cycle. A large request is therefore never starved of IDs or
slots by small ones. A held request that stops being ready (a cap, its block, an abort)
ends the turn at once.

Before the turn changes, the deficit that other queues kept is used. In any
cycle in which the queue that holds the turn has no ready head within its
deficit, another queue with a ready head within its own deficit is chosen
instead, the first after the pointer, and it spends its own deficit without
gaining credit. The turn changes only when no such queue exists. This is how a
queue makes up a turn that it could not use. A queue whose beat cap allows one
request in flight, for example, is passed with its credit kept while the
request is out, and it is granted again as soon as the request has returned,
at the latest when the turn next changes. Without this its kept credit would
be cut at the limit by the next pass. A high-weight queue whose streams run
short of prepared requests for a few cycles keeps the turn while other queues
spend what they kept, and keeps its credit when the turn changes. In a cycle in which no queue has a ready head, the pointer and
every deficit stay as they are, except that a queue without work is cleared,
so idle cycles do not top every queue up to its limit and pull the shares
towards equal.

The caps, the free counts and the block candidates all include the grant of the
previous cycle, so back-to-back grants can never overrun them. Each queue keeps
its counts and two rooms in saturated 6-bit registers, one for gather beats
(the smaller of the beat and slot rooms, because both take the same use) and
one for accumulator vectors. These registers include every grant up to the one
before the previous cycle. The grant of the previous cycle is held on its own
with the rooms it leaves in its queue, computed from the chosen queue's next
rooms before the grant is known. A head of that queue is checked against the
held rooms, and a head of any other queue against its own registers. The
deficit after a grant is prepared from each queue's own choice of stream, once
for its own turn and once for a new turn. What remains after the grant is
decided is a one-hot select, so the grant path is one compare of deficit and
cost per stream, a rotation over four streams, and one find-first over the
queues.

The payload RAM is read in every cycle that a head is chosen, at the chosen
head's address, which is known before the grant. In the cycle after a grant
the registered grant meets the RAM data. While the two-entry grant queue
towards the gather issuer is empty, the joined ``grant_t`` goes straight to
``grant_if``, so a grant is offered in the cycle after the decision, together
with its ``take``. It enters
the queue only when the gather issuer does not accept it, and later grants
wait behind it. The arbiter grants only while the join stage and the queue
hold at most one grant together. Both are registers, so the condition adds no
input to the grant path, and grants are held and offered exactly as by a
two-entry skid buffer. The slot of a grant is the head of the slot ring. A
grant reserves ``bursts`` gather IDs from the free ID count, and every
``free.tag_valid`` returns one, so the count never lets the issuer's pool run
dry. An empty row slice takes no ID and no slot and is granted with slot 0.

The RAM is written at least one cycle before it is read for a new offer, and a
slot freed by a take is written again no earlier than the cycle after the
take, so a read never meets a write to the same entry.

Deficit rule
^^^^^^^^^^^^

Each queue has a deficit counter in beats, and a credit per round of ``WEIGHT *
QUANTUM``. A request costs its gather beats, or ``write_beats`` for an empty
row slice, and at least one beat. The deficit changes as follows:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Event
     - New deficit
   * - Grant within the queue's own turn, or in another queue's turn from
       the deficit it kept
     - Deficit minus cost
   * - Queue wins a new turn
     - ``min(deficit + credit, limit)``, minus the cost if granted at once
   * - Pointer passes the queue, queue has work
     - ``min(deficit + credit, limit)``
   * - Pointer passes the queue, queue has no work
     - 0
   * - Turn of the queue ends, queue has work
     - Unchanged
   * - Turn of the queue ends, queue has no work
     - 0
   * - Release of a queue reset
     - 0

A queue has work while it holds a live entry or ``req.backlog`` is high. When
no queue can take a new turn, every queue is passed. The limit is one credit
plus the queue's largest request, which is the largest, over its two job
slots, of ``max_beats`` and the largest ``write_beats`` of an empty slice,
``(min(dim, 256) * osize + 62) / 32`` rounded down. The deficit therefore never
exceeds ``WEIGHT * QUANTUM`` plus the largest request. A queue that could not
use its turn (caps, blocks, offers still being prepared) keeps its credit up to
this bound and spends it in later turns of other queues, as described under
Pipeline. Credit beyond the bound is lost.

The register block stores 1 for a weight or quantum written 0, so every
queue's credit is at least one beat and every queue with work is served in
every round.

One multiplier in ``hgm_arb_credit_scan`` computes the credit ``WEIGHT *
QUANTUM`` and the limit of every queue. It reads one queue per cycle, and the
queue's credit and limit are written three cycles later. The scan keeps a copy
of each queue's weight and quantum as it last read them. A queue whose register
differs from its copy is marked in the next cycle, and the lowest marked queue
is read next, ahead of the round-robin order. Reading a queue updates its copy
and clears its mark. In a cycle without a mark the scan reads the next queue in
round-robin order, which is how a new largest request reaches the limit. Each
marked read therefore holds the round-robin walk back by one cycle.

A change is counted from the first cycle in which the register holds the new
value. The credit and limit are current after the following number of cycles:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Change
     - Credit and limit current after
   * - Weight or quantum of one queue, when no other queue's weight or quantum
       changed in the ``NUM_QUEUES`` cycles before
     - 4 cycles
   * - Weight or quantum of several queues
     - ``NUM_QUEUES + 3`` cycles after the last change (19 at full size)
   * - Reset
     - ``NUM_QUEUES + 3`` cycles
   * - New largest request at dispatch, no weight or quantum change meanwhile
     - ``NUM_QUEUES + 3`` cycles
   * - New largest request at dispatch, with weight and quantum writes
     - ``2 * NUM_QUEUES + 5`` cycles (37 at full size)

The last bound holds because the register block accepts at most one write
every two cycles, so at most about half of the scan's reads can be marked. A
queue that holds a ready request and has no turn in progress ahead of it is
granted in the cycle its new credit arrives. After reset no queue has a credit
until the scan has read it.

Caps
^^^^

A request is granted only if, after the grant, the queue's outstanding beats
(granted minus ``free.beat_valid``) and held slots (granted minus
``free.slot_valid``) stay within ``CAP_BEATS`` and ``CAP_SLOTS``. A first
request is also granted only if the queue's held accumulator vectors
(allocated minus freed) then stay within ``CAP_ACC``. The other requests of a
row slice take no vectors and do not look at ``CAP_ACC``, so a lowered
``CAP_ACC`` stops new blocks only, and the held vectors fall to it as the row
slices that hold blocks finish. A cap never acts below the
largest request of the queue's running jobs. For beats and slots this floor
is the larger ``max_beats`` of the two job slots, and for vectors it is
``2^max_acc_class``. The floors are taken from each dispatch on ``job_if``, so
a lowered cap takes full effect from the next dispatch.

A job slot's floors and largest request count only while its job has a request
left to grant. ``hgm_arb_credit_scan`` clears them in the first cycle in which
``req.job_backlog`` of the slot is low and no offer register of the queue
holds a live entry of the job. The streamer holds ``job_backlog`` from the
cycle after the dispatch through the cycle of the job's last push, and the
push is in an offer register from the next cycle, so there is no cycle between
dispatch and the last take or drop in which the slot is cleared. The other jobs
of the queue play no part. An aborted job's entries are killed and dropped and
its backlog falls with the abort, so its floors end during the abort, and a
queue reset ends the floors of both slots the same way. The caps follow a
cleared floor two cycles later, and a grant decided from the third cycle on
obeys them. Cap writes act within four cycles of the register change. A cap is held saturated at 2,047, which
changes no room because no count exceeds 1,023 at full size. Returns are
registered, so a freed beat, slot or vector counts one cycle after it arrives.

No count is cleared by an abort or a queue reset. Beats come back on
``free.beat_valid`` as they land, slots on ``free.slot_valid`` as the ring head
releases or drops them, and vectors when the output writer or the sweep frees
their block. A queue that is aborted again and again therefore never holds more
slots than its cap allowed when they were granted, even while slots of its
aborted jobs wait in the ring.

A first request that fails its vector cap waits in its register. The queue's
other streams carry on, and their rows free the vectors it needs.

A beat cap below twice the queue's largest request allows only one such
request in flight, so the queue then moves one request per memory round trip.
With 17-beat requests and ``CAP_BEATS`` at 18, that is about 17 beats in 300
cycles at the 600 ns mean latency. Allow for this rate when you drain a queue
whose caps are this low.

Accumulator allocator
^^^^^^^^^^^^^^^^^^^^^

Blocks are aligned groups of 1, 2, 4 or 8 vectors. The top
``8 * NUM_QUEUES`` vectors are reserved, eight for each queue, and only that
queue allocates there. With ``S = ACC_VECTORS - 8 * NUM_QUEUES``, queue ``q``
owns vectors ``S + 8q`` to ``S + 8q + 7`` and vectors 0 to ``S - 1`` are
shared. A first request takes a block from its own reservation when one fits
and from the shared space otherwise. In both areas blocks of one or two vectors
are taken from the top and blocks of four or eight from the bottom. The fit in
the own reservation is found for every class of every queue.

The block of a grant is written into the free bitmap one cycle later, and in
that cycle every reader sees the bitmap with the block already removed. For
the shared space the allocator keeps one candidate per size class in
registers. Each class has its own two-stage search of the free bitmap. The
first stage finds the best block in each group of 16 and the second picks the
best group. A result therefore describes the bitmap of two cycles earlier. It
is discarded if it overlaps the block granted in the cycle the search started,
and a registered candidate is not used if it overlaps the block granted in the
cycle before. Every class is checked, because a granted small block can lie
inside the candidate of a larger class. A discarded candidate reads as pending.
A shared class can therefore hand out a block every third cycle.

An owner table holds the queue, job slot and class of every live block at its
base vector. A valid bit per vector stays in flops, and the owner fields are
written one cycle after the grant into two copies behind ``hgm_ram_1r1w``, one
read by returns and one by the sweep. ``free.acc_valid`` reads the owner queue
in the cycle it arrives and returns the block one cycle later. When
``abort.release_q`` pulses for a queue, the jobs it aborted are swept. A pointer
walks the owner table one entry per cycle for ``ACC_VECTORS`` cycles, reads each
owner in one cycle and frees the block in the next if one of those jobs still
owns it. A block valid at the read cannot be claimed again before the next
cycle, so only a return of that block in between is excluded. Requests of a job
slot under sweep are not granted, so blocks of a new job in that slot are never
swept.

Shares of the shared space
^^^^^^^^^^^^^^^^^^^^^^^^^^

``hgm_arb_share`` counts ``shared_held[q]``, the shared vectors of each queue.
A grant of a shared block is counted one cycle after its commit, a sweep one
cycle after it frees, and a writer return two cycles after ``free.acc_valid``.
The weight sum ``W`` is the sum of ``WEIGHT`` over the queues with work, added
in two registered stages of four queues and then four partial sums, so it
trails the work by two cycles. One queue per cycle is read in rotation (its
count, its weight and ``W``), and in the next cycle one 8x12 multiplier and a constant
product give ``H * W < S * WEIGHT``, which is written into the queue's under
flag. The count read misses the grant of the cycle before, so a compare of a
queue granted a shared block in that cycle is dropped. A shared grant clears the
flag one cycle after its commit, and the flag reads clear from that cycle on, so
a queue takes at most one shared block per compare.

Slot share
^^^^^^^^^^

``hgm_arb_slot_share``, inside ``hgm_arb_share``, keeps the slot share
``S[q] = RB_SLOTS * WEIGHT[q] / W`` of every queue with three fraction bits
and turns it into the slot limit of the Interface's Return-buffer slots rule.
There is no divider. One queue per cycle is read in rotation with the weight
sum of ``hgm_arb_share``, which counts a queue without work in as if it had
work. The next stage forms ``S * W`` and ``WEIGHT << (log2(RB_SLOTS) + 3)``,
the stage after registers their difference, and the last steps the share by
the largest power of two that the difference allows, towards the exact value
rounded down. Each visit clears the highest set bit of the distance, so a
share is exact within 12 visits of a change in the full build and 9 in the
reduced build, and a share is written four cycles after its read. The weight sum trails work and ``WEIGHT`` by two cycles, so a queue that
has just joined or been raised can read a sum below its own weight. The sum
read is held at that weight, which keeps the share within ``RB_SLOTS``.

The limit flag is registered from the free slot count, the accumulator waiters
of ``hgm_arb_waiters`` and a compare of every share with twice its queue's
largest request. The limit ``max(floor(S + L / 2), L)`` is registered from it,
and the caps take it as a ceiling on ``CAP_SLOTS`` in the cap register stage,
so it reaches the grant through flops only.

Waiters and the claim
^^^^^^^^^^^^^^^^^^^^^

A queue joins the waiters when one of its ready-but-for-space heads needs a
block that neither its own reservation, nor a shared candidate it may use, nor
its claim can give, and no candidate of that class is pending. The waiter keeps
the stream, job slot and class of
that head, and an age matrix orders the waiters. Queues that join in the same
cycle are ordered by their distance from the round-robin pointer. A waiter
leaves when the stream it waits for is granted a block, or when its job is
aborted or the queue is reset. A block granted to another stream of the same
queue does not end the wait. ``ENABLE`` plays no part, because the dispatched
jobs of a disabled queue finish as before.

A waiter is eligible while its waiting head fits the queue's rooms and the job
slot is not barred. The first waiter is
the oldest eligible waiter whose under flag is set, or the oldest eligible waiter
when none is. It is registered, so it trails the eligibility by one cycle, and a
waiter that leaves in a cycle takes no part in the next choice. While a waiter
that was eligible in the cycle before is under its share, a queue whose flag is
clear sees no shared candidate and no claim. The eligibility of the cycle before
is used here so that the caps and the rooms stay off the grant path.

``hgm_arb_claim`` finds the first waiter's region in two stages. The first
stage counts the used vectors of every aligned region of each class inside each
group of eight shared vectors and keeps the least used region of the waiter's
class per group. The second picks the least used group, the lowest on a tie.
The claim is held from two cycles after the first waiter changes until it
changes again, and it lapses at once when its owner stops being the first
waiter. The search of the shared candidates sees the claimed vectors as used,
and a registered candidate that lies inside the claim reads as pending, because
it may have been found before the claim was made. A registered flag tells when
the claim has emptied, and then the head that the owner waits with is ready
with the claim as its block. The owner takes a free candidate outside the claim
instead when there is one.

Requests of row slices that already own a block never look at the allocator or
the waiters. The block base of each (queue, stream) row slice is written from
the join stage of its first grant into a RAM behind ``hgm_ram_1r1w``, read at
the chosen head's address, and returned in ``grant.acc_base`` for the rest of
the slice. A read in the cycle of the write takes the joined block instead.

Abort and queue reset
^^^^^^^^^^^^^^^^^^^^^

The arbiter registers ``abort.jobs`` and ``abort.flush`` before use. From the
cycle after they rise, every entry of an aborted job, or every entry of a
reset queue, carries a kill mark that stays with it after the release. A
killed entry is never granted and is dropped as soon as it is the oldest of its
stream. An entry can still be granted in the first cycle of its job's abort,
and its ``take`` then arrives in the second. Such a grant is counted as pending
for ``drained``. The gather issuer still
issues its bursts, and the return buffer marks their IDs dead and drops their
records at release, as for any burst of an aborted job. A granted request is
never taken back.

``abort.drained[DRAIN_ARB][q]`` is a register. It is high when, in the
previous cycle, no unkilled entry of an aborted job of the queue was held or
being pushed, and no grant of such a job waited in the join stage or the grant
queue. It is 1 after reset. The fault manager reads the reports only four
cycles after ``abort.jobs`` or ``abort.flush`` changes, which covers the lag. Killed entries that wait behind a live entry do not hold the
drain back. At the release of a queue reset the arbiter clears the queue's
deficit, its turn, its job floors, its row-slice bases and its waiter entry.
For ``ACC_VECTORS`` cycles after any release, the job slots that were aborted
are barred while the sweep runs. From the release on, ``abort.holding[q]`` is
high while the queue holds a block, a shared vector, a slot, a beat in flight
or a queued grant, or is under sweep. The fault manager keeps a reset queue in
RESETTING until it falls, so ``RESET_DONE`` follows the sweep and the last
slot drop.

Verification
^^^^^^^^^^^^

The bound checker ``hgm_fair_arb_chk`` keeps its own copy of every offer
register and of the payload RAM from the push and payload ports and the
arbiter's own grants and drops, and asserts:

* no push into a full stream, at most one grant per cycle, and no grant of a
  job aborted a cycle or more earlier;
* no grant of a job that was aborted in the cycle before a ``drained`` report;
* grants leave in commit order, each with the whole request of its take and
  the payload last written for its slot, and the grant queue has room for
  every joined grant;
* every pushed request costs at most the largest request of its job;
* no queue exceeds a cap except by the floor, at every grant and across
  repeated aborts, slots are granted in ring order and never over-allocated,
  the reserved gather IDs stay between 0 and ``NUM_TAGS``, and no two live blocks
  overlap;
* ``shared_held`` equals the shared vectors granted less those freed, counted
  from the grants, the writer returns and the sweep;
* an under flag comes from a share test (with the checker's own weight sum) no
  older than one rotation and after the queue's last shared grant;
* no queue whose flag is clear takes shared space while a waiter that is surely
  eligible (from the checker's own caps, counts, settings and abort view) has
  its flag set;
* no block is placed inside a claim except the owner's own block in the claim;
* a waiter passed over by the first waiter was not surely eligible, or ranked
  below it by class and age;
* every deficit stays within the largest credit plus the largest request the
  queue has had since reset;
* every settled slot share equals ``RB_SLOTS * WEIGHT / W`` rounded down to an
  eighth of a slot (``hgm_fair_arb_slot_chk``);
* the slot limit is in force while slots are surely short, a queue waits for a
  block and every share covers two of its queue's largest requests, and lifted
  while surely not;
* a queue granted while the limit acts holds no more slots than its limit
  after the grant, except by its floor;
* a live head that its queue's gather beat room refuses, while it fits the
  caps by the checker's own model, is refused for at most three cycles, the
  time a change takes through the limit, cap and room registers. The model
  counts beats and slots per queue from the grants and frees, with each free a
  cycle late because the arbiter registers it before its counts, and applies
  ``CAP_BEATS``, ``CAP_SLOTS``, the floor of the queue's largest request and,
  while the limit may act, the limit from the checker's own share. Before the
  share has settled only the floor is assumed (``hgm_fair_arb_slot_chk``);
* a queue whose head the gather beat room refuses is granted, or the head
  stops being refused, within ``RB_SLOTS + 3`` slot releases. Slots are
  released in ring order, so by then the queue holds no slot and no beat, and
  the floor covers its request;
* every credit equals its queue's ``WEIGHT * QUANTUM`` within the first two
  bounds of the credit table in Deficit rule;
* a later request of a row slice is taken only while that slice holds its
  block;
* a queue leaves RESETTING only once the arbiter has let go of it, and then
  holds no block, shared vector, slot or beat and is not under sweep;
* a queue that keeps a ready head and a credit is granted before other queues
  get ``(L + 2) * (1 + sum over the other queues of (credit + L'))`` grants,
  with ``L`` its largest request and ``L'`` theirs.

A second bound checker, ``hgm_fair_arb_take_chk``, asserts that ``take`` and
``drop`` leave exactly one cycle after the grant or drop, never both at once
and only of an entry that the streamer still counts, and that the streamer
never counts more than ``OFFER_ENTRIES`` entries of a stream.

The CSR streamer checker ``hgm_csr_stream_chk`` asserts the streamer's side of
the payload rules: every push carries a slot written since that slot's last
push, and no payload is written into a slot that an entry in the arbiter still
holds.

The unit test ``make unit-fair_arb`` runs the arbiter at the reduced size and at
full size against models of the streamer (with its own offer credits, which
count an entry until its ``take`` or ``drop`` arrives, two staged requests and
random payload slots per stream, and one payload write per cycle), return buffer and output writer. The return model lands beats in any
order across requests, frees a gather ID on ``free.tag_valid`` with the last
beat of each burst, and releases slots in ring order. It takes the IDs of each
grant from its own pool and fails if the pool is empty. Every grant is compared
with the whole request that was taken, payload included. Its checks are
computed from the models, not from the design.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Test
     - Stimulus
     - Check
   * - ``smoke``
     - One queue, random rows with empties
     - Grants match takes, all resources return
   * - ``reset_in_traffic``
     - Reset under traffic, a dispatch in the first cycle after it
     - Nothing taken in reset, the pushed request taken within 20 cycles
   * - ``weighted_shares``
     - Four queues, weights 1 to 4, three windows of 20,000 cycles
     - Beat share within 5% of weight share
   * - ``overlap``
     - Only the top eight shared vectors free, a one-vector and an
       eight-vector block asked for together, in both orders
     - One grant, no overlap, the other served after a free
   * - ``waiters``
     - Both sizes, long rows of large blocks
     - Shared space runs out, and the wait of every claim that ends in its
       owner's grant is within the bound of the Interface, computed from the
       row slices in the claim when it was made. At least five such claims
   * - ``caps``
     - Caps rewritten every 2,000 cycles, 30% of them to zero
     - No cap exceeded beyond the floor, grants in every round
   * - ``min_caps``
     - Every cap zero from the start
     - Traffic completes on the floors alone
   * - ``weight_cut``
     - Reduced size, every queue at weight 4 with blocks of up to 8 vectors.
       Once queue 1 holds shared space and waits for a block, it is cut to
       weight 1 and its ``ENABLE`` is cleared
     - Beat share within 5% of weight share in three windows of 20,000
       cycles, and queue 1 starts new row slices with ``ENABLE`` clear
   * - ``weight_latency``
     - Both sizes, every queue holding requests of 1 to 4 beats at weight and
       quantum 1. One queue at a time is moved 64 times, at random phases,
       between that setting and a weight of 1 to 4 with a quantum of 2 to 8
     - New credit in force within 4 cycles of the change
   * - ``abort``
     - Sixteen aborts of one or both jobs and queue resets, at both sizes
     - No grant a cycle or more into an abort, drops only of killed requests,
       drain, every block back (leak check). A reset queue is held through
       its sweep and let go within 6 cycles of the sweep's end or of its
       last beat or slot return, whichever is later
   * - ``abort_slot_cap``
     - Reduced size, eight aborts of queue 1 with ``CAP_SLOTS`` at 12, memory
       latency 150 to 400 cycles and a slow ring head
     - Slots held at half of the aborts or more, and queue 1 never over 12
       slots
   * - ``finished_floor``
     - Reduced size, two jobs of 6-beat requests run to their end, then
       ``CAP_BEATS`` is written 2 and one job of 2-beat requests runs
     - At most 2 beats outstanding, and grants under the new cap
   * - ``floor_next_job``
     - Reduced size, ``CAP_BEATS`` 2, a job of 6-beat requests runs while a
       job of 2-beat requests waits in the other slot
     - Once the first job's requests are granted and its beats are back, at
       most 2 beats outstanding while the second job runs
   * - ``grant_rate``
     - Full size, short latency, one queue of 1-beat requests alone, then
       fifteen queues of 1-beat and one of 17-beat requests
     - At least 0.95 grants per cycle for the single queue, beat shares within
       5% for the sixteen
   * - ``shares_mixed``
     - Full size, equal weights, one queue of 17-beat requests and fifteen of
       1-beat requests, three windows of 20,000 cycles
     - Beat share within 5% of weight share
   * - ``shares_late``
     - Full size, memory latency 192 to 384 cycles, one queue of 16-beat and
       fifteen of 2-beat requests whose streams skip 30% of their pushes
     - Beat share within 5% of weight share
   * - ``waiter_order``
     - Both sizes, every reservation and the shared space full, an older
       waiter for 8 vectors and a younger one for 1 vector, both under their
       share, and queue 0 over its share asking for 1 vector. The older waiter
       held by its own vector cap for a while. Four vectors freed outside the
       claim, then the claim's block
     - The claim moves to the younger waiter while the older is over its cap
       and back after. The younger waiter takes space outside the claim, queue
       0 none before the older waiter, which gets exactly the claimed region

.. list-table:: Unit results (``make unit-fair_arb``)
   :header-rows: 1
   :widths: 50 25 25

   * - Measure
     - Result
     - Limit
   * - Grant rate, one queue of 1-beat requests
     - 1.000 per cycle
     - at least 0.95
   * - Grant rate, sixteen queues (bound by the one-beat return model)
     - 0.941 per cycle
     -
   * - Share of the 17-beat queue, ``grant_rate`` sixteen queues
     - 0.0621 to 0.0629
     - 0.0594 to 0.0656
   * - Longest wait from a claim to its grant, ``waiters`` (reduced, full)
     - 3,173 and 1,801 cycles, at most 0.023 of the bound
     - the bound of the Interface (85,750 and 80,870 cycles for those claims)
   * - Claims made and ended in their owner's grant, ``waiters`` (reduced, full)
     - 33 and 27, 140 and 73
     - at least 3 served
   * - Most slots held by queue 1, ``abort_slot_cap``
     - 12
     - 12
   * - New credit in force after a change, ``weight_latency``, both sizes
     - 2 to 3 cycles
     - 4
   * - Longest queue reset from its release, ``abort`` (reduced, full)
     - 103 and 511 cycles
     - the sweep's end or the last return, plus 6

``formal/fair_arb/drr_bound.sby`` proves with ``abc pdr``, without a depth
bound, three properties of ``hgm_arb_drr`` alone with three queues of two
streams, costs of 1 or 2 beats, fixed credits of at most 2 and a limit of
credit plus 2. Ready, fits and the skid are free inputs. Queue 0 is granted
before the others get ``(2 + 2) * (1 + 2 * (2 + 2)) = 36`` grants while it keeps
a ready head, every deficit stays within credit plus 2, and at most one stream
is granted per cycle. Caps, the allocator and the offer registers are not part
of the proof. Run it with ``make formal`` or ``sby -f drr_bound.sby`` in that
folder.

The proofs in ``formal/slot_share`` check ``hgm_arb_slot_share`` at the
reduced size (4 queues, 64 slots) with its weight sum two cycles late, as the
arbiter gives it, and with every input free. They prove without a depth bound
that the limit is never below the largest request of the cycle before and
equals the share plus half that request otherwise, that it is all ones from
the second cycle after the limit stops, and that no share exceeds
``RB_SLOTS``. For weights of 1 to 3, every share is exact from 41 cycles after
the last change of work or weight. Larger weights do not finish within the
proof's time-out, and one step of a share is proved for every weight.

Timing and area
^^^^^^^^^^^^^^^

``syn/unit_timing.sh hgm_fair_arb rtl/arb.f`` synthesizes the full-size
arbiter and times it at the slow corner before placement, with the port budgets
of ``syn/constraint.sdc``. It gives 86,157 cells (14,370 um2) and a worst slack
of +59.3 ps, before any driver is resized, on the path from
``u_acc_alloc.taken_base`` to the free slot count. No output port fails, and
no reset endpoint fails. Before the slot share it gave 80,686 cells and
+91.4 ps. ``u_share``, which holds the slot share, has +115.8 ps. The accumulator block of every head is
picked before the round robin's choice, which only selects it. When the block
was selected through the chosen queue's index and then its class, the path
from ``u_acc_alloc.taken_base`` back to itself ended at -102.2 ps. The arbiter is budgeted at 60,000 ``make synth`` cells at full
size and misses it. The full ``make synth`` has not been run on this arbiter.

Weighted sharing added 1,226 cells to the 71,467 of the arbiter before it: the
shared counts, the two-stage weight sum, the rotating multiplier, the waiter
eligibility and the claim search. The worst path starts at the grant of the
cycle before (``u_acc_alloc.taken_queue``) and runs through the fit in the
queue's own reservation, the scheduler and the block select to
``u_acc_alloc.taken_base``. Three choices keep
the new terms off that path: the gate on over-share queues uses the eligibility
of the cycle before, the first waiter is chosen without the grant of its cycle,
and candidates found before a claim has been held for two cycles are dropped
instead of being compared with the claim. Small changes of the logic moved the
slack of this unit by up to 300 ps between synthesis runs, so the margin is to
be checked again after placement.

The credit scan is off the worst path, because a mark is set from one compare
of a register against its copy and the read stage takes a find-first over the
marks and a 16-way AND-OR select.

The flow flattens the unit, so the statistic per module below comes from Yosys
with ``read_slang`` at full size: ``synth -noabc`` with the hierarchy kept, then
``dfflibmap`` and ``abc`` onto the ASAP7 slow-corner libraries and ``stat``. It
counts about a quarter fewer cells than the flow, because the flow maps for
speed and adds buffers. The figures predate the credit scan marks, which added
1,353 cells in the flow, and the third offer entry, which adds 1,600 flops to
``hgm_arb_offer``.

.. list-table:: Cells per module at full size (Yosys ``synth``, ASAP7 mapping)
   :header-rows: 1
   :widths: 40 16 22 22

   * - Module
     - Copies
     - Cells
     - Flops
   * - ``hgm_fair_arb`` (own logic)
     - 1
     - 22,512
     - 2,588
   * - ``hgm_arb_offer``
     - 64
     - 12,544
     - 3,200
   * - ``hgm_arb_drr``
     - 1
     - 9,315
     - 309
   * - ``hgm_arb_acc_alloc``
     - 1
     - 4,914
     - 794
   * - ``hgm_arb_block_search``
     - 4
     - 638
     - 75
   * - ``hgm_fifo`` (grant queue)
     - 1
     - 1,518
     - 377
   * - ``hgm_arb_waiters``
     - 1
     - 1,135
     - 256
   * - ``hgm_ram_1r1w`` (macros count one cell each)
     - 1 and 4
     - 344
     - 3
   * - Total
     -
     - 52,920
     - 7,602

State that is written and read one entry a cycle sits behind
``hgm_ram_1r1w``, and work that would repeat per stream is done once per queue:

* Each offer register pair keeps its older entry in a fixed head register, so
  no select sits between the head and the arbitration logic, and the cost of
  a request is derived from the head instead of being stored.
* ``hgm_arb_drr`` selects the cost of each queue's own choice first and
  prepares one deficit per queue for its own turn and one for a new turn,
  instead of one per stream. Its compares work on the cost width.
* The owner table of the allocator is kept in two register-file copies, and
  the sweep reads an owner in one cycle and frees it in the next.
* The block bases of the open row slices are kept in a register-file RAM.
* The rooms are computed once per queue, not once per stream, from counts of
  ``HELD_W`` (10) bits and caps held saturated at 2,047. Beats and slots share
  one room.
* One multiplier computes every queue's credit and limit in turn.

The arbiter holds 11 register-file macros at full size: six for the payload
RAM, two for each owner copy and one for the row bases.

Most of the cells left are in the 64 offer register pairs, which must stay in
flops because every stream can push in the same cycle, and in the compares per
stream and per queue that one grant per cycle needs. Further cuts would
evaluate the own turn only for the queue at the pointer, and check accumulator
room once per queue and class rather than once per stream.
