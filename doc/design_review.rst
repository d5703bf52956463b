Design review
=============

The plan was reviewed twice before design by readers who had no part in it. They
worked concrete cases through the plan and reported the faults they could show. The
table keeps each case, how bad it was, what changed in the design, and the test or
run that covers it. A test named here is in ``make test`` unless the row says
otherwise, and its state is given in the README's known-issues list when it fails.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Fifteen queues keep the ring full with slow-draining rows while one queue
       faults with about 470 slots ahead of its last one. Dropping its slots in ring
       order ends the abort about 3,800 cycles after its last beat.
     - Missed target 3
     - The abort marks the job's outstanding tags dead. The return buffer reports
       drained once all their beats have returned, and dead slots are freed when
       the head passes them. The fault record is written ahead of other queues'
       rows.
     - Top-level ``target3_isolation`` and ``abort_outstanding`` (abort time measured), unit ``return_buf`` (dead tags), proof ``formal_return_buf_slots``
   * - R2
     - Job n is valid and job n+1 has a bad window. A queue-wide abort drops n's
       rows, writes one record for n+1 and resume skips n. The same happens with a
       write error on n after n+1 was fetched.
     - Hang
     - A fault belongs to a job. The abort covers the faulting job and any younger
       one, and an older job finishes and completes first. The fetch index is kept
       apart from head, head advances at completion, and resume fetches the younger
       descriptors again.
     - Top-level ``two_job_faults``, unit ``fault_mgr``
   * - R3
     - With minimum accumulator and chunk caps, the row that owns the only block
       needs a chunk while rows without a block hold every chunk.
     - Hang
     - One chunk per queue is kept for rows that own a block, and rows without a
       block never take the last chunk under the cap.
     - Unit ``csr_stream`` (chunk cap 2 with long rows on four streams, checker reserve rule)
   * - R4
     - A burst returns every beat with SLVERR and its beats are dropped unfilled.
       Release stops at the empty slot, or passes it and frees slots that late beats
       then overwrite.
     - Hang or corruption
     - An error beat fills its slot with an error flag. A slot is released or
       dropped only once filled.
     - Top-level ``err_gather``, unit ``return_buf`` (errors on first, middle and last beats)
   * - R5
     - Software lowers the slot or accumulator cap below one request of a running
       dimension-1,024 job. Nothing of the job can issue again, and a held grant can
       issue over the cap.
     - Hang, broken cap
     - A cap never takes effect below the largest request of a dispatched job, and
       a held grant re-checks the caps every cycle.
     - Top-level ``cap_writes`` (caps swept to zero in mid-job), unit ``fair_arb`` (cap writes and zero caps)
   * - R6
     - A BF16 row at a 260-byte stride needs 4 or 5 beats depending on the column,
       but the address was formed only after the grant, so 4 slots were reserved for
       5 beats.
     - Corruption or hang
     - The CSR streamer forms the low 12 bits of every staged address, so each
       request carries its beat count and 4 KB crossing. The issuer checks that its
       full address agrees.
     - Top-level ``align_4k``, units ``gather_issue`` and ``csr_stream`` (random strides and offsets, 4 KB straddles)
   * - R7
     - One queue with aligned one-vector rows gives a spacing of four vectors against
       a 6 to 12 cycle accumulate loop, so the interlock stalls.
     - Missed throughput
     - The accumulate loop is at most 8 cycles with forwarding. One-beat rows are tag
       bound at about 0.42 grants per cycle, which spaces their hits about 9 cycles
       apart.
     - Unit ``reduce`` (back-to-back hits, interlock and forwarding reached), top-level ``target1_util``
   * - R8
     - A tag is granted again as soon as its beat is released, and the issuer
       rewrites the burst table while the old beat is still in the converter.
     - Corruption
     - The return buffer reads the burst metadata at release and carries it with
       the beat, and frees the tag only after that.
     - Unit ``return_buf`` (metadata read at release, tag reuse), proof ``formal_return_buf_slots``, top-level ``write_stall`` (tag-bound traffic with output writes held until the ring fills)
   * - R9
     - One grant per cycle closes a loop through the free-block search, the
       queue pick and the bitmap update, about 4.5 ns against 2.08 ns.
     - Missed clock
     - The arbiter keeps one pre-found block per size class and works on offer
       registers of its own. The first design granted every second cycle, which
       case C1 showed to be too slow, and the scheduler now grants every cycle.
     - Unit ``fair_arb`` (``grant_rate``) and ``syn/unit_timing.sh hgm_fair_arb``
   * - R10
     - Fifteen queues hold every large accumulator region and the idle queue's
       eight-nonzero job loses the race for a block about one time in nine.
     - Missed target 4
     - Waiting queues get accumulator space in arrival order through a waiter FIFO.
     - Unit ``fair_arb`` (waiter order), proof ``formal_fair_arb_drr_bound`` (scheduler alone), top-level ``target4_latency``
   * - R11
     - Target 1 closes only if the slowest beat of each 512-beat window stays under
       1.18 us, and target 2 only with a quantum of at most 32 beats and a deficit
       kept while a queue is blocked.
     - Missed targets 1 and 2
     - Target runs use latency uniform between 400 and 800 ns. The quantum is at
       most 32 beats per weight unit and the deficit is kept while the queue has
       work.
     - Top-level ``target1_util`` and ``target2_fair``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A queue faults in the few cycles between a grant and its AR. The issuer drops
       the granted request, so its reserved slots are never filled and the ring head
       stops for every queue.
     - Hang
     - A granted request is never dropped. The issuer sends every burst of it, and
       the return buffer marks dead any tag of a job whose abort is held when its
       burst is written.
     - Unit ``return_buf`` (a grant while the abort is held), Murphi model ``gather_protocol``, unit ``gather_issue`` (every granted burst issued)
   * - S2
     - Pre-found candidates of two size classes overlap in a nearly full
       accumulator. A one-vector block is granted from the top of a 32-vector
       candidate, which is then granted to another row.
     - Silent corruption
     - Every candidate that overlaps a granted block is withdrawn before the next
       grant, and search results in flight that overlap it are discarded.
     - Unit ``fair_arb`` (block overlap in both orders, checker rule that no two live blocks overlap)
   * - S3
     - Eight dimension-1,024 rows hold the whole accumulator for thousands of
       cycles, and an idle queue's small job waits behind seven waiters.
     - Missed targets 2 and 4
     - Rows are reduced in slices of at most 256 elements, each slice running the
       row's whole nonzero list in CSR order, so a block is at most 8 vectors. Eight
       vectors per queue are reserved and the rest are shared.
     - Top-level ``formats`` and ``target2_fair`` (dimension-1,024 rows in four slices), ``target4_latency``, unit ``fair_arb`` (reserved vectors)
   * - S4
     - With two-nonzero bags a chunk of eight nonzeros holds one row, so a small
       queue stages only six nonzeros and the wide queue takes most of the port.
     - Missed target 2
     - A chunk holds eight consecutive nonzeros of a job across row boundaries,
       shared by the streams. The default quantum is 8 beats.
     - Unit ``csr_stream`` (chunks shared across rows), top-level ``target2_fair``
   * - S5
     - Empty rows go straight to the output writer, so a job of a million empty
       rows takes the write port from every other queue.
     - Missed fairness
     - An empty row slice is a request through the arbiter with no gather beats,
       charged its write beats, and its token reaches the output writer only after
       the grant.
     - Unit ``fair_arb`` (empty requests charged), top-level ``empty_row``
   * - S6
     - A chunk cap of one passes the dispatch check, but the first row cannot take
       the last chunk before it owns a block, so the job never starts and quiesce
       never completes.
     - Hang
     - The minimum chunk cap is two. A job is rejected at dispatch below it, and a
       cap lowered during a job never acts below two.
     - Unit ``desc_fetch`` (chunk cap below 2 rejected), unit ``csr_stream`` (cap 2 runs to the end)

Closure review
--------------

The cases below were found while closing the targets, by a code read of the
arbiter, by the target and random top-level tests and by the corner tests.
Cases C12 to C17 were first listed as known issues and fixed later.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - The scheduler picks at most every second cycle. A dimension-32 BF16 row is
       one beat, so fifteen such queues cannot take their share of a busy port,
       and one queue of one-beat rows never passes half of it.
     - Missed targets 2 and 3
     - One grant every cycle. A queue keeps its turn for back-to-back grants, and
       the turn moves to the next eligible queue without a lost cycle. Caps,
       tags, slots and block candidates are checked against counts that already
       hold the grant of the cycle before.
     - Unit ``fair_arb`` (``grant_rate``), top-level ``target2_fair``
   * - C2
     - The path from the streamer's offer to ``req.take`` takes 430 ps more than
       the 2,083 ps period in unit synthesis.
     - Missed clock
     - The streamer pushes every request from flops into offer registers of the
       arbiter, one small queue per stream, and the arbiter picks only from them.
     - ``syn/unit_timing.sh hgm_fair_arb``
   * - C3
     - A four-cycle pick deferral and a deficit bank of up to 127 beats were added
       to cover late offers. Neither is inside the deficit bound, so a queue could
       take more than one credit plus its largest request in a round.
     - Broken fairness bound
     - Both are removed. The deficit stays within the specification's bound, which
       the arbiter checker asserts and the bounded-grant proof covers.
     - Proof ``formal_fair_arb_drr_bound``, unit ``fair_arb``
   * - C4
     - A dimension-32 queue offers one request at a time and a stream can be picked
       again only nine cycles after its previous pick, so the queue lacks an offer
       on about a fifth of its turns (12.40% share error).
     - Missed targets 2 and 3
     - Every stream pushes into its own two-entry arbiter queue under credit and
       holds four requests in all. The refill picks streams with room and a landed
       chunk, and streams that hold fewer requests first.
     - Unit ``csr_stream_full`` (target 2 shape), top-level ``target2_fair``
   * - C5
     - With sixteen busy queues the dimension-1,024 queue runs ahead and holds 13
       to 18 of the 64 chunks, and up to eight small queues hold one or none and
       lack offers for up to about 1,300 cycles.
     - Missed target 2
     - A job takes a new chunk while it holds fewer than its queue's share
       ``max(floor((CSR_CHUNKS - n) * WEIGHT / W), 2)``, with ``n`` busy
       queues and ``W`` their weight sum, and beyond it only while the pool
       has more free chunks than the jobs under their share may still take.
       Rows that own a block are held to it as well, except for the kept-back
       chunk, so the deadlock rules are unchanged.
     - Unit ``csr_stream_full`` (share error and longest offer gap), top-level
       ``target2_fair``, ``weighted_shares_bags`` and ``race_long_row_share``
       (both builds)
   * - C6
     - A bad descriptor's abort releases its job slot before the fault record is
       written, so QUIESCED and the queue's IDLE bit are set while it is still
       ABORTING.
     - Wrong status
     - The register block counts an ABORTING queue as busy for IDLE and QUIESCED.
     - Top-level ``quiesce_abort`` (both builds), unit ``regs``
   * - C7
     - An abort that begins just after a vector leaves the aligner in the middle of
       a request makes the aligner checker report a broken vector order.
     - False alarm
     - The checker watches the open request for its abort until its next vector.
     - Top-level ``random_s1`` and ``reduced_random_s9``, unit ``align_conv``
   * - C8
     - An abort that arrives while the output writer's item queue is full loses the
       marker that closes the aborted slice. Later slices of other queues are then
       paired with the wrong items and written as zeros.
     - Silent corruption
     - The marker waits for room before the slice closes, and two checker
       assertions guard the pairing.
     - Unit ``out_writer`` (abort with a full item queue), top-level ``write_fault_isolation`` and ``reduced_random_s3``
   * - C9
     - One-beat rows hold each of the 128 tags until the beat is released in ring
       order behind the slowest beat of its window, about 395 cycles at the target
       latency spread, so they reach about 0.32 grants per cycle, not the 0.42 of
       the plan.
     - Missed throughput
     - A gather ID is now freed when its burst's last beat lands, with the
       burst's metadata kept per return slot, so no ID waits for ring-order
       release. The requirements fix 128 bursts outstanding, so one-beat rows
       stay near 0.43 grants per cycle (G5).
     - Top-level ``util_sweep_short`` (a known failure) and ``decerr_reuse``

   * - C10
     - A stray R beat arrives on a gather ID in the same cycle as the burst table
       write of that tag, one cycle before its AR. It lands as the first beat of
       the new burst, the burst's own beats shift by one slot and the last one
       is dropped.
     - Silent corruption
     - The return buffer samples whether the tag is outstanding in the cycle the
       beat arrives, so a tag written in that cycle is not yet outstanding.
     - Unit ``return_buf`` (stray beats on the tag being written), proof ``formal_return_buf_unknown_id`` without the earlier exclusion, top-level ``reduced_stray_ids``
   * - C11
     - The arbiter checker compared every shared-block grant with the design's
       own waiter head, so a fault in the waiter order went unseen (a surviving
       planted fault).
     - Missed check
     - The checker keeps its own arrival order of the waiters, and a directed
       test serves an older waiter ahead of a younger one whose block fits first.
     - Unit ``fair_arb`` (``waiter_order``), mutant M28
   * - C12
     - A client keeps an eighth burst on one memory-port ID. The three-bit
       count of that ID wraps to zero, the next response on the ID is dropped
       as a stray, and the client waits for it forever. The clients stay
       within seven today, so the fault was latent.
     - Hang
     - A request leaves its client's skid buffer only while its ID has fewer
       than seven bursts, counting the one in the AR or AW skid buffer. A held
       read client does not block the other one.
     - Unit ``mem_port`` (eighth burst on one ID, deep IDs)
   * - C13
     - A slave returns an R beat on a gather ID whose AR still waits for
       ``m_gather_arready``. The tag is live, so the beat lands as the first
       beat of the burst and the burst's own last beat is dropped. Only a
       slave that breaks AXI can do this.
     - Silent corruption
     - Every tag has a sent flag, cleared by its table write and set by its AR
       handshake. A beat on a tag that is not yet sent is dropped as an
       unknown ID.
     - Unit ``return_buf`` (stray beats while the AR waits), proof ``formal_return_buf_unknown_id``
   * - C14
     - The gather issuer's page array and the return buffer's output FIFO have
       three entries behind a two-bit index. The flat synthesis read leaves the
       fourth code of each undriven (718 bits), so the netlist may read
       anything there.
     - Undriven nets
     - The page array now holds two pages, because no row of at most 4 KB
       reaches a third, and the checker asserts that no request needs one.
       The output FIFO is an ``hgm_fifo``, which reads its last entry for an
       unused code when its depth is not a power of two. The checker asserts
       that its indices stay below 3.
     - ``make elab``, whose reduced read maps every memory to flops and fails
       on an undriven bit, units ``gather_issue`` and ``return_buf``
   * - C15
     - A chip reset holds ``rst_n`` low for one cycle while a queue aborts. The
       fault manager clears the aborted jobs in reset, as it must, but the
       checker's copies of the previous cycle were not reset, so it compared the
       first cycle after the reset with the cycle before it and reported jobs
       dropped without a release (``a_jobs_held``).
     - False alarm
     - The checker's previous-cycle copies take the design's reset values in
       reset.
     - Unit ``fault_mgr`` (one-cycle reset in mid-abort), top-level ``random_stall_s4``
   * - C16
     - A queue reset takes over an abort after its fault record has gone to the
       output writer. The record is still written, but no fault event is raised,
       so ``CNT_FAULTS`` misses it and the fault registers keep the older record.
       The count is also lost when the reset comes after the record's write while
       a job dispatched during the abort still drains. A reset in the first cycle
       of the record request lets the request through while the queue flushes.
       A trial arbiter with a three-entry grant queue showed it in
       ``random_s1``, where ``CNT_FAULTS`` of queue 3 read 10 and the model
       expected 11.
     - Wrong count
     - Every fault record whose write completes raises one fault event and loads
       the fault registers, in any queue state. An event held back for a
       draining job is raised when a queue reset or a new fault ends the abort.
       The request is withdrawn in the cycle of a queue reset. A checker
       assertion (``a_record_counted``) matches fault events against written
       records.
     - Unit ``fault_mgr`` (three queue-reset cases), top-level ``random_s1``, ``reset_abort`` and ``random_stall_s4``
   * - C17
     - A chip reset holds ``rst_n`` low for one cycle while the CSR streamer's
       row-pointer RAM grants a fetch. The grant comes from the state before the
       reset and the fetch valid is cleared in reset, as it must be, but the
       checker compared that valid in the first cycle after the reset with the
       grant of the reset cycle and reported a lost fetch
       (``a_data_follows_grant``).
     - False alarm
     - The checker compares the valid with its own copy of the last cycle's
       grants, which is cleared in reset. The streamer checker's copy of the
       abort mask is cleared in reset as well.
     - Unit ``csr_stream`` (one-cycle reset with a row-pointer fetch granted), top-level ``reset_traffic``

Review of the gather-ID change
------------------------------

Rows of one and two beats measured a third of the port while a gather ID was
held until its beats were released in ring order. The design was changed so
that an ID is freed when its burst's last beat lands, and the burst record
stays with the burst's first slot until release. One reader who had no part in
the change reviewed it against the requirements and the plan.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - G1
     - A one-beat burst of job J is accepted, written and its ID freed in the
       cycle after, and the abort of J reaches the return buffer in the first
       of those cycles. A mark on landed records misses the slot, a mark on
       dead IDs comes too late, and the beat is released into a block that may
       already belong to another queue. A burst with some beats landed fails
       the same way.
     - Corruption
     - Every record carries its job slot's one-bit generation, and an abort
       advances it, so the release drops every record of an aborted job whole.
       A record written in the first cycle of an abort is stamped with the
       generation after that cycle. An abort that finds only stale records of
       the slot keeps the generation, and no job is dispatched into a slot
       while the ring holds any of its records (the fence).
     - Unit ``return_buf`` (aborts in the cycle before, of and after a landing
       of one-beat and multi-beat bursts, ``case_flush_in_fault_abort``,
       ``case_second_reset``, ``case_entry_at_abort``), unit ``desc_fetch``
       (fence), protocol models, proof ``formal_return_buf_records``, top-level
       ``random_s1`` and ``repeat_faults``
   * - G2
     - Queue A's burst on ID 5 takes DECERR on its last beat, ID 5 is freed and
       issued to queue B. A fault or abort lookup through a stale owner copy
       faults B, or marks B's burst dead so that B's row loses a term or never
       finishes.
     - Wrong tenant faulted, hang
     - The ID table keeps the owner (queue and job slot) and is read in the
       landing stage with the beat. It is written with the burst entry, armed
       at the AR handshake and checked against RLAST. The interface states
       what a stray beat on a freed and reissued ID can do.
     - Unit ``return_buf`` (errors on first, middle and last beats with the ID
       reused at once), top-level ``decerr_reuse``, proofs ``formal_return_buf_id_reuse``
       and ``formal_return_buf_unknown_id``
   * - G3
     - A three-beat request is granted slots 100 to 102 and the abort arrives
       before its AR. If the issuer drops the burst, slot 100 is never filled,
       the release stops for every queue and the ID leaks.
     - Hang
     - The issuer issues every granted burst, and the release drops it by its
       record.
     - Unit ``gather_issue`` (aborts), top-level ``held_ar_abort`` (AR held
       back across a queue reset)
   * - G4
     - Queue A with a slot cap of 32 holds 24 landed slots of a faulted job
       behind another queue's slow beat. Returning the slot count at drain lets
       A take 24 more and hold 56 slots against its cap until the head passes.
     - Cap invariant broken, isolation
     - A queue's slot count comes back only when the head releases or drops
       its slots, and its beat count at landing. No count is cleared by an
       abort.
     - Arbiter checker (slot cap) in every top-level test, top-level
       ``repeat_faults`` and ``target3_isolation``
   * - G5
     - The budget counted only the memory latency. An ID is held about 298
       cycles from grant to reuse, so two-beat rows reach about 0.86 and
       one-beat rows about 0.43 beats per cycle, and most rows of up to 64
       bytes take two beats at a 4-byte offset.
     - Missed rate not stated
     - The interface gives both figures and their dependence on alignment.
     - Top-level ``util_sweep_short`` (FP32 dimensions 16 and 32 and BF16
       dimensions 32 and 64, aligned and at a 4-byte offset)

Streamer progress and area
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - An older job runs while the younger job of the queue is aborted. A
       stream's offer queue holds the first request of an older-job row that
       needs an accumulator block, with an entry of the aborted job behind it,
       and both of the queue's blocks are held, one by a stalled older row and
       one by a row of the aborted job. The aborted job's blocks are freed
       only at the release, the stalled row gets no refill while the abort is
       live, and the streamer reported drained only once the arbiter had
       dropped the aborted entry, which could only leave after the older
       request in front of it. A segment store two entries shorter reached
       this within the random phase of the full-size streamer test, and the
       shipped depths can reach it too.
     - Hang
     - The streamer's drain waits only for aborted entries at the front of
       each offer queue. An aborted entry behind a live one is left to the
       arbiter, which keeps its kill mark past the release. The buffer depths
       are parameters of the streamer, and its progress argument is written
       down.
     - Unit ``csr_stream_min`` (every buffer at depth one, random phase),
       ``csr_stream_full``
   * - P2
     - Nothing bounds how far a queue's four streams drift apart. A stream
       that runs ahead starts rows of the younger job and takes grants and
       blocks from the rows of the older one, so the older job completes
       late, the next dispatch waits for its job slot, and every stream can
       run dry. Target 1 fell from 92.51% to 91.73%.
     - Missed rate
     - Row starts of a queue's younger job are held back while two or more
       streams still hold work of the older job, and with one left only the
       younger stream on the lowest row may start. Requests after a row's
       first are never held.
     - Top-level ``target1_util`` (94.52% at the stated seed when the hold
       was added, 94.97% over six latency draws, 95.29% on the present
       streamer)

   * - P3
     - At full size ``make synth`` gave the fair arbiter 103,467 cells against
       a budget of 60,000, most of it flops holding per-stream offers, costs
       and deficits and per-queue tables for 64 streams.
     - Missed area budget
     - Request costs are derived from the offer head, one deficit is worked
       out per queue, the block owners and row bases sit in register files,
       rooms are computed once per queue and one multiplier computes the
       queues' credits in turn. Unit synthesis gives 70,114 cells, and
       71,467 with the credit scan's marks, still over the budget (see the
       README's known issues).
     - ``syn/unit_timing.sh hgm_fair_arb rtl/arb.f`` at full size, unit
       ``fair_arb``
   * - P4
     - At full size ``make synth`` gave the CSR streamer 396,669 cells against
       a budget of 200,000. Most of it was flops: the cursor of each of the
       64 streams, full 32-bit rows in every staged request, offer and block
       owner, and the walker, row-pointer reader and two stores of every
       queue.
     - Missed area budget
     - The stream cursors and the refill pipeline's per-job constants sit in
       register files. An idle stream starts its next row with a pick that
       reads the row and makes its first request, so the cursor RAM adds no
       cycle to the take-to-replacement loop. Staged requests, offers and
       block owners keep 8 low row bits, which the walker compares together
       with the job slot. The stores keep each entry's job as per-job counts,
       the row-pointer readers share one pick of the last pointer, and the
       walker reads its row count from the job slot. Unit synthesis gives
       262,470 cells, still over the budget (see the README's known
       issues), and the offer supply of target 2's shape fell from 0.937 to
       0.932 requests per cycle on the same draws.
     - ``syn/unit_timing.sh hgm_csr_stream rtl/csr.f`` and
       ``syn/module_stat.sh`` at full size, units ``csr_stream``,
       ``csr_stream_full`` and ``csr_stream_min``, top-level ``stream_lag``
       tests (rows whose low 8 bits alias across jobs)

Review of weighted accumulator sharing
--------------------------------------

The first build shared the accumulator space beyond each queue's reservation in
arrival order, which is not sharing by weight, and its waits had no stated
bound. The design was changed so that the shared space is divided by weight
among the queues with work, with waiters under and over their share. One
reader who had no part in the change reviewed it against the requirements and
the plan.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A1
     - Reduced build. Queue A (weight 1, ``CAP_ACC`` 8) holds its reserved block
       and its next row needs 8 shared vectors, so A becomes the first waiter.
       Its cap fails every cycle, no other queue may take shared space, and the
       shared space empties and stays idle. An abort, queue reset or disable of
       A's waiting job leaves the lockout for good.
     - Starvation, hang of the shared space
     - The first waiter is the oldest eligible waiter, that is within its caps
       and with its job not being aborted. A waiter that is not eligible is
       passed over and keeps its age. A waiter leaves when its request is
       granted or withdrawn by an abort or a queue reset. A disabled queue's
       dispatched jobs go on waiting and finish (see P4).
     - Top-level ``reduced_acc_passed_over``, unit ``fair_arb``
       (``waiter_order``, a waiter held by its own cap), checker rule that a
       waiter passed over is not eligible
   * - A2
     - The plan sized a row's block as ``ceil(dim/32)`` vectors rounded up, so a
       dimension-1,024 row would take a 32-vector block, the whole shared space
       of the reduced build.
     - Plan text wrong
     - None in the design, which already slices. A row over 256 elements is
       reduced in slices, each its own pass with a block of at most 8 vectors,
       and no slice takes a second block. The plan now says so.
     - Top-level ``acc_weighted_shares`` (its dimension-1,024 queue),
       ``three_slices``, ``formats`` and ``target2_fair``
   * - A3
     - Queue B's four one-vector rows of 10,000 nonzeros sit at vectors 31,
       23, 15 and 7, and queue A waits for an aligned 8-vector block. No
       aligned region empties for about 360,000 cycles while 28 vectors are
       idle, and ``WEIGHT`` 0 on B makes the wait endless.
     - Starvation
     - The first waiter claims the aligned region of its size with the fewest
       vectors in use. No new block is placed in the claim, and allocation goes
       on outside it. ``WEIGHT`` and ``QUANTUM`` are at least 1, so every row
       slice in the claim keeps moving. The Interface bounds the wait from the
       claim by the remaining nonzeros of the row slices in it.
     - Top-level ``reduced_acc_claim_bound``, unit ``fair_arb`` (``waiters``
       checks each wait from a claim against the bound), checker rule that
       nothing is placed inside a claim
   * - A4
     - Sixteen queues at equal weight, a share of 8 vectors each. Queue Q's
       under flag is stale at 7 vectors, and Q takes a freed block in every
       cycle until the rotation reaches it, ending near 14.
     - Shares off weight
     - A queue's under flag is cleared at each grant of a shared block, and a
       compare that overlaps such a grant is dropped, so a queue takes at most
       one shared block per compare.
     - Top-level ``acc_equal_shares``, checker rules that an under flag comes
       from a share test after the queue's last shared grant and that no queue
       over its share takes shared space while an eligible waiter under its
       share waits

Review of the pause and cap rules
---------------------------------

Four register settings and resets could stop work, and each has a top-level
test in both builds:

* a ``WEIGHT`` or ``QUANTUM`` of 0 paused a queue that kept its staged chunks,
  which filled the pool for every queue (``race_weight_chunks``);
* a ``CAP_CHUNKS`` cut below the chunks held left the row slice in the walker
  without a chunk (``race_cap_chunks_walker``);
* a lowered ``CAP_ACC`` was stated to stop rows that already held blocks
  (``race_cap_acc``);
* a queue reset reported done before its shared blocks were swept
  (``race_reset_done_access``).

The design was changed so that weights are at least 1, the chunk cap bypass
belongs to the row slice that owns a block, a lowered ``CAP_ACC`` stops new
blocks only, and a queue reset is done when its last resource is free. One
reader who had no part in the change reviewed it against the requirements and
the plan.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - ``CAP_CHUNKS`` is 1 at dispatch, or 1 is written in mid-job. The first
       row has no block and may not take the last chunk under the cap, so
       nothing is staged, the job never ends and quiesce never reports.
     - Hang
     - The floor of 2 that the Interface already stated is part of the rule.
       Dispatch rejects a job against a lower cap, and a running job's
       effective cap is at least 2.
     - Top-level ``race_cap_chunks_floor`` (``CAP_CHUNKS`` written 0, 1 and 2
       in mid-job and before dispatch)
   * - P2
     - A dimension-512 FP32 row has two slices of 8 vectors, and ``CAP_ACC``
       is 8. Slice 1's chunks pass the cap because the row owns slice 0's
       block. Slice 0's block then goes to row r1, which needs a chunk that
       slice 1 holds, while slice 1 waits for the block that r1 holds.
     - Hang
     - The cap bypass, the kept-back chunk and the ``CAP_ACC`` exemption are
       keyed on the row slice that owns the block. A later slice's chunks are
       taken as for a row without a block, and its first request obeys
       ``CAP_ACC``.
     - Top-level ``race_slice_chunks_s1`` to ``race_slice_chunks_s10``
       (two-slice rows at a ``CAP_ACC`` of one block with a small chunk cap,
       two of the seeds in ``make test``)
   * - P3
     - A 2,000-nonzero dimension-1,024 row at its beat-cap floor issues one
       nonzero per round trip. Its chunks pass the cap, its stream prefetches
       all 48 unreserved chunks, and every other queue stops when its
       current rows end.
     - Shares off weight, broken cap
     - A queue at or above its chunk cap takes only its own kept-back chunk,
       and only for the row slice that owns a block, so it holds at most one
       chunk beyond its cap.
     - Top-level ``race_long_row_share`` (the long row beside busy queues,
       beat shares against weights), streamer checker assertion of the bound
       at each chunk grant
   * - P4
     - Queue A's staged rows wait for shared blocks and software clears
       ``ENABLE``. The waiter rule withdrew disabled queues and counted only
       enabled ones as eligible, so those rows never get a block and the job
       never ends.
     - Hang
     - ``ENABLE`` gates only descriptor fetch and dispatch. It is no longer a
       withdrawal or an eligibility term, and the dispatched jobs of a
       disabled queue wait, take blocks and finish as before.
     - Top-level ``race_disable_waiters`` (``ENABLE`` cleared while rows of
       the queue wait for shared space, every dispatched job checked against
       the model)

Other changes to the plan
-------------------------

The arbiter's offer registers hold only the fields that arbitration reads (job,
beats, bursts, accumulator class, write beats, flags and a payload slot). The
rest of each request goes into a payload RAM that the streamer writes when it
pushes the offer and the arbiter reads on the grant, so the 128 offer registers
of the full build no longer hold the 165-bit request. The joined grant bypasses
the grant queue while it is empty, so a grant reaches the gather issuer in the
same cycle as before, and the queue holds at most two grants, as the skid did.
``make unit-fair_arb`` checks every granted request whole against the one the
testbench pushed, and the four target tests gave the same figures as before.

The CSR streamer keeps the row and segment queues of its streams and the
row-pointer beats in register-file RAMs. ``make unit-csr_stream`` and
``make unit-csr_stream_full`` cover them, with their own checkers on every store.

The plan shared the return buffer's slots only through each queue's
``CAP_SLOTS``. With the ring full, every queue's beat rate follows the slots it
holds, so in target 2 with two-nonzero bags the queue of dimension-1,024 rows
held about 57 slots against 31 for the others and took 10.9% of the beats
against 6.25%. The arbiter now keeps a slot share of every queue by weight and
limits a queue to it while slots are short and a queue waits for an
accumulator block (see Hingham-SpMM Interface, Return-buffer slots).
``target2_short_bags`` passes at 1.28%, and the ``formal/slot_share`` proofs
check the share and the limit. The ``slot_share_*`` tests run with the limit
acting in 17% to 82% of their measured cycles, as counted by a bound probe.
``slot_share_progress`` and ``_changes`` (limit acting in 25% to 45%) show that
every queue keeps progressing under it. ``slot_share_fast_queue`` and
``_fast_pair`` (17% to 82%) measure the port's use while the limit holds a fast
queue near its share and the other queues cannot use their slots.
``fast_queue`` fails in both builds, with the port 88.71% busy against target
1's 90% and, in the reduced build, 9.38% below the fast queue alone.
``fast_pair`` fails in the full build at 85.56% and passes in the reduced
build. These are known issues.

The row-context table of the plan is not built. Every burst table entry carries
the request's metadata (queue, job, row, slice, weight, block, mode and formats),
and the metadata travels with each beat and vector to the output writer. This
removes a table that several units would read at different times, and with it the
class of hazard that case R8 shows.

The plan left the reuse of memory-port IDs open. The memory port keeps a count of
outstanding bursts per ID, so a client may issue several bursts on one ID and
relies on AXI's in-order rule for them. A request that would be the eighth on
its ID is held back. The gather port still gives every outstanding burst its
own ID.

The plan timed each unit's layout run with the block's own port budget of 30%
of the period on every port, and took a path between two units as checked in
two halves. The two halves can then take 1.4 periods together, and the 40 ps
between the two minimum delays is checked by neither run. Internal boundaries
are now budgeted so that the sender's and the receiver's shares add up to one
period (see Hingham-SpMM Architecture, Layout), and ``rst_n`` is timed after
buffering. The change exposed input-to-output paths through units and
handshakes gated by ``rst_n`` that had been checked against a budget they
could not meet in the assembled block. No unit now has a path from an input
to an output. Readies come from flops, with a skid at the receiver where the
ready depended on a valid or on the abort inputs. Credits that return late
only delay the sender, so the arbiter's take and drop are registered and each
stream has a third offer entry to cover that cycle. Every unit drives its
drain report from a flop, so the fault manager, which waits four cycles after
every change of an abort before it reads the reports, sees all eight as one
picture of the previous cycle. The configuration lookups are answered from a
register. Every internal handshake gated by ``rst_n`` follows a registered
copy. ``syn/unit_timing.sh`` at full size then has no failing output and no
failing reset path in any unit, and the release sweeps
(``race_release_sweep``, ``race_reset_release_sweep``) check aborts and queue
resets that end at every cycle of a job's traffic.
