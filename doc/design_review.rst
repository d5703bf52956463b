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
     - TESTS_R1
   * - R2
     - Job n is valid and job n+1 has a bad window. A queue-wide abort drops n's
       rows, writes one record for n+1 and resume skips n. The same happens with a
       write error on n after n+1 was fetched.
     - Hang
     - A fault belongs to a job. The abort covers the faulting job and any younger
       one, and an older job finishes and completes first. The fetch index is kept
       apart from head, head advances at completion, and resume fetches the younger
       descriptors again.
     - TESTS_R2
   * - R3
     - With minimum accumulator and chunk caps, the row that owns the only block
       needs a chunk while rows without a block hold every chunk.
     - Hang
     - One chunk per queue is kept for rows that own a block, and rows without a
       block never take the last chunk under the cap.
     - TESTS_R3
   * - R4
     - A burst returns every beat with SLVERR and its beats are dropped unfilled.
       Release stops at the empty slot, or passes it and frees slots that late beats
       then overwrite.
     - Hang or corruption
     - An error beat fills its slot with an error flag. A slot is released or
       dropped only once filled.
     - TESTS_R4
   * - R5
     - Software lowers the slot or accumulator cap below one request of a running
       dimension-1,024 job. Nothing of the job can issue again, and a held grant can
       issue over the cap.
     - Hang, broken cap
     - A cap never takes effect below the largest request of a dispatched job, and
       a held grant re-checks the caps every cycle.
     - TESTS_R5
   * - R6
     - A BF16 row at a 260-byte stride needs 4 or 5 beats depending on the column,
       but the address was formed only after the grant, so 4 slots were reserved for
       5 beats.
     - Corruption or hang
     - The CSR streamer forms the low 12 bits of every staged address, so each
       request carries its beat count and 4 KB crossing. The issuer checks that its
       full address agrees.
     - TESTS_R6
   * - R7
     - One queue with aligned one-vector rows gives a spacing of four vectors against
       a 6 to 12 cycle accumulate loop, so the interlock stalls.
     - Missed throughput
     - The accumulate loop is at most 8 cycles with forwarding. One-beat rows are tag
       bound at about 0.42 grants per cycle, which spaces their hits about 9 cycles
       apart.
     - TESTS_R7
   * - R8
     - A tag is granted again as soon as its beat is released, and the issuer
       rewrites the burst table while the old beat is still in the converter.
     - Corruption
     - The return buffer reads the burst metadata at release and carries it with
       the beat, and frees the tag only after that.
     - TESTS_R8
   * - R9
     - One grant per cycle closes a loop through the free-block search, the
       queue pick and the bitmap update, about 4.5 ns against 2.08 ns.
     - Missed clock
     - The arbiter is pipelined with one pre-found block per size class, and one
       grant every second cycle is accepted.
     - TESTS_R9
   * - R10
     - Fifteen queues hold every large accumulator region and the idle queue's
       eight-nonzero job loses the race for a block about one time in nine.
     - Missed target 4
     - Waiting queues get accumulator space in arrival order through a waiter FIFO.
     - TESTS_R10
   * - R11
     - Target 1 closes only if the slowest beat of each 512-beat window stays under
       1.18 us, and target 2 only with a quantum of at most 32 beats and a deficit
       kept while a queue is blocked.
     - Missed targets 1 and 2
     - Target runs use latency uniform between 400 and 800 ns. The quantum is at
       most 32 beats per weight unit and the deficit is kept while the queue has
       work.
     - TESTS_R11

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
     - TESTS_S1
   * - S2
     - Pre-found candidates of two size classes overlap in a nearly full
       accumulator. A one-vector block is granted from the top of a 32-vector
       candidate, which is then granted to another row.
     - Silent corruption
     - Every candidate that overlaps a granted block is withdrawn before the next
       grant, and search results in flight that overlap it are discarded.
     - TESTS_S2
   * - S3
     - Eight dimension-1,024 rows hold the whole accumulator for thousands of
       cycles, and an idle queue's small job waits behind seven waiters.
     - Missed targets 2 and 4
     - Rows are reduced in slices of at most 256 elements, each slice running the
       row's whole nonzero list in CSR order, so a block is at most 8 vectors. Eight
       vectors per queue are reserved and the rest are shared.
     - TESTS_S3
   * - S4
     - With two-nonzero bags a chunk of eight nonzeros holds one row, so a small
       queue stages only six nonzeros and the wide queue takes most of the port.
     - Missed target 2
     - A chunk holds eight consecutive nonzeros of a job across row boundaries,
       shared by the streams. The default quantum is 8 beats.
     - TESTS_S4
   * - S5
     - Empty rows go straight to the output writer, so a job of a million empty
       rows takes the write port from every other queue.
     - Missed fairness
     - An empty row slice is a request through the arbiter with no gather beats,
       charged its write beats, and its token reaches the output writer only after
       the grant.
     - TESTS_S5
   * - S6
     - A chunk cap of one passes the dispatch check, but the first row cannot take
       the last chunk before it owns a block, so the job never starts and quiesce
       never completes.
     - Hang
     - The minimum chunk cap is two. A job is rejected at dispatch below it, and a
       cap lowered during a job never acts below two.
     - TESTS_S6
