Hingham-SpMM Verification Plan
==============================

Hingham-SpMM is tested against its specification, the Hingham-SpMM
Interface document. Expected values come from a transaction-level model or an
independent implementation, never from the RTL. Where the RTL and the model
disagree, the specification decides which one is fixed.

Levels
------

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Level
     - Scope
     - Run with
   * - Unit testbenches
     - The hardest units alone: the FMA lane, the return buffer, the fair
       arbiter, the aligner and converter, and other units where the top level
       reaches a corner only rarely. Random stimulus on fixed seeds,
       backpressure, reset in mid-traffic and an access in the first cycle
       after reset. Expected values from a model in the testbench or a
       generated file
     - ``make unit-<name>``, all of them in ``make test``
   * - Top-level harness
     - ``hgm_top`` in a C++ Verilator harness with an AXI4 memory model that
       serves both ports, an AXI4-Lite driver and a scoreboard
     - ``make test``
   * - Transaction-level model
     - A C++ model written from the specification. It predicts every output
       row, completion record and fault record of a job, and the set of
       faults a job may record
     - linked into the harness
   * - Cross-check
     - The model's arithmetic against independent references on generated
       sets (see `Cross-check`_)
     - ``make cross-check``
   * - Formal
     - SymbiYosys proofs at small sizes, each stating its sizes and, when
       bounded, its depth. Each proved property is also written as concurrent
       SVA and runs in simulation
     - ``make formal``
   * - Protocol models
     - Murphi models of the gather, return and abort protocol at the smallest
       size at which requests collide. Each counterexample they found is a
       directed test
     - ``make model``
   * - Mutants
     - 38 one-line RTL faults, 30 drawn across the units and 8 chosen in
       the CSR streamer, each applied to a copy and run against the test
       named in the mutant table (see `Mutants`_)
     - ``make mutants``
   * - Coverage
     - Line and branch coverage of the RTL over the unit and top-level tests,
       and the cover points below (see `Coverage`_)
     - ``make coverage``

Top-level tests
---------------

Every top-level test runs ``hgm_top`` against the transaction-level model and
checks every output row bit for bit, every completion and fault record, the
fault registers and the counters. Tests marked "both" also run on the reduced
build with a ``reduced_`` prefix. Run one with ``make top-<name>``.

The harness also fails a test when a queue with work shows no progress for
20,000 cycles. A queue has work while it is enabled, not quiesced, FAULTED or
resetting, has a nonzero weight and quantum, and holds a job whose doorbell has
been written and whose record has not arrived. Progress is a record of the
queue, a gather AR or R beat inside one of its table windows, a read of its
ring or CSR arrays, or a write of its outputs or records. The limit is twice
the sum of target 4's bound for a whole job under full load (7,520 cycles) and
the abort bound (2,000 cycles), to leave room for the longer latencies, stall
bursts and larger quanta that the tests use.

.. list-table::
   :header-rows: 1
   :widths: 24 8 44 24

   * - Test
     - Builds
     - Stimulus
     - Check
   * - ``fp32_single``, ``fp32_random``, ``formats``, ``special_values``, ``empty_row``, ``empty_job``, ``align_4k``, ``three_slices``
     - full, some both
     - Directed jobs over every format, mode and output format, empty rows and
       jobs, rows straddling 4 KB, dimensions 513 to 768, infinite, NaN and
       subnormal weights
     - Outputs and records against the model
   * - ``random_s1`` to ``random_s3``, ``random_s9``
     - both
     - Random queues, weights, quanta, caps, windows and jobs, with every
       fault kind injected, cap writes and short cap cuts, queue resets,
       quiesce and one chip reset followed by a register read in the first
       cycle after it. The seed is the number in the name
     - Every job, record, fault register, DOORBELL and counter. Each job's
       own time, from its doorbell or its queue's previous record, is within
       the round trips that the caps in force allow (not checked in the
       ``random_stall`` tests). The bound runs the job's row slices through
       the queue's eight reserved vectors alone, because the Interface
       promises a shared block only after a wait for shared space. When a
       younger job of the queue has been submitted, the job's busiest stream
       is taken to get one grant in four
   * - ``random_stall_s4`` to ``random_stall_s6``, ``random_stall_s10``
     - full, reduced (s10)
     - The random tests with stall bursts on every channel of the three ports
       and stray responses on both memory ports (see `Stall plans`_)
     - As the random tests, and the stall checks of `Stall plans`_
   * - ``index_fault``, ``err_gather``, ``err_desc``, ``err_csr``, ``err_write``, ``desc_checks``, ``desc_limits``
     - full
     - Bad indices, SLVERR and DECERR on every port, every descriptor check
       and a decreasing row pointer, a one-row job with a short output stride
     - Fault records and the other queues' outputs
   * - ``abort_outstanding``, ``two_job_faults``, ``older_fault``, ``older_gather_fault``, ``write_fault_isolation``
     - both
     - Aborts with beats outstanding, faults of the older and the younger job
       of a queue, 40 write errors on one queue beside three busy queues
     - Abort time, records, resume, other queues bit-identical
   * - ``queue_reset``, ``reset_storm``, ``reset_abort``, ``chip_reset``, ``quiesce``, ``quiesce_abort``
     - both
     - Queue resets in ACTIVE, ABORTING and FAULTED, 30 resets among four busy
       queues, quiesce around a bad-descriptor abort, chip reset in mid-traffic
     - Reset completion, kept registers, no traffic while quiesced
   * - ``ring_wrap``, ``index_wrap``
     - full, reduced
     - Ring wrap with the doorbell rewritten, and 66,000 descriptors through one
       queue so that the 16-bit indices wrap
     - Record indices, FETCH, DOORBELL, HEAD
   * - ``cap_writes``, ``cap_mix``, ``weight_zero``, ``many_queues``
     - both
     - Caps swept to zero in mid-job, 40 cap rewrites with mixed block sizes,
       ``WEIGHT`` and ``QUANTUM`` written 0, sixteen busy queues
     - Cap assertions, a write of 0 to ``WEIGHT`` or ``QUANTUM`` (also with
       the upper bits set) reads 1, the queues written 0 finish beside a busy
       queue, a fault and a queue reset on such a queue complete, outputs
   * - ``write_stall``, ``stall_bursts``, ``stray_ids``
     - both
     - Output writes held until the return ring fills on one-beat rows, stalls
       of 16 to 64 cycles on every channel, responses on IDs that are not
       outstanding
     - No hang, outputs, the global error status
   * - ``registers``, ``register_stalls``, ``register_overlap``, ``register_held_b``
     - full, some both
     - Every register, delayed and overlapped AXI4-Lite channels, writes sent
       while BREADY is held
     - Read values, one response per access in order
   * - ``fault_count``
     - full
     - Every fault kind on eight queues in the same round beside four busy
       queues, with back-to-back reads of ``CNT_FAULTS`` and writes to the
       queue pages, faults while quiescing, and 12 queue resets swept across
       aborts, a third of them with the fault record's B outstanding
     - Every counter read between the records that must be counted and those
       seen, fault registers after each record and each reset, the other
       queues' outputs
   * - ``reset_traffic``
     - full
     - Chip resets of one to eight cycles with bursts outstanding on both
       ports, aborts draining, quiesce and a queue reset in progress, a record
       B outstanding, and a younger job aborting while its older job runs.
       Each reset is followed by a job set on six queues
     - Reset values, outputs, records and counters after each reset, no record
       or row write from before it, nothing left open
   * - ``bf16_short_rows``
     - full
     - BF16 output rows of dimension 256 with one, two and three nonzeros, and
       FP32 output rows of one nonzero, on eight queues at the target latency
     - Outputs against the model. The write rate is printed and has no limit
   * - ``held_ar_abort``
     - both
     - ``m_gather_arready`` held low while the first queue has granted bursts
       waiting, then a queue reset of that queue, and in a second round a bad
       index in its job. AR is released 2,000 cycles after the abort starts
     - No record for the reset jobs, the fault record, jobs run after the
       reset and the resume, other queues' outputs, nothing hangs
   * - ``decerr_reuse``
     - both
     - One-beat rows on six queues (four reduced), gather latency 400 to 600
       cycles with 30% quick bursts, so that the IDs run out and a freed ID
       comes back at once. Each of eight rounds poisons one nonzero with
       DECERR on the last beat of its burst, over one-beat rows and over
       two-beat rows at a 4-byte offset
     - The DECERR ID is on AR again within 64 cycles, only the poisoned job
       faults, its record names the row of the nonzero, the other jobs match
       the model, ``ERR_STATUS`` stays 0
   * - ``repeat_faults``
     - both
     - One queue with slot and beat caps of 24 (12 reduced) faults on a bad
       index in each of 24 jobs (10 reduced) while every other queue runs
       one-beat and four-beat rows, with 25% quick bursts
     - Every fault record and the fault registers, every abort counted in
       ``CNT_FAULTS``, the other queues' outputs, the slot cap assertion
   * - ``race_doorbell_wrap``, ``race_output_overlap``, ``race_cap_grant``,
       ``race_reset_record``, ``race_fault_write``, ``race_quiesce_abort``,
       ``race_reset_ports``, ``race_register_pairs``, ``race_several_faults``,
       ``race_disable_fetch``, ``race_reset_end``, ``race_reset_fault``,
       ``race_quiesce_fetch``, ``race_cap_dispatch``, ``race_weight_acc``,
       ``race_weight_chunks``, ``race_cap_chunks_held``, ``race_int_enable_fault``,
       ``race_cap_acc``, ``race_second_fault_pairs``,
       ``race_second_fault_sweep``, ``race_disable_desc_read``,
       ``race_quiesce_desc_read``, ``race_reset_doorbell``,
       ``race_reset_enable``, ``race_cap_floor_done``,
       ``race_cap_floor_running``
     - full, some both
     - Requests that meet on one register, address or resource, each in the
       same or an adjacent cycle where the ports allow it. The case of each
       test is given under `Concurrent requests`_
     - The outcome that the Hingham-SpMM Interface states for each case,
       outputs against the model, counters
   * - ``race_cap_chunks_walker``, ``race_cap_chunks_floor``,
       ``race_slice_chunks_s1`` to ``race_slice_chunks_s10``,
       ``race_long_row_share``, ``race_disable_waiters``,
       ``race_reset_done_access``
     - both
     - Register writes and queue resets that could stop a queue, each aimed
       at the state that would hang it. The case of each test is given under
       `Concurrent requests`_. ``race_cap_chunks_walker``,
       ``race_cap_chunks_held`` and ``race_slice_chunks`` run over seeds 1 to
       10, and two seeds of each are in ``make test``
     - Every dispatched job finishes with the model's results, and the
       outcome that the Hingham-SpMM Interface states for each case. The
       cycle watchdog of the harness is the failure for a hang
   * - ``stream_lag``, ``stream_lag_faults``, ``stream_lag_reset``,
       ``stream_short_churn``
     - both
     - Jobs of 300 to 2,000 rows in which one stream of the queue gets every
       long row and the other three get empty or one-nonzero rows, so that
       one stream falls far behind. The first job has 516 rows, so its last
       rows share their low 8 bits with the next job's first rows. Faults of
       the younger job while the older job's long rows run, faults in the
       older job's last rows, queue resets in mid-job, and churn of jobs of
       zero to three rows at the smallest caps with random faults and resets
     - Outputs and records against the model, completion order, fault code,
       row and nonzero, no record for an aborted younger job
   * - ``trace_weight_latency``
     - both
     - One-beat FP32 rows with BF16 outputs on queues 0 and 1 at quantum 1,
       so that a turn at credit 1 holds at most 3 grants, one long job per
       queue and a gather latency of 2 to 6 cycles. Queue 1 is raised from
       credit 1 to 8 and lowered back, 40 times by ``WEIGHT`` and 40 times by
       ``QUANTUM`` beside queue 0 at credit 1, and 40 times by ``WEIGHT``
       beside queue 0 at weight 4 with two-beat rows, each write at a random
       phase
     - A run of queue 1 longer than 3 bursts is a turn at the new credit. No
       turn at the old credit begins more than 20 cycles after the write is
       presented, counted as the Interface counts the start of a turn.
       Outputs against the model
   * - ``trace_weighted_shares``
     - both
     - Four-beat FP32 rows on every queue at weights 1, 2, 3 and 4 in turn,
       kept backlogged at the target memory spread
     - Each queue's beat share is within 5% (relative) of its weight share in
       two 100,000-cycle windows. Outputs against the model
   * - ``acc_weighted_shares``
     - both
     - Every queue kept backlogged at weights 1, 2, 3 and 4 in turn at the
       target memory spread, in two phases, with rows per job in proportion
       to the weight. In the first, the last queue runs FP32 rows of ``dim``
       1,024 (four 8-vector slices each) with 2 to 4 nonzeros, and every
       other queue alternates jobs of one- and two-vector rows with 12 to 24
       nonzeros and jobs of ``dim`` 256 with 4 to 12. Jobs of one- and
       two-vector rows alone stay within a queue's eight reserved vectors, so
       the jobs of ``dim`` 256 keep every queue asking for more than its
       share. In the second phase, every queue runs ``dim`` 256 only. The
       arbiter's ``shared_held`` is read in every cycle through a probe bound
       into ``hgm_top``
     - In each of two 100,000-cycle windows per phase, each queue's average
       shared vectors against ``S * WEIGHT / W``, within 5% (relative) in
       the first phase and within one block (8 vectors) in the second, and
       each queue's beat share within 5% (relative) of its weight share. The
       shared vectors held at once never exceed ``S``. Outputs against the
       model
   * - ``trace_instance_strap``
     - both
     - Every value of ``instance_id``, each set while ``rst_n`` is low, then a
       good job and one with mode 3
     - The ID register in the first cycle after reset, and both records
   * - ``trace_dim_limits``
     - both
     - Valid windows at ``dim`` 4 and 1,024 beside valid windows at 0, 3,
       1,025 and 2,047
     - ``DESC_WINDOW`` records for the windows outside the range, outputs of
       the jobs at the limits against the model
   * - ``acc_passed_over``
     - reduced
     - Eight-vector rows on all four queues, gather latency 10 to 60 cycles.
       Queue 3 keeps its reservation and three shared regions busy. Queue 1
       and then queue 2 take the last free region with a three-row job whose
       third row must wait. Queue 1's job takes SLVERR on its third burst
       after it took the region, and queue 2 is reset 300 cycles after its
       region was granted. An attempt in which the third row was not waiting
       as the first waiter is repeated, up to six times. Then queue 0 holds
       its reservation and one region with slow rows at ``CAP_ACC`` 16, and
       its next row is submitted with the shared space full
     - The waiting queue holds the claim when its job is aborted or it is
       reset, and loses it by its fault record or ``RESET_DONE``. Its
       waiting row is not granted, the fault record and the reset are as
       specified, the queue holds no shared vector 8 cycles after its fault
       record's B response or after ``RESET_DONE`` is read, and queue 3 takes
       shared space afterwards. While queue 0 is held by its cap for 3,000
       cycles it never holds the claim, queue 3 takes shared space, and at
       least half of the space is held on average. Every queue finishes
   * - ``acc_claim_bound``
     - reduced
     - Gather latency 1,500 to 2,000 cycles. Queues 2 and 3 hold shared
       regions 0 to 2 with slow eight-vector rows, and a one-vector row of 30
       nonzeros of queue 1, held to 4 beats in flight, holds region 3 alone.
       Queue 0 holds its reservation with a slow row and then asks for an
       eight-vector block, and ``WEIGHT`` of queue 1 is written 4 1,500 cycles
       into the wait, from 1
     - The register reads 4. Queue 0 claims region 3 at once, and no other
       queue holds the claim while it waits. Its wait is within the bound of
       the Hingham-SpMM Interface, with credits of ``WEIGHT * QUANTUM``, the
       round terms taken at queue 1's smaller credit and ``Csum`` and
       ``Dsum`` at its larger. Its claim stays in force for no more than that
       bound plus 2 cycles, and the block comes only after the one-vector row
       has ended and while regions 0 to 2 are still held
   * - ``acc_equal_shares``
     - full
     - Sixteen queues at weight 1 with BF16 rows of ``dim`` 32 and one
       nonzero, at the target memory latency, with stall bursts of 32 to 200
       cycles on ``m_mem`` W so that the accumulator is the limit
     - After 20,000 cycles of warm-up, each queue's mean shared vectors in
       each of three 10,000-cycle windows is within 1 vector of its share of
       8, and the shared space is within 8 vectors of full on average. The
       largest count of each queue is printed
   * - ``target1_util`` to ``target4_latency``, ``util_sweep_short``,
       ``util_sweep_wide``
     - full
     - The four targets of the requirements (see `Targets`_), and gather-port
       utilisation of one queue for FP32, BF16 and INT8 at several dimensions,
       with rows aligned and at a 4-byte offset
     - The target figures
   * - ``weighted_shares_bags``
     - both
     - Every queue with BF16 ``dim`` 128 aligned rows, ``WEIGHT`` of q mod 4
       + 1, ``QUANTUM`` 8, caps at reset, four jobs of 64 rows of 1 to 80
       nonzeros always in each ring, at the target memory
     - Every queue's beat share over 24,000 cycles (full) or 30,000
       (reduced), after 4,000, is within 5% of ``WEIGHT`` over the sum of
       weights. Outputs match the model
   * - ``target2_short_bags``
     - full
     - Target 2 with two-nonzero bags. Queue 0 has BF16 ``dim`` 1,024 aligned
       rows in jobs of 2 rows of 80 nonzeros, queues 1 to 15 BF16 ``dim`` 32
       aligned rows in jobs of 64 rows of 2 nonzeros, every ring holding four
       jobs
     - Every queue's beat share in one 100,000-cycle window after 8,000
       cycles is within 5% of 6.25%. Outputs match the model
   * - ``acc_beat_shares``
     - both
     - The first phase of ``acc_weighted_shares`` alone: weights 1 to 4 in
       turn, the last queue on FP32 ``dim`` 1,024 rows of 2 to 4 nonzeros,
       every other queue alternating jobs of ``dim`` 256 with jobs of one- and
       two-vector rows, three jobs always in each ring, at the target memory
     - Every queue's beat share in each of two windows of 25,000 cycles
       (full) or 30,000 (reduced), after 20,000, is within 5% (relative) of
       its weight share. Outputs match the model
   * - ``weighted_short_bags``
     - both
     - Target 2's mix at ``WEIGHT`` of q mod 4 + 1. The last queue (weight 4)
       has BF16 ``dim`` 1,024 aligned rows in jobs of 2 rows of 80 nonzeros,
       and the others ``dim`` 32 aligned rows, BF16 and FP32 in turn, in jobs
       of 64 rows of 2 nonzeros, every ring holding four jobs
     - Every queue's beat share over 40,000 cycles (full) or 60,000
       (reduced), after 8,000, is within 5% of ``WEIGHT`` over the sum of
       weights. Outputs match the model
   * - ``target2_short_bags_fp32``
     - full
     - The mix of ``target2_short_bags`` with FP32 rows on queue 0, whose
       17-beat requests are the largest that target 2 allows
     - Every queue's beat share in one 100,000-cycle window after 8,000
       cycles is within 5% of 6.25%. Outputs match the model
   * - ``target2_short_bags_weighted``
     - both
     - The mix of ``target2_short_bags`` at ``WEIGHT`` of q mod 4 + 1, so the
       queue of ``dim`` 1,024 rows has weight 1
     - Every queue's beat share in one 100,000-cycle window after 8,000
       cycles is within 5% of ``WEIGHT`` over the sum of weights. Outputs
       match the model
   * - ``slot_share_fast_queue``, ``slot_share_fast_pair``
     - both
     - Queue 0 runs the rows of target 1 (eight jobs of 16 rows in its ring)
       at ``WEIGHT`` 1 in the full build and 2 in the reduced build, beside
       every other queue (``fast_queue``) or queue 3 alone (``fast_pair``) at
       ``WEIGHT`` of q mod 4 + 1. The other queues run rows of one or two
       nonzeros with eight-vector blocks (BF16 ``dim`` 160 in the full build,
       INT8 ``dim`` 129 in the reduced build), so their blocks fill the shared
       accumulator space and first requests wait for blocks. ``CAP_BEATS``
       holds each of them to one request in ``fast_queue``. In ``fast_pair``,
       queue 3 gets eight requests and jobs of 64 rows in the full build, and
       two requests and jobs of 8 rows in the reduced build. Every queue's slot
       share is at least twice its largest request, and queue 0 keeps the
       return buffer short of free slots. After 30,000 cycles (full) or 40,000
       (reduced) together, the other queues drain and queue 0 runs alone for
       the same time
     - The slot limit acts in at least 40% (``fast_queue``) or 10%
       (``fast_pair``) of the cycles together, as read from the arbiter by a
       bound probe. The gather port carries a beat in at least 90% of the
       cycles together in the full build, and in the reduced build no more
       than 5% fewer beats per cycle than with queue 0 alone. Queue 0's beat
       share is at least its weight share less 5%. Outputs and counters match
       the model. The limit acted in 82.39% (full) and 70.92% (reduced) of
       the cycles together in ``fast_queue``, and in 16.80% and 23.95% in
       ``fast_pair``. ``fast_queue`` fails in both builds, with the port
       88.71% busy in the full build and 9.38% below queue 0 alone in the
       reduced build, and ``fast_pair`` fails in the full build at 85.56%.
       These are known issues
   * - ``slot_share_progress``, ``slot_share_progress_changes``
     - both
     - Every queue at ``WEIGHT`` of q mod 4 + 1 with four jobs in its ring,
       jobs of two long bags (20 to 80 nonzeros) and of 16 short bags (1 to 4
       nonzeros) in turn, for 60,000 cycles. Queues 1 and 2 of each group of
       four run BF16 ``dim`` 1,024 rows in the full build and BF16 ``dim`` 160
       in the reduced build, and queues 0 and 3 BF16 ``dim`` 128 in the full
       build and INT8 ``dim`` 124 in the reduced build, so every slot share is
       at least twice the queue's largest request at either set of weights. In
       ``_changes``, every weight w becomes 5 - w after 20,000 cycles, and
       queue 0 is reset under traffic after 40,000 cycles, enabled again and
       run for 20,000 more
     - The slot limit acts in at least 20% of the cycles, as read from the
       arbiter by a bound probe. No queue with a job outstanding goes more
       than 20,000 cycles (the harness's progress limit) without a burst on
       ``m_gather`` AR. Every dispatched job finishes after quiesce, and
       outputs, records, head registers and counters match the model. The
       limit acted in 34.09% (full) and 45.02% (reduced) of the cycles of
       ``slot_share_progress`` and in 25.01% and 43.89% of those of
       ``_changes``, and the longest wait for a burst was 2,400 cycles
   * - ``gap_credit_bursts``
     - both
     - Queue 0 at ``WEIGHT`` 4 runs jobs of two rows of 32 to 48 one-beat
       nonzeros (FP32 ``dim`` 16, BF16 outputs), so both of its job slots
       wait for their records between jobs. Queues 1 to 3 at weights 1 to 3
       are always backlogged with jobs of 16 rows. Gather latency 400 to 800
       ns, memory port 200 to 400 ns
     - Over 60,000 cycles after 10,000, no run of consecutive gather bursts
       of queue 0 is longer than twice its credit plus its largest request
       (the credit it kept, spent once the previous turn runs out, and its
       own turn). No backlogged queue waits for more than
       ``(L + 2) * (1 + sum over the other queues of (credit + L'))`` bursts
       of other queues, the bound of the arbiter's checker. Queue 0 must
       have had a gap. The longest run of every queue is printed
   * - ``gap_credit_latency``
     - both
     - Target 4 with gap-prone load: every queue at ``WEIGHT`` 4, odd queues
       on jobs of two rows of one-beat nonzeros, even queues on FP32 ``dim``
       256 jobs of 8 rows of 20 to 40 nonzeros, at the target memory. Queue
       0 runs eight-nonzero BF16 ``dim`` 128 jobs, four unloaded and eight
       loaded at random phases
     - The worst loaded latency is at most four times the mean unloaded
       latency
   * - ``gap_credit_restart``
     - both
     - The traffic of ``gap_credit_bursts``. In three rounds queue 0 is
       stopped in a gap between its jobs and started again, by a queue
       reset, by a job whose first column equals ``W_ROWS`` (resumed after
       its record), and by clearing ``ENABLE`` until ``Q_STATE.IDLE``
     - In the 6,000 cycles after each start, and after its first start
       beside backlogged queues, no run of queue 0 is longer than twice its
       credit plus its largest request. The longest run before the queue's
       first gap after the start is printed apart, because only it can hold
       credit from before the stop. Fault records and registers as the
       Interface gives them, outputs against the model
   * - ``gap_credit_weight_cut``
     - both
     - The traffic of ``gap_credit_bursts`` with queue 0 at ``WEIGHT`` 8.
       In twelve trials ``WEIGHT`` is written 1 in a gap of queue 0 and
       written 8 again 3,000 cycles later
     - Every run of queue 0 that starts more than 20 cycles after the write
       is at most the deficit it can keep from the old credit (66) plus one
       turn at the new credit (10), so 76 bursts. At least half of the
       trials see such runs
   * - ``gap_credit_shares``
     - both
     - ``WEIGHT`` of q mod 4 + 1, FP32 ``dim`` 32. Queues with q mod 4 of 0
       or 1 run jobs of one or two rows of 24 to 48 nonzeros, the others
       jobs of 16 rows of 8 to 24, four jobs always in each ring, at the
       target memory
     - Every queue's beat share in each of two windows of 25,000 cycles
       (full) or 30,000 (reduced), after 20,000, is within 5% (relative) of
       its weight share. Outputs match the model
   * - ``race_cap_floor_done``
     - both
     - Two FP32 ``dim`` 74 jobs run to their records, then ``CAP_BEATS``,
       ``CAP_SLOTS`` or ``CAP_ACC`` is written 2 and a job of FP16 ``dim``
       33 rows runs
     - At most 2 beats outstanding on the gather port, and no two rows
       holding 2-vector blocks overlap from first AR to last R beat
   * - ``race_cap_floor_running``
     - both
     - An FP32 ``dim`` 74 job of 4 rows (6-beat requests) and an FP16
       ``dim`` 33 job of 40 rows of 40 nonzeros (2-beat requests) run
       together on queue 0, with ``CAP_BEATS`` and then ``CAP_SLOTS`` written
       2 while both run. Gather latency 20 to 200 cycles, ``m_gather_arready``
       held high
     - Every burst of the queue issued more than 32 cycles after the older
       job's record and the write leaves at most 2 beats outstanding, at
       least a quarter of the younger job's bursts are checked, and both jobs
       match the model
   * - ``race_release_sweep``
     - both
     - Queues 1 and 2 keep twelve jobs of FP32, BF16 and FP16 rows in their
       rings. Queue 0 runs 96 jobs (80 reduced) one at a time, each with
       one or two clean jobs behind it, and each job faults in turn on an
       index equal to or above ``W_ROWS``, on SLVERR for one of its column
       or value reads, or on SLVERR for one of its gather bursts. The fault
       lands anywhere from before the job's first gather to its last
       return, at a chunk cap of 2 to 4 or none and at four latency
       classes (gather 5 to 500 cycles, memory port 4 to 150), and the
       queue resumes 0 to 127 cycles after the record
     - Code, ``fault_row`` and ``fault_nnz`` of every record as the
       Interface gives them (the row of the failing burst's nonzero for a
       gather fault), and the fault registers. No gather of queue 0 open at
       the record's B, ``Q_STATE`` FAULTED within 64 cycles of it, and the
       record within 2,000
       cycles of the job's last returned beat. From the record's B to the
       resume no gather AR or R beat of queue 0, no memory-port request on
       its ring, arrays, outputs or records, and no record. The younger jobs
       after the resume and every job of queues 1 and 2 match the model.
       The faults must fall at no fewer than 64 distinct cycle offsets from
       the job's first gather AR
   * - ``race_reset_release_sweep``
     - both
     - The traffic of ``race_release_sweep`` without faults, with 80 queue
       resets of queue 0, each written 0 to 479 cycles after its job's
       first gather AR, or just after the doorbell in one trial of sixteen.
       In one trial of four, queues 1 and 2 are paused first, so that no
       other queue's beat waits ahead of queue 0's slots. AW and W are
       always ready and B responses take at most 40 cycles. In half the
       trials two new jobs are rung with the enable as soon as
       ``RESET_DONE`` is seen on ``irq``, and in the others after the
       register checks and up to 215 more cycles
     - ``RESET_DONE`` within 20,000 cycles of the write with no AXI
       transaction of queue 0 open, and in the trials with queue 0 alone
       within ``RB_SLOTS + ACC_VECTORS`` cycles of its last transfer. From
       ``RESET_DONE`` to the new doorbell no transfer of queue 0 as in
       ``race_release_sweep``. The new jobs and every job of queues 1 and 2
       match the model, and the resets must fall at no fewer than 64
       distinct offsets. Under traffic the time from the later of the
       queue's last transfer and the landing of every burst issued up to its
       last one is printed

The ``acc_`` tests read ``H[q]`` from ``u_fair_arb.shared_held`` through a
probe bound into ``hgm_top``, and they tell the rows of a job apart by the
table rows their columns name. You measure the wait of ``acc_claim_bound``
from the B response of the ``CAP_ACC`` write that lets the waiting request
through to the first AR of its row. Its request cannot be granted before that
response, and the claim of the Interface's wait is made no earlier, so the
measured wait is never shorter than the one the bound covers. The bound is
computed from the register settings, the nonzeros left in the one-vector row
when the wait starts, and a memory latency ``M`` that is the larger of the
slowest gather read seen in the run and the write latency limit plus a
32-beat output burst.

The ``slot_share_`` tests read the slot limit of every queue from
``u_fair_arb.slot_limit`` through a probe bound into ``hgm_top``. A cycle counts
as one in which the limit acts when the limit of any queue is not all ones. The
probe must have sampled every cycle of the measured stretch, or the test fails.

A queue runs one long row at a time, because its chunk pool feeds the row
that is running, so several long one-vector rows of one queue can never be
spread over the shared space. In ``acc_claim_bound`` the other regions are
therefore held by eight-vector rows of other queues, and one long one-vector
row holds the region that the waiter claims.

A queue stages a row that is longer than its CSR chunks before any later row
of the queue, so the rows that must wait or hold space in these tests are
staged in full, and they last because the memory is slow and their queues keep
one request in flight. In ``acc_claim_bound`` queue 1 is held to 4 beats in
flight, so that its one-beat bursts leave gather IDs for the other queues.
The tests also read ``claim_valid``, ``claim_queue``, ``claim_base`` and
``claim_class`` of ``u_fair_arb``.

Testbench memory
----------------

The harness memory serves ``m_gather`` and ``m_mem`` from one sparse byte
array. Each burst gets a latency drawn from the run's distribution, and
responses of different IDs leave in order of their due time, so they reorder
across IDs. Beats of one ID stay in order. The memory drives random ready and
valid gaps on every channel and can answer any burst with SLVERR or DECERR on
a chosen beat. Some tests also switch on stall bursts, in which a channel
takes no handshake for 16 to 400 cycles, and stray R beats and B responses on
IDs that are not outstanding. Both are off in the target runs.

A share of the gather bursts can be given a quick latency of 2 to 6 cycles.
Their IDs land and come back on AR while the other bursts are still out,
which is the reuse that freeing an ID at landing allows. The memory fails the
test if an ARID is issued while its previous burst still has a beat to
return, or in the cycle in which that burst's last beat is accepted.

Stall plans
~~~~~~~~~~~

The ``random_stall`` tests run the random test with stall bursts that change
every 16,000 cycles, together with the memory profile. The seed sets the order
of 18 plans: each of the twelve channels alone, every channel together twice,
two random mixes, long R stalls on both ports while AR is accepted at every
cycle, and B held on the memory port while AW and W are accepted at every
cycle. A single channel and the two flow plans are stalled for 200 to 400
cycles at a time, and the other plans for 16 to 400 cycles. The memory starts
bursts at a rate that keeps a channel stalled for 20% to 50% of the time. On the register port each transfer of a stalled channel is
delayed by up to 300 cycles with a chance of 10% to 40%. The master then
holds AWVALID, WVALID or ARVALID back, or holds BREADY or RREADY low after
the request has been sent. The all-channel and mixed plans also send stray R
beats on both ports and stray B responses on ``m_mem``, each with a chance of
0.2% a cycle, on IDs that are not outstanding (gather IDs below 128). The flow
plans send none, because a stray holds ARREADY or AWREADY low for its cycle.
The traffic runs until every plan has had its 16,000 cycles, past the nominal
run length if quiesces or resets delayed a change of plan, and the test fails
if that takes more than half the run again. The stalls end when the traffic
stops, and the drain runs with a latency of 10 to 60 cycles.

Besides every check of the random tests, these tests check the following.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Check
     - Rule
   * - Interrupts
     - With a fault record pending, ``irq`` is high and the queue's bit of
       ``IRQ_SUMMARY`` is set. After the drain no enabled cause is pending,
       ``irq`` is low and ``ERR_STATUS`` is 0
   * - Nothing left open
     - When ``QUIESCED`` is read and after the drain, no burst is outstanding
       on either port and the W beats match the accepted AW bursts
   * - Abort bound
     - The time to the fault record's B, less the cycles in which the queue
       waited on the memory port, is at most 2,000 cycles. It is counted from
       the queue's last gather beat, or from the return of the faulting job's
       descriptor when that came later. The queue waits when one of its reads
       or writes is open at the memory or when any request is held on
       ``m_mem`` AR, AW or W
   * - Stray responses
     - At every plan change and before the chip reset, strays stop for 8
       cycles. ``ERR_STATUS`` must then flag exactly the ports that took a
       stray since the last check, and a W1C write of those bits must clear it
   * - Stimulus
     - Every memory channel held the block waiting for at least 200 cycles
       in one stall, every register channel had a lag or a held response of
       at least 200 cycles, each flow pattern was seen at least once (an R or B stall felt
       for 128 cycles with at least 4 AR or W handshakes in it), and a stray
       gather R beat, memory R beat and memory B response were each taken

The AXI rules hold under stalls as in every test. Requests stay valid and
stable until ready, no burst crosses 4 KB, WLAST falls on the beat that AWLEN
gives, and ``CNT_BEATS`` counts exactly the R beats that the memory handed
over.

The target runs use a latency uniform between 400 and 800 ns, that is 192 to
384 cycles at 480 MHz. Correctness runs also use wider spreads, for which no
performance figure is given.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Spread
     - Latency
     - Purpose
   * - target
     - uniform 192 to 384 cycles
     - Targets 1 to 4, and the default for random runs
   * - short
     - uniform 1 to 16 cycles
     - Back-to-back returns, interlock and forwarding in the lanes
   * - wide
     - uniform 1 to 1,500 cycles
     - Deep reordering, a full return buffer and a full tag ring
   * - tail
     - target spread, with 1% of bursts held 3,000 cycles
     - A slow beat at the ring head while later slots fill

Backpressure is applied in three levels on every channel that the memory or
the register driver controls: none, random 50%, and random 90% with bursts of
up to 64 stalled cycles.

Reset testing
-------------

The block has one clock domain and one reset. The harness tests the block
reset alone in an idle state, in mid-traffic on both ports, and with a
register access and a memory response presented in the first cycle after
``rst_n`` rises. The memory model is reset with the block. The queue reset is
tested alone on an idle queue, on a queue with both job slots running, in
ABORTING and in FAULTED, while the other queues run, and with requests in the
first cycle after ``RESET_DONE`` that need the shared space the queue held
(``race_reset_done_access``).

Concurrent requests
-------------------

Each rule of the Hingham-SpMM Interface, Concurrent requests, is shown by the
tests below. A test that sweeps a request across an event with two allowed
outcomes fails unless it sees both, so a sweep that misses the meeting cannot
pass. Most sweeps run on a memory with fixed latencies and no gaps, so that
every step repeats the same timing and steps of one cycle cross the event.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Rule
     - Test and how it meets the case
   * - Read and write of one register in one cycle
     - ``race_register_pairs``: 300 pairs posted together on five registers.
       Both old and new values must be read
   * - W1C write in the cycle an event sets the bit, RESUME in the cycle the
       queue enters FAULTED, another register write in the cycle a record is
       posted
     - ``race_fault_write``: each write swept in single cycles across a
       fault record's B, which comes a fixed 300 cycles after its W
   * - ``INT_ENABLE`` written in the cycle a fault sets ``INT_STATUS``
     - ``race_int_enable_fault``: the fault enable set, and in a second pass
       cleared, in single cycles across a fault record's B. ``irq`` is
       compared with ``INT_STATUS & INT_ENABLE`` in every cycle from the
       cycle after the write's B, and must be seen both high and low there
   * - RW* write to a queue that is not DISABLED and idle
     - ``registers``
   * - Doorbell in the cycle head advances, past the end of the ring, and the
       current tail written again
     - ``race_doorbell_wrap``: a four-entry ring kept full, each doorbell 0 to
       15 cycles after a record. Doorbells must be both accepted and dropped.
       ``ring_wrap``. The tail passing 65,535 is shown by ``index_wrap``,
       whose doorbells are not timed against the head
   * - Doorbell while RESETTING, just before the RESET write, and in the
       cycle the reset ends. RW* write as the queue becomes DISABLED and
       idle
     - ``race_reset_end``: the doorbell and a ``W_ROWS`` write swept in
       single cycles across the end of a reset with gather beats in flight,
       and a doorbell posted with the RESET write in both orders.
       ``race_reset_record`` writes a doorbell during each drain.
       ``race_reset_doorbell``: a ring of 4 with ``HEAD`` at 5 and gathers
       outstanding, five tails written 2 to 200 cycles after the RESET
       write's B. ``INT_STATUS.DOORBELL`` and ``Q_STATE.DB_DROPPED`` must stay
       clear and ``DOORBELL`` must read 0
   * - ``ENABLE`` written while RESETTING
     - ``race_reset_enable``: ``Q_CTRL`` written 1 or 3, once or twice,
       during the reset. ``ENABLE`` must read 0 when the reset ends, and
       ``Q_CTRL`` = 1 afterwards must give ACTIVE and run the next job
   * - ``ENABLE`` cleared or ``QUIESCE`` set while a descriptor read is in
       flight
     - ``race_disable_fetch`` and ``race_quiesce_fetch``: the write swept
       from the doorbell's cycle (posted with it, in both orders) across the
       fetch of six descriptors. Three or more different fetch counts must
       be seen. ``race_disable_desc_read`` and ``race_quiesce_desc_read``:
       the write swept in single cycles from the read's decision to 10
       cycles after its last R beat at memory latencies of 100 and 200
       cycles. The job must run to its record, ``HEAD`` must equal ``FETCH``
       once idle, and every descriptor must be read exactly once
   * - ``RESET`` with other ``Q_CTRL`` bits
     - ``race_reset_record``
   * - Read of ``HEAD``, ``CNT_JOBS`` or ``CNT_FAULTS`` as a record lands
     - ``race_doorbell_wrap`` (``HEAD`` and ``CNT_JOBS`` read in turn while
       every record lands, and at least one ``HEAD`` read must return the
       value before a landed record), ``fault_count`` (``CNT_FAULTS``)
   * - Cap written while the queue holds grants
     - ``race_cap_grant``: ``CAP_BEATS`` and ``CAP_SLOTS`` lowered with more
       than 200 beats outstanding, every later burst checked against the new
       cap
   * - ``CAP_ACC`` lowered while row slices of the queue hold blocks
     - ``race_cap_acc``: FP32 rows of ``dim`` 64 with their own columns, so
       each burst names its row, and at least one write cuts below the rows
       in flight. From 32 cycles after the B, no burst may start a row whose
       block takes the queue beyond the new cap (and at least one block), at
       two vectors a row. Bursts of rows that already hold blocks are
       allowed, and the queue's held vectors must fall to the cap within
       3,000 cycles as those rows finish
   * - Weight or quantum written while jobs run
     - ``trace_weight_latency``
   * - ``CAP_CHUNKS`` written below the chunks the queue holds, and at or
       below the floor of 2
     - ``race_cap_chunks_walker``: a long row in the walker with its block
       held, rows staged behind it that wait on an accumulator block under a
       small ``CAP_ACC``, and ``CAP_CHUNKS`` cut to 2 at that moment.
       ``race_cap_chunks_floor``: ``CAP_CHUNKS`` written 0, 1 and 2 in mid-job
       and before dispatch. Jobs dispatched against a cap below 2 must fail
       with ``DESC_CAP`` and the others must finish.
       ``race_slice_chunks_s1`` to ``_s10``: two-slice rows at a ``CAP_ACC``
       of one block with a small chunk cap. ``race_long_row_share``: a
       2,000-nonzero row of ``dim`` 1,024 at its beat-cap floor beside busy
       queues, whose beat shares must stay within 5% of their weight shares.
       The streamer checker asserts at each chunk grant that a queue at or
       above its cap takes the kept-back chunk for the row slice that owns a
       block, and that it holds at most one chunk beyond its cap, or beyond
       the fewest it has held since a lower cap was written
   * - Cap below the largest request of a dispatched job
     - ``cap_writes``, ``race_cap_grant``. ``race_cap_chunks_held``: a queue
       of rows with 60 to 120 nonzeros has ``CAP_CHUNKS`` cut to 0 to 3 right
       after dispatch, while its rows are granted and while it waits on
       memory, in six rounds at two memory latencies, and raised again in
       between. Every job must finish with correct data, and a later job
       must fail with ``DESC_CAP`` exactly when the cap left is below 2
   * - Cap written in the cycle a descriptor is validated
     - ``race_cap_dispatch``: each of the four caps cut in single cycles
       across the descriptor's return. Jobs must both run and fail with
       ``DESC_CAP``
   * - ``WEIGHT`` or ``QUANTUM`` written 0 with rows in progress
     - ``race_weight_acc``: a quarter of the queues cut with beats
       outstanding, so that their half-granted rows can hold the whole
       shared accumulator, and chunk caps that leave most of the staging
       pool free. ``race_weight_chunks``: half of the queues cut at the
       reset chunk cap. In both, the register must read 1, the cut queues
       must go on at weight 1, and every queue must finish its jobs within
       the random tests' per-job bound with the model's results. In
       ``race_weight_chunks`` the beat share of each queue after the cut
       must be within 5% (relative) of its weight share in each
       100,000-cycle window
   * - ``ENABLE`` cleared or ``QUIESCE`` set while the queue waits for
       shared space
     - ``race_disable_waiters``: ``ENABLE`` cleared while rows of the queue
       wait for shared space. Every dispatched job must complete with the
       model's results
   * - Fault of the older job while the younger job is aborting
     - ``older_fault``, ``older_gather_fault``. ``race_second_fault_pairs``:
       500 pairs (800 reduced) in which the older job's last nonzero and the
       younger job's first nonzero index one past the table, at gather
       latencies of 5 to 80 and memory latencies of 2 to 100 cycles. Every
       pair must give the older job's ``INDEX_RANGE`` record, no record for
       the younger job and FAULTED within 2,000 cycles.
       ``race_second_fault_sweep``: SLVERR on the older job's column beat
       against the younger job's decreasing row pointers, swept in single
       cycles, with the older job's ``CSR_READ`` record expected
   * - Several faults in one job
     - ``race_several_faults``
   * - Fault on one queue while others run
     - ``write_fault_isolation``, ``repeat_faults``, ``target3_isolation``
   * - Queue reset while ABORTING, while a fault record is written, and in
       the cycle a fault is raised
     - ``race_reset_record`` (resets in ABORTING, with the record's W sent
       and its B outstanding, and after the B), ``race_reset_fault`` (resets
       swept in single cycles across the fault of a bad descriptor, both
       with and without a record), ``reset_abort``, ``fault_count``
   * - Queue reset while row slices of the queue hold shared blocks, and a
       request in the first cycle after ``RESET_DONE``
     - ``race_reset_done_access``: a queue reset under traffic while the
       queue holds shared blocks. In the first cycle after ``RESET_DONE``,
       a new job of the reset queue that needs shared space and a job of
       another queue that can run only if the whole shared space is free are
       started. Neither may find a block of the reset queue still held.
       ``race_reset_drain_bound``: 100 queue resets (120 reduced) of the only
       busy queue at random points of its traffic, at quick to target memory
       latencies with backpressure. ``RESET_DONE`` (seen on ``irq``) must
       follow the last AXI transfer within ``RB_SLOTS + ACC_VECTORS``
       cycles, no transfer may follow it, and the queue's next job must
       match the model
   * - ``QUIESCE`` set while a queue is ABORTING
     - ``race_quiesce_abort``, ``quiesce_abort``
   * - Abort as a gather beat lands or with bursts held at ``m_gather``
       AR, and an ID issued again while beats of its previous burst wait
     - ``held_ar_abort``, ``decerr_reuse``
   * - Output rows that interleave, and output windows that share bytes
     - ``race_output_overlap``: two queues, FP32 and BF16 rows. The test
       watches every shared element and fails unless the two jobs wrote one
       of them within 16 cycles of each other. Every shared element must
       hold one job's value whole
   * - Outputs of a faulted, aborted or reset job
     - Every test with faults or resets, through the memory model's window
       check
   * - Chip reset during a gather burst, a memory read or write burst and a
       register access
     - ``race_reset_ports``: reset in the cycle after a beat of an unfinished
       burst on each port, and with a register write's W held back, its B
       held and a read's R held. ``reset_traffic``

Cover points
------------

Each cover point is a concurrent ``cover property`` in a cover module under
``dv/cover``, bound to ``hgm_top`` or to a unit. The top-level module watches
only the ports and the unit interfaces, so it does not depend on a unit's
internals. A point on a unit's internals is declared in that unit's checker
under ``rtl/chk`` instead. Hits are summed over every instance, unit test and
top-level test, and ``make coverage`` fails on a point that is never hit.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cover point
     - Hit when
   * - ``fmt_fp32``, ``fmt_bf16``, ``fmt_fp16``, ``fmt_int8``
     - A job of each table format completes without a fault
   * - ``mode_sum``, ``mode_sum_weighted``, ``mode_mean``,
       ``mode_mean_weighted``, ``mode_max``
     - A job of each mode completes without a fault
   * - ``out_fp32``, ``out_bf16``
     - A row or an empty row enters the output writer in each output format
   * - ``align_class_0`` to ``align_class_15``
     - A request is granted that starts at each 4-byte offset within a 64-byte
       beat
   * - ``straddle_4k``
     - A request is granted with more bursts than its ranges, so it was split
       at a 4 KB boundary
   * - ``straddle_4k_int8_header``
     - An INT8 request is granted that starts 4 bytes before a 4 KB boundary,
       so its 8-byte header crosses it
   * - ``slices_1`` to ``slices_4``
     - The last vector of the last slice of a row of each slice count leaves
       the reduction
   * - ``empty_row``, ``empty_job``, ``all_empty_rows``
     - An empty row enters the output writer, a job with zero rows completes,
       and a job whose rows are all empty completes
   * - ``fault_<code>``
     - A fault of each of the thirteen codes is reported to the fault manager.
       ``fault_ADDR_CHECK`` is watched at the gather issuer, whose unit test
       forces a mismatch
   * - ``index_equal_rows``
     - An ``INDEX_RANGE`` fault names the nonzero whose column word, seen on
       the CSR read port, equals ``W_ROWS``
   * - ``nan_weight``, ``inf_weight``, ``subnormal_weight``
     - A vector with each class of weight enters the reduction in a sum or mean
   * - ``abort_slots_outstanding``
     - An abort starts while its queue has gather beats issued and not yet
       returned
   * - ``abort_grant_to_ar``
     - An abort starts while its job has a granted request whose last AR has
       not been sent
   * - ``abort_older_fault``
     - A fault is reported for the older job of a queue while its younger job
       is aborting
   * - ``error_beat_first``, ``error_beat_middle``, ``error_beat_last``
     - An error response on the first, a middle and the last beat of a gather
       burst of more than one beat (a one-beat burst counts as first)
   * - ``resume``
     - A queue resumed from FAULTED completes a later job
   * - ``queue_reset_active``, ``queue_reset_aborting``,
       ``queue_reset_faulted``
     - A queue reset starts in each state
   * - ``quiesce_busy``
     - ``QUIESCED`` is reached after quiesce was set while a queue was busy
   * - ``ring_wrap_doorbell``
     - The doorbell is rewritten while the descriptors between head and the
       new tail cross the end of the ring
   * - ``tail_wrap``
     - The tail wraps past 65,535
   * - ``doorbell_dropped``
     - A doorbell beyond the ring size is dropped
   * - ``doorbell_head_same_cycle``
     - The tail of a queue changes in the cycle its head advances
   * - ``rw_star_refused``
     - A register write is answered SLVERR, which only a refused RW* write
       gets
   * - ``cap_change_beats``, ``cap_change_slots``, ``cap_change_acc``,
       ``cap_change_chunks``
     - Each cap changes while its queue is busy
   * - ``cap_floor``
     - A cap is below the largest request of a running job of its queue
   * - ``min_caps``
     - A job is dispatched with ``CAP_BEATS`` and ``CAP_SLOTS`` equal to its
       ``max_beats``, ``CAP_ACC`` equal to its largest block and
       ``CAP_CHUNKS`` at 2 or below
   * - ``weight_floor``
     - ``WEIGHT`` or ``QUANTUM`` of a busy queue falls to its floor of 1 from
       a larger value
   * - ``reorder_depth_1``, ``_8``, ``_64``
     - A gather burst completes after at least 1, 8 and 64 bursts issued after
       it have completed
   * - ``ring_full``, ``tags_full``
     - Every return-buffer slot or every tag is held by granted requests
   * - ``slot_limit_grant``
     - A queue is granted while its slot limit acts (in the arbiter's slot
       checker)
   * - ``interlock_stall``
     - The reduction holds a vector back on a read-after-write hazard
   * - ``backpressure_<channel>``
     - A transfer waits 16 cycles on each channel. On ``gather_ar``,
       ``mem_ar``, ``mem_aw``, ``mem_w`` and the register channels ``reg_aw``,
       ``reg_w``, ``reg_b``, ``reg_ar`` and ``reg_r``, valid is held without
       ready. On ``gather_r`` and ``mem_r``, valid is low inside a burst. On
       ``mem_b``, a write with its last W beat sent has no response
   * - ``long_stall_<channel>``
     - The same wait lasts 256 cycles on ``gather_ar``, ``mem_ar``,
       ``mem_aw``, ``mem_w``, ``mem_b``, ``reg_b`` and ``reg_r``. On
       ``gather_r`` and ``mem_r`` no R beat comes for 256 cycles while bursts
       are outstanding
   * - ``r_held_ar_flows``
     - No gather R beat for 128 cycles with bursts outstanding, while at least
       4 AR handshakes go through
   * - ``b_held_w_flows``
     - A ``mem_b`` wait of 128 cycles with at least 4 W handshakes in it
   * - ``unknown_id_gather``, ``unknown_id_mem``
     - A response with an ID that is not outstanding
   * - ``reset_mid_traffic``, ``access_first_cycle``
     - Block reset with bursts outstanding on both ports, and a register
       request or a memory response valid in the first cycle after reset

Invariants
----------

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Invariant
     - Where it is checked
   * - Every return slot is filled and consumed exactly once
     - Return buffer checker (fill and release per slot), the return buffer's
       unit test, and a SymbiYosys bounded proof at a small size (``slots``,
       14 cycles)
   * - No gather ID is reused while a beat of its burst can still land, and
       every ID returns to the pool exactly once per burst
     - Return buffer checker, and SymbiYosys bounded proofs at a small size
       (``id_reuse`` and ``id_free``, 18 cycles)
   * - No live record is dropped, and no beat of an aborted job is released
       after its abort began
     - Return buffer checker, which drops a record by the aborts seen at the
       ports, the return buffer's unit test, and SymbiYosys bounded proofs at
       small sizes (``records``, 13 cycles, and ``records_long``, 18 cycles)
   * - Every chain follows CSR order
     - Bit-exact comparison of every output with the model on order-sensitive
       sets (``cancellation.json`` and the random sets, where a swap of two
       terms changes the bits), the arbiter checker (a queue's requests are
       taken in offer order) and the return buffer checker (release in slot
       order)
   * - No queue exceeds its caps
     - Fair arbiter checker against the effective caps, and the harness, which
       counts each queue's outstanding beats at the gather port
   * - Return-buffer slots are shared by weight while they are short
     - Slot share checker (exact share, limit in force, hold within the limit,
       wait of a queue held by it), the ``formal/slot_share`` proofs of
       ``make formal``, ``target2_short_bags`` and the ``slot_share_*`` tests
   * - No write leaves its job's output window
     - Harness memory model, which checks every enabled W byte against the
       windows of the jobs that own it, and the output writer checker
   * - A backlogged queue is granted within a bound
     - SymbiYosys proof on the fair arbiter at a small size, and its SVA in
       the arbiter's unit test
   * - AXI handshakes are stable and nothing moves in reset
     - Handshake checkers bound to every channel of the three ports
   * - Completions of one queue are in descriptor order
     - Harness scoreboard

Cross-check
-----------

``make cross-check`` runs the model's arithmetic and gather geometry against
references that share no code with it. The case sets in ``dv/tests/cases`` are
written by ``dv/ref/gen_cases.py`` with fixed seeds, and the run first checks
that the committed files still match the generator. Each set holds jobs of
chains (table rows in their format, weights, mode and output format), and
each job is laid out in memory at varied alignments and predicted whole by the
model.

* softfloatpy's binary32 fused multiply-add, applied in CSR order, gives the
  sum chains, the INT8 dequantization and the mean scale. The reciprocal is
  rounded from the exact fraction.
* ml-dtypes gives BF16 widening and BF16 output rounding. It has no binary16
  type, so NumPy's IEEE float16 widens FP16, checked against softfloatpy.
* NumPy in float64 bounds the error of every finite chain. The run reports
  the worst error for each range of chain lengths and fails if a chain leaves
  its bound.

The run also sweeps the model's primitives (every BF16, FP16 and INT8 input,
random FMA, multiply, max and BF16 rounding operands, and reciprocals of
counts up to 2^32 - 1) and its gather geometry (beats per table row, largest
request and block size for random windows). Every result must match bit for
bit. The run ends with ``PASS: cross_check`` or ``FAIL: cross_check
<reason>``, and a missing package fails it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Set
     - Contents
   * - ``fp32_sum_random``
     - FP32 weighted sums at ``dim`` 4 to 1,024, up to 40 terms
   * - ``fp32_sum_unweighted``
     - Unweighted FP32 sums, FP32 and BF16 output
   * - ``bf16_mean``
     - BF16 means, weighted and unweighted, up to 80 terms, some empty rows
   * - ``fp16_max_nan``
     - FP16 max with NaN, infinities, signed zeros and subnormals
   * - ``fp16_sum_subnormal``
     - FP16 subnormal elements in weighted sums
   * - ``int8_dequant``
     - INT8 rows in every mode, with scales and biases where the fused
       dequantization rounds differently from two roundings
   * - ``subnormal_weights``
     - Subnormal, zero, infinite and NaN weights
   * - ``cancellation``
     - Order-sensitive chains, where about 60% of the elements change bits
       when the order is reversed
   * - ``bf16_output_rounding``
     - Single-term rows aimed at BF16 ties, overflow, subnormals and NaN
   * - ``empty_rows``
     - Empty rows in every mode and output format, and a job of zero rows
   * - ``max_signed_zero``
     - Max over mixes of ``+0`` and ``-0``
   * - ``mean_counts``
     - Means over 1 to 300 terms
   * - ``special_fma``
     - Overflow to infinity, infinity minus infinity and zero times infinity

Targets
-------

The target tests run in ``make test`` with the target memory spread, and each
one also runs alone as ``make top-<test>``. Measured figures go in the README.

.. list-table::
   :header-rows: 1
   :widths: 8 30 62

   * - Target
     - Test
     - Measurement
   * - 1
     - ``target1_util``
     - Gather R beats divided by cycles, over 100,000 cycles after the ring has
       first filled. Pass at 90% or more
   * - 2
     - ``target2_fair``
     - Each queue's gather beats in every 100,000-cycle window divided by the
       window's total, against its weight share. Pass when every queue is
       within 5% (relative) in every window
   * - 3
     - ``target3_isolation``
     - The run of target 2 with one queue faulting repeatedly on bad indices.
       Pass when the other queues' shares move by under 2% (relative) from the
       run without faults, their outputs match the model bit for bit, and
       every abort ends (fault record B returned) within 2,000 cycles of the
       faulting job's last returned beat
   * - 4
     - ``target4_latency``
     - Doorbell write to completion record B response for an eight-nonzero
       job, first on an idle block and then under full load from fifteen
       queues. Pass when the loaded latency is at most four times the
       unloaded one

``util_sweep_short`` and ``util_sweep_wide`` run one backlogged queue at a
time over 13 table shapes and print each shape's utilisation as it finishes.
A shape passes at 90% of the requirements' rate, which is full rate for FP32
and BF16 and half rate for INT8. ``util_sweep_wide`` holds the full-rate shapes
of three or more beats and the INT8 shapes, and must pass. ``util_sweep_short``
holds the rows of one or two beats, which cannot reach the rate because 128
bursts are outstanding at most (see Hingham-SpMM Interface, Gather port), so it
is a known failure. Each test checks that its shapes have the row sizes it is
meant for.

Requirements trace
------------------

Each behaviour, limit and feature of the requirements is shown by the tests or
figures below. Top-level tests run with ``make top-<name>`` and unit tests with
``make unit-<name>``.

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Requirement
     - Shown by
   * - Sixteen queues, each with its own rings, doorbell, weight, caps and
       windows
     - ``many_queues`` (sixteen queues at random weights), ``target2_fair``,
       ``registers``, ``unit-regs``
   * - Instance-ID strap in the ID register and in every record
     - ``trace_instance_strap`` (all eight values, ID read in the first cycle
       after reset, success and fault records), ``chip_reset``
   * - One output row per CSR row, at a dimension of 4 to 1,024
     - ``formats`` (``dim`` 4 and 1,024), ``three_slices``,
       ``trace_dim_limits`` (``dim`` 0, 3, 1,025 and 2,047 refused with
       ``DESC_WINDOW``)
   * - Chains of binary32 fused multiply-adds in CSR order, RNE, subnormals
       kept, bit-identical whatever the return order
     - Every top-level test, where the memory reorders across IDs and every
       output is compared bit for bit with the model. ``unit-fma32`` (about
       1,063,000 vectors against softfloatpy), the ``cancellation`` set of
       ``make cross-check``, and the bit-identical check of
       ``target3_isolation``
   * - FP32, BF16, FP16 and INT8 tables, INT8 dequantized with its scale and
       bias before the multiply
     - ``formats``, ``special_values``, ``align_4k``, ``unit-align_conv``,
       ``unit-dequant``, the ``int8_dequant`` set
   * - Weighted sum, mean by the binary32 reciprocal of the count, max that
       ignores weights and propagates NaN, zeros for an empty row
     - ``formats``, ``special_values``, ``empty_row``, ``empty_job``.
       ``unit-out_writer`` checks the reciprocal of every count up to 65,535,
       of every power of two and its neighbours, and of 25,000 random larger
       counts. The harness memory fails any read of the value array of a max
       or unweighted job
   * - FP32 and BF16 outputs
     - ``formats``, ``special_values``, the ``bf16_output_rounding`` set
   * - Gather bandwidth shared by weight
     - ``target2_fair`` (equal weights), ``trace_weighted_shares`` (weights 1
       to 4), ``race_weight_chunks`` (shares after weights are written 0 in
       mid-job), ``race_long_row_share`` (a slow long row beside busy
       queues), ``unit-fair_arb`` (unequal weights)
   * - Buffer slots and accumulator space shared by weight
     - Slots are taken by granted beats, so ``trace_weighted_shares`` also
       shows the slot share. ``target2_short_bags`` runs the ring full with
       block waiters, where the slot limit sets the beat shares, and the
       arbiter's slot checker asserts the share, the limit and the hold of
       every queue granted under it, and that a queue refused by its slot
       room is granted once its request fits by the checker's own counts.
       ``acc_weighted_shares`` measures each queue's shared accumulator
       vectors against its weight share with blocks of one, two and eight
       vectors. ``unit-fair_arb`` checks the waiter order
       and bounds the wait for a block. ``target2_short_bags`` and
       ``target2_short_bags_weighted`` need the slots shared by weight,
       ``slot_share_fast_queue`` and ``slot_share_fast_pair`` measure the
       port's use while the slot limit holds a fast queue near its share and
       the other queues cannot use their slots, and ``slot_share_progress``
       and ``_changes`` check that no queue stops while the limit acts, in a
       mix of long and short bags at weights 1 to 4. A bound probe counts the
       cycles in which the limit acts, and each of these four tests fails if
       the limit acts in less than its stated fraction of the measured cycles
   * - Waits for shared accumulator space
     - ``acc_passed_over`` (waiters held by their own cap, by an abort and
       by a queue reset are passed over and leave), ``acc_claim_bound`` (the
       wait of the first waiter against the Interface's bound, 5,826 cycles
       against 22,839,950 in the reduced build),
       ``race_disable_waiters`` (the waiters of a disabled queue get their
       blocks), ``acc_equal_shares`` (sixteen equal shares within one block)
   * - Weight and quantum writes act within 20 cycles
     - ``trace_weight_latency`` (turns at the old credit begin at most 16
       cycles after the write in both builds), ``unit-fair_arb``
       (``weight_latency``, the new credit in force 2 to 3 cycles after the
       change)
   * - Per-queue caps on beats, slots, accumulator space and CSR chunks
     - ``cap_writes``, ``cap_mix``, ``race_cap_grant``,
       ``race_cap_dispatch``, ``race_cap_acc``, ``race_cap_chunks_held``,
       ``race_cap_chunks_walker``, ``race_cap_chunks_floor``,
       ``race_slice_chunks_s1`` to ``_s10``, ``race_long_row_share``,
       ``repeat_faults``, with the arbiter and streamer checkers on
   * - 512-bit gather port with at most 512 beats and 128 bursts outstanding
     - The harness fails any test that exceeds either. Cover points
       ``ring_full`` and ``tags_full`` show that both limits are reached
   * - FP32 and 16-bit rows at full port rate, INT8 rows at half rate
     - ``util_sweep_wide`` passes. ``util_sweep_short`` (rows of one and two
       beats) misses the rate because 128 bursts are outstanding at most, and
       is a known failure
   * - Descriptor rings with wrap and field validation
     - ``ring_wrap``, ``index_wrap``, ``desc_checks``, ``desc_limits``,
       ``err_desc``, ``unit-desc_fetch``
   * - CSR prefetch, monotonic offsets, every index below the row count
     - ``index_fault``, ``desc_checks`` (decreasing row pointers),
       ``err_csr``, ``stream_lag`` and its variants, ``unit-csr_stream``
   * - INCR bursts at any 4-byte start, split at 4 KB, slots reserved before
       issue
     - ``align_4k``, ``many_queues`` (random row offsets), cover points
       ``align_class_0`` to ``align_class_15`` and ``straddle_4k``,
       ``unit-gather_issue``. Every test checks that no burst crosses 4 KB and
       that ``m_gather_rready`` never falls
   * - Out-of-order IDs in, CSR order out
     - Every top-level test, ``decerr_reuse``, ``unit-return_buf``, and the
       return-buffer proofs of ``make formal``
   * - 32 FMA lanes and a 32 KB accumulator that interleave rows without
       reordering a chain
     - ``unit-reduce`` (7-cycle accumulate loop, interlock and forwarding
       reached), ``target1_util``
   * - Output writes on the shared 256-bit port, with the completion posted
       after every B response of the job
     - Every top-level test, where the harness fails a record posted while an
       output write of its job is unanswered. ``write_stall``, ``err_write``,
       ``unit-out_writer``, ``unit-mem_port``
   * - Abort of one queue on a bad index, a bad descriptor, SLVERR or DECERR,
       with its beats drained, its slots freed and a fault record posted
     - ``index_fault``, ``err_gather``, ``err_desc``, ``err_csr``,
       ``err_write``, ``desc_checks``, ``abort_outstanding``,
       ``two_job_faults``, ``repeat_faults``, ``fault_count``
   * - Quiesce and queue reset under traffic
     - ``quiesce``, ``quiesce_abort``, ``queue_reset``, ``reset_storm``,
       ``reset_abort``, ``race_quiesce_abort``, ``race_quiesce_fetch``,
       ``race_reset_end``, ``race_reset_fault``, ``race_reset_done_access``,
       ``race_disable_waiters``
   * - Targets 1 to 4
     - ``target1_util`` to ``target4_latency``, full build only (see
       `Targets`_)
   * - Testbench memory with latency spread, ID reordering, backpressure and
       error responses
     - ``make top-selftest``, which checks the memory model on its own, and
       ``stall_bursts`` and the ``random_stall`` tests
   * - Model cross-checked against softfloatpy, ml-dtypes and NumPy
     - ``make cross-check``
   * - Invariants of the requirements
     - See `Invariants`_
   * - Corner cases: an index equal to the row count, a row straddling 4 KB,
       infinite, NaN and subnormal weights, an abort with slots held and beats
       outstanding, a ring wrapping while its doorbell is rewritten
     - ``index_fault`` (column 100 of 100 rows), ``align_4k``,
       ``special_values``, ``abort_outstanding`` and ``held_ar_abort``,
       ``ring_wrap`` and ``race_doorbell_wrap``. Each has a cover point
   * - Proofs that no slot is lost or duplicated and that a backlogged queue
       is granted within a bound
     - ``make formal``, bounded at small sizes
   * - Reset alone, in mid-traffic and with an access in the first cycle
       after it, and no transfer while in reset
     - ``chip_reset``, ``reset_traffic``, ``race_reset_ports``,
       ``trace_instance_strap`` (resets while idle), the harness check that
       every valid and ready output is low in reset, and for the queue reset
       ``race_reset_done_access``
   * - One 480 MHz clock on ASAP7, full size synthesized and timed, reduced
       build laid out from the same configuration and SDC
     - ``make synth`` and ``make pnr``. The reduced build is laid out unit by
       unit, and ``make pnr`` does not pass yet
   * - CI targets: lint, self-checking tests, elaboration, coverage, formal
       proofs and 30 mutants
     - ``make lint``, ``make test``, ``make elab``, ``make coverage``,
       ``make formal`` and ``make mutants``

Every top-level and unit test runs in ``make test``. The measured figures and
the state of each sign-off run are given in the README.

Coverage
--------

Every unit and top-level simulation is built with Verilator line and
user coverage, so ``make test`` leaves one coverage file per run in
``build/cov``. ``make coverage`` merges them with ``verilator_coverage``,
reports lines and branches per unit, lists every cover point with its hit
count, names the files with the most missed lines and branches, and writes
annotated sources to ``build/coverage/annotated``. It runs only the tests that
have no result yet, so after ``make test`` it only merges.

Every point is summed over instances, builds and runs before it is counted. A
line is hit when a line or branch point that spans it was hit. A branch is an
``if`` or ``else`` arm from Verilator's branch points, or an ``else if`` or
``case`` arm, which Verilator records as line points only. The target is 90%
of the lines and 90% of the branches of the RTL. The exclusions are listed
with their reasons in ``dv/cover/cover.vlt``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Excluded
     - Reason
   * - ``rtl/chk``
     - Checkers hold assertions only and are not shipped logic
   * - ``dv``
     - Testbench, harness and cover modules. Their cover points still count

The run prints a ``PASS:`` or ``FAIL:`` line for ``coverage_lines``,
``coverage_branches``, ``coverage_data`` (a run that left no coverage file)
and each cover point that was never hit (``cover_<name>``). These lines go
through the same known-failures list as the tests, so a shortfall that is
listed there is reported and does not fail the target.

Mutants
-------

The mutant table ``dv/mutants/mutants.tsv`` holds deliberate test bugs, one
line each, with the old text, the new text and the unit test that must catch
it. ``make mutants`` applies each row to its own copy of the tree and runs the
test there, several rows at a time. A row is found by its old text, on the
drawn line or the nearest line that holds the same text, so edits elsewhere
in the file do not lose it.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Verdict
     - Meaning
   * - killed
     - The test failed, by a check or by its cycle watchdog
   * - survived
     - The test passed. The row needs a new test or a proof of equivalence
   * - waived
     - The test passed and the row is in ``waived.tsv`` with its reason (at
       most two rows)
   * - gone
     - The old text is no longer in the file
   * - no-build
     - The mutated copy does not build
   * - timeout
     - The wall-clock limit ran out. This is no verdict and fails the target

The run ends with ``mutants: N killed, N waived, N survived, N gone``.
A row leaves the table only when it is gone or does not build, or when a
newly drawn row survives its first run and is equivalent by reading because
its one change lets a loop run once past the end of its arrays, whose writes
are dropped (M45 and M48, a lane loop and a queue loop of the reduction). Such
a row is retired with that reason and replaced at once, and never waived.
``draw.py retire build/mutants/results.tsv`` moves such rows to
``retired.tsv`` with the reason, and you commit both tables.
``draw.py refill TEST FILE...`` then draws one new row for each retired row
of that test that has no replacement yet, from the unit's files. It uses the
same operator list and ``shuf`` with a random source made from the seed in
the table header, so the draw can be repeated. New rows are appended, and the
retired row records the ID that replaced it.

Rows M36 to M43 were not drawn. They were chosen by hand in the CSR streamer's
stream cursors, row tags, store counts and last-pointer pick, which were added
after the draw. M42 and M43 (a row tag one bit narrow) show only from row 128
of a job, when the walker's row slice owns its block and needs a chunk that a
slice without a block may not take. The long-pairs phase of
``make unit-csr_stream`` builds that case at a chunk cap of 2 with one block
per queue. Its jobs have 300 rows in pairs that share a beat of the column
array, a row of 6 nonzeros from the start of the beat and a row of 10 that
runs into the next beat. When the second row takes the block first, the first
row's nonzeros keep the shared beat's chunk in use, and only a block owner may
take the second chunk under the cap. A walker that misses its own block then
hangs the queue, and the watchdog fails the test. M43 is also caught by the
owner-tag assertion of the streamer's checker.

Gate-level simulation
---------------------

``make gls`` builds a gate-level netlist of the reduced build and runs two
checks on it: a reset check from X in Icarus and one top-level test in
Verilator. The full-size netlist needs more than 18 GB to compile in Icarus,
so both checks run on the reduced build. It has the same RTL, SDC and flow
settings, and it keeps all 32 FMA lanes.

``syn/gls_netlist.sh`` reads the reduced build flat with ``syn/flat_rtl.sh``,
as ``make synth`` reads the full build, and maps the top with the FMA, dequant
and output-multiplier lanes as black boxes. Each lane is then mapped once on
its own and appended to the top netlist, which every lane instance uses. The
script fails on a driver conflict or a driver resolved to a constant in the
synthesis logs, and on any module left undefined other than a cell or a
register-file macro. It deletes the last netlist before it starts, so a
failed run leaves nothing to check.

Both checks use the register-file models in ``dv/gls``. Before the reset
check, ``tb_macro`` compares them with a reference array over 20,000 random
operations (``gls_macro``). A write with an unknown enable or address spoils
the whole model, and a read with an unknown enable or address returns X, so
the models never hide an unknown control.

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Check
     - Method
     - Passes when
   * - ``gls_reset``
     - Icarus with the platform's ASAP7 cell models, specify blocks off. Every
       flop and memory row starts at X, and every input is idle. Reset is held
       for 64 cycles, the ID register is read in the first cycle after
       ``rst_n`` rises, and the block then idles for 256 cycles
     - From cycle 33 of reset, every handshake output and ``irq`` is 0. After
       reset, every handshake output is known in every cycle, the ID, length,
       address and response fields are known whenever their valid is high,
       and the ID read returns the ID value with OKAY
   * - ``gls_top``
     - Verilator with every cell replaced by its Liberty function, read by
       Yosys from the slow-corner libraries. Internal net names are dropped,
       and every gate net with a single reader is folded into that reader's
       expression. The lanes stay modules. The harness, model and test are
       those of the reduced-build RTL tests, with flops and memories started
       random
     - The test passes its scoreboard, as ``make top-reduced_<test>`` does on
       the RTL

The default test is ``formats``, which runs every table format, every mode
and both output formats through the lanes. ``make gls GLS_TEST=<name>`` runs
another test of the reduced build. Verilator has no X, so the start from X is
covered by the reset check only.

You can run the steps one at a time with ``make gls-netlist``, ``make
gls-reset`` and ``make gls-top``. Each step of the checks has a time limit of
``GLS_STEP_LIMIT`` seconds (default 14,400). A missing netlist, a tool that
fails or a step that runs out of time prints a ``FAIL:`` line, and ``make
gls`` ends with the usual ``N passed, N failed`` summary.

Verilator's memory grows with the nets and statements it reads, and the
Liberty functions give one net per cell pin. Folding every gate net that has a
single reader into that reader is what brings the netlist within reach, because
Verilator keeps every declared net through elaboration, where its peak is
reached. The C++ is compiled at ``-O0``, because the netlist's files compile
several times faster than at ``-O1``, which more than makes up for the slower
run. Verilator still writes the code of a lane once per instance.

The figures below come from one call of ``make gls`` on the revision before the
arbiter's credit scan marks. The whole call took 151 minutes.

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Step
     - Result
     - Time and peak memory
   * - ``gls-netlist``
     - 807,210 cells: 313,218 in the top, 32 FMA lanes of 11,092, 32 dequant
       lanes of 3,333 and 8 output multipliers of 4,049. No driver conflict
     - 4,138 s to map the top, 4.0 GB in the flat read
   * - ``gls-reset``
     - Every handshake output and ``irq`` 0 in reset, every control output
       known in each of the 288 cycles after it, the ID register correct in
       the first cycle
     - 371 s and 7.5 GB to compile, 379 s to run
   * - ``gls-top``
     - ``formats`` passed its scoreboard with all 42 records in 63,942 cycles
     - 3,498 s in all and 3.7 GB, 1,524 s of it to run ``formats``

The record lines of ``gls-top`` were the same, cycle for cycle, as those of
``make top-reduced_formats`` on the same RTL. Note that this comparison was made
by hand and is not part of ``make gls``.

Continuous integration
----------------------

``.ci/run`` installs ccache and the Python reference packages and runs six
targets, each timed: ``lint``, ``test``, ``elab``, ``coverage``, ``formal`` and
``mutants``. It fails at the end if any target failed. ``make lint`` and
``make elab`` need nothing from the tests, so they run in the background beside
``make test`` and their output is printed after it. ``make formal`` stays in the
foreground, because its proofs have a wall-clock time-out that a loaded machine
could reach.

``make test`` runs every build and run under one make job server with ``JOBS``
jobs (default: the number of cores). ``reduced_index_wrap``, the longest run,
starts as soon as the reduced binary is built, beside the other builds. The
other runs start once every binary is built, in the order of ``LONG_RUNS`` in
the ``Makefile``, longest first, so that the long runs overlap the short ones. When you add a long test, add it to that
list. Top-level builds compile the model code at ``-Os``, which runs the long
tests faster than ``-O2`` with the same results. Unit builds compile it at
``-O1``, or at ``-O0`` for the units whose runs stay within a few seconds.
Start-up code is compiled at ``-O0`` everywhere. Verilator splits the model into
functions of about 1,000 statements, because gcc takes many minutes on a single
function of several megabytes. ccache keeps the Verilator runtime and every
unchanged file across builds and mutant copies, and a binary that is up to date
is not rebuilt.

Coverage instrumentation makes the long top-level runs about twice as slow.
``make COVER=0 test`` builds without it when you only need the results, and
``make coverage`` then refuses to run.
