Fair arbiter
~~~~~~~~~~~~

``hgm_fair_arb`` decides which queue's offer goes to the gather issuer next and
hands it the resources it needs: a run of tags, a run of return-buffer slots
and, for the first request of a row slice, an accumulator block. It is built
from four sub-modules:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Contents
   * - ``hgm_arb_drr``
     - Deficit counters, round-robin pointer and the pick
   * - ``hgm_arb_acc_alloc``
     - Free bitmap, per-class candidates, owner table and abort sweep
   * - ``hgm_arb_block_search``
     - Two-stage search for one size class of the shared space
   * - ``hgm_arb_waiters``
     - Arrival order of queues waiting for shared accumulator space

Pipeline
^^^^^^^^

The arbiter works in two steps. In the evaluation cycle every queue's offer is
checked in parallel against its caps, the free tag and slot counts and the
allocator, and the results are registered together with each queue's deficit
after a credit. In the pick cycle a rotating priority encoder starting at the
round-robin pointer selects the winner from these flags. If the winner's tags,
slots and block are all available, the grant is committed in the same cycle.
The grant then enters a two-entry skid buffer towards the gather issuer and
``req.take`` pulses for the queue. The evaluation flags are stale after a
commit, so the next pick comes two cycles later. The grant rate is therefore at
most one grant every second cycle. This is enough because a request of two or
more beats keeps the gather port busy for as long, and one-beat requests are
bound by tags below 0.5 grants per cycle. The split puts the compare of count
plus request against each cap and the counter updates after the selection in
different cycles, so neither has to share the 2.083 ns period with the other.

A pick is deferred for up to four cycles (``DEFER_CYCLES``) when the queue that
holds the turn has no offer, is still backlogged (see Deficit rule) and holds
more than one credit of deficit, or more than the largest request of its jobs
if that is larger. Passing such a queue would cut its turn short, so a queue
whose offers often come a cycle late would fall below its share. The deferral count restarts at every pick. Deferred cycles are not
picks, and the bounded wait under Verification is counted in picks.

A winner that lacks tags, slots or a settled block candidate is held. While a
grant is held no other queue is picked, so a large request cannot be starved by
small ones. The held request is re-checked every cycle against its caps and the
abort state. It is dropped if a cap no longer allows it, if its job is aborted,
or if its block turns out to be unavailable. A held grant never commits in its
first cycle, because the deficit evaluation must first catch up with the pick.

Deficit rule
^^^^^^^^^^^^

Each queue has a deficit counter in beats. Its credit per round is
``WEIGHT * QUANTUM``. A request costs its gather beats, or ``write_beats`` for
an empty row slice, and at least one beat. The queue under the pointer keeps
its turn while its deficit covers its next request, and it is credited again
only after the pointer has gone round.

A queue counts as backlogged while it has an offer or while ``req.backlog`` is
high, which the streamer asserts while the queue has a running job whose
requests are not all offered. When the pointer passes a backlogged queue, the
queue gains its credit even if its offer is not there yet. When it passes a
queue that is not backlogged, the deficit is cleared. A queue whose turn ends
because its next offer is late keeps its deficit. Such a turn ends only after
the deferral described under Pipeline has run out or the deficit has dropped to
one credit.

The deficit after a credit is bounded at one credit plus the larger of the
queue's bank and the cost of its current offer. The bank is the larger of the
``max_beats`` of the queue's two job slots and four credits (``BANK_SHIFT``
is 2) capped at 127 beats. A queue whose streamer runs dry for up to four turns,
for example while a column chunk is fetched, therefore makes those turns up
once its offers return. A bound of one credit plus the largest request would
cost a queue of 2-beat requests a whole quantum for every turn without an
offer, and queues of wide requests would take the difference. The deficit never exceeds one credit plus 127 beats,
so the bounded wait under Verification is unchanged.

A queue with weight 0 or quantum 0 gains no credit and is never granted
anything, even with deficit left over. Its offer stays pending until you raise
the weight.

Caps
^^^^

A request is granted only if, after the grant, the queue's outstanding beats
(granted minus ``free.beat_valid``), held slots (granted minus
``free.slot_valid``) and held accumulator vectors (allocated minus freed) stay
within ``CAP_BEATS``, ``CAP_SLOTS`` and ``CAP_ACC``. A cap never acts below the
largest request of the queue's dispatched jobs. For beats and slots this floor
is the larger ``max_beats`` of the two job slots, and for vectors it is
``2^max_acc_class``. The floors are taken from each dispatch on ``job_if``, so
a lowered cap takes full effect from the next dispatch. Cap, weight and
quantum writes act within three cycles of the register change, and the bank
follows one cycle later.

A first request that fails its vector cap is passed with ``req.no_block``,
because a queue stuck on such an offer could never finish the rows that would
free its vectors.

Accumulator allocator
^^^^^^^^^^^^^^^^^^^^^

Blocks are aligned groups of 1, 2, 4 or 8 vectors. The top
``8 * NUM_QUEUES`` vectors are reserved, eight for each queue, and only that
queue allocates there. With ``S = ACC_VECTORS - 8 * NUM_QUEUES``, queue ``q``
owns vectors ``S + 8q`` to ``S + 8q + 7`` and vectors 0 to ``S - 1`` are
shared. A first
request takes a block from its own reservation when one fits and from the
shared space otherwise. In both areas blocks of one or two vectors are taken
from the top and blocks of four or eight from the bottom.

For the shared space the allocator keeps one candidate per size class in
registers. Each class has its own two-stage search of the free bitmap. The
first stage finds the best block in each group of 16 and the second picks the
best group. A result therefore describes the bitmap of two cycles earlier. It
is discarded if it overlaps the block granted in the cycle the search started,
and a registered candidate is not used if it overlaps the block granted in the
cycle before. Every class is checked, because a granted small block can lie
inside the candidate of a larger class. A discarded candidate reads as pending,
not as missing, so the offer is held rather than passed with ``no_block``.

An owner table holds the queue, job slot and class of every live block at its
base vector. ``free.acc_valid`` returns a block one cycle after it arrives.
When ``abort.release_q`` pulses for a queue, the jobs it aborted are swept. A
pointer walks the owner table one entry per cycle for ``ACC_VECTORS`` cycles and
frees every block those jobs still own. Requests of a job slot under sweep are
not granted, so blocks of a new job in that slot are never swept.

Waiter order
^^^^^^^^^^^^

A queue whose first request is passed with ``no_block`` for lack of space joins
the waiters, which are kept in arrival order by an age matrix. Queues that join
in the same pick are ordered by their distance from the round-robin pointer.
While any queue waits, only the oldest waiter may take a block from the shared
space. Other queues can still use their own reservation. A waiter leaves when
it is granted a block, or when the job it waits for is aborted or the queue is
reset. The oldest waiter always gets a block in the end, because its own
reservation empties once its own rows finish.

Requests of row slices that already own a block never look at the allocator or
the waiters. The block base of each (queue, stream) row slice is stored at its
first grant and returned in ``grant.acc_base`` for the rest of the slice.

Abort and queue reset
^^^^^^^^^^^^^^^^^^^^^

Offers of jobs in ``abort.jobs``, of a queue in ``abort.flush``, and of job
slots under sweep are not granted and not passed with ``no_block``. The abort
view is registered in the evaluation cycle. An abort therefore stops grants
from the cycle after ``abort.jobs`` rises, and an offer of the job can still be
granted in the first cycle. The streamer withdraws the offer of an aborted job
in that first cycle, so a commit also needs the live ``req.valid`` of its queue,
which puts that one input on the path to ``req.take``. Such a grant is counted as pending for ``drained``, and its tags
are marked dead by the return buffer like any tag granted while the abort is
held. A granted request is never taken back. ``abort.drained[DRAIN_ARB][q]`` is
high when no held grant and no grant in the skid buffer belongs to an aborted
job of the queue. At the release of a queue reset the arbiter clears the queue's deficit,
its turn, its job floors, its row-slice bases and its waiter entry.

Verification
^^^^^^^^^^^^

The bound checker ``hgm_fair_arb_chk`` keeps its own counts from the ports and
asserts that no queue exceeds a cap except by the floor, that tags and slots
are granted in ring order and never over-allocated, that no two live blocks
overlap, that shared space goes to the oldest waiter, and that a queue eligible
at every pick is picked within
``(127 + 2) * (1 + sum over the other queues of (credit + 127))`` picks.

The unit test ``make unit-fair_arb`` runs the arbiter at the reduced size and at
full size against models of the streamer, return buffer and output writer. Its
checks are computed from the models, not from the design.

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
     - Reset under traffic, offer valid at release
     - No take in reset, offer taken within 20 cycles
   * - ``weighted_shares``
     - Four queues, weights 1 to 4, three windows of 20,000 cycles
     - Beat share within 5% of weight share
   * - ``overlap``
     - Only the top eight shared vectors free, a one-vector and an
       eight-vector block asked for together, in both orders
     - One grant, no overlap, waiter served after a free
   * - ``waiters``
     - Long rows of large blocks
     - Shared space only to the oldest waiter
   * - ``caps``
     - Caps rewritten every 2,000 cycles, 30% of them to zero
     - No cap exceeded beyond the floor, grants in every round
   * - ``min_caps``
     - Every cap zero from the start
     - Traffic completes on the floors alone
   * - ``weight_zero``
     - One queue at weight 0, then raised
     - No grant at weight 0, grants after
   * - ``abort``
     - Sixteen aborts of one or both jobs and queue resets, at both sizes
     - No take a cycle or more into an abort, drain, every block back (leak
       check)
   * - ``shares_mixed``
     - Full size, equal weights, one queue of 17-beat requests and fifteen of
       1-beat requests, three windows of 20,000 cycles
     - Beat share within 5% of weight share
   * - ``shares_late``
     - Full size, equal weights, memory latency 192 to 384 cycles, one queue of
       16-beat requests and fifteen of 2-beat requests whose next offer comes a
       cycle late after 30% of takes, three windows of 20,000 cycles
     - Beat share within 5% of weight share

The largest request the request format allows in practice is 17 beats (an FP32
slice of 256 elements at an unaligned start), so ``shares_mixed`` uses 17-beat
rather than larger requests.

``formal/fair_arb/drr_bound.sby`` proves with ``abc pdr``, without a depth
bound, that the scheduler picks queue 0 within
``(MAX_COST + 2) * (1 + 2 * (MAX_CREDIT + MAX_COST)) = 36`` picks while it
stays eligible. The proof runs on ``hgm_arb_drr`` alone with three queues,
costs of 1 or 2 beats, fixed credits of at most 2 and every winner committed at
its pick. Held grants, caps and the allocator are not part of the proof. Run it
with ``sby -f drr_bound.sby`` in that folder.

Top-level shares
^^^^^^^^^^^^^^^^

The shares below come from ``target2_fair`` and ``target3_isolation`` on the
full build with ``+verilator+rand+reset+2 +verilator+seed+7``. They were taken
with the harness check of memory-port reads against the CSR arrays switched
off, because the streamer currently reads just past its arrays.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Measure
     - Result
     - Limit
   * - Beats per 100,000-cycle window (target 2)
     - 61,134 to 62,206
     -
   * - Queue 0 share (target 2)
     - 0.0654 to 0.0664
     - 0.0594 to 0.0656
   * - Smallest share of the other queues (target 2)
     - 0.0582 to 0.0590
     - 0.0594
   * - Worst relative share error (target 2)
     - 6.87%
     - 5%
   * - Largest share move of the other queues (target 3)
     - 9.25%
     - 2%

Both targets are still missed. The fifteen dimension-32 queues run out of
offers while they are backlogged (about 12.4 of the 16 queues hold an offer on
average, and each misses 40 to 150 of about 560 turns per window), so their
supply from the streamer, not the arbiter, sets their share. Queue 0 takes the
turns they leave. The deferral and the bank recover short gaps only.

Timing
^^^^^^

``syn/unit_timing.sh hgm_fair_arb rtl/arb.f`` synthesizes the full-size
arbiter (about 64,000 cells) and times it at the slow corner before placement,
with 30% of the period as input and output delay on every port. The figures
below were taken before the bank and the pick deferral were added and have not
been rerun since. The deferral adds a 16-to-1 select of registered flags in
front of ``pick``, and the bank is registered, so the cost path into
``u_drr.credited_less`` is unchanged apart from a gate on ``req.valid``.

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - Path group
     - Worst slack
     - Example
   * - Register to register
     - +116.9 ps
     - ``u_drr.pointer`` to ``acc_held``
   * - Input to register
     - -241.3 ps
     - ``req.offer`` cost bits to ``u_drr.credited_less``
   * - Input to output
     - none
     -

The input paths fail only under the unit's port budget. Their logic inside the
arbiter takes about 1.7 ns, so they fit the period if the streamer drives
``req.offer`` straight from flops. Otherwise the cost fields must be
registered at the arbiter input. This has not been done, because a queue's
next offer must still be seen in the cycle after ``req.take``.
