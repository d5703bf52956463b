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
     - 30 one-line RTL faults, each applied to a copy and run against the
       test named in the mutant table
     - ``make mutants``
   * - Coverage
     - Line and branch coverage of the RTL, and the cover points below. This
       level is not built yet, so no coverage figure is claimed
     - ``make coverage`` (planned)

Testbench memory
----------------

The harness memory serves ``m_gather`` and ``m_mem`` from one sparse byte
array. Each burst gets a latency drawn from the run's distribution, and
responses of different IDs leave in order of their due time, so they reorder
across IDs. Beats of one ID stay in order. The memory drives random ready and
valid gaps on every channel and can answer any burst with SLVERR or DECERR on
a chosen beat.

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
ABORTING and in FAULTED, while the other queues run.

Cover points
------------

Each cover point is to be a concurrent ``cover property`` in a bound checker or
a counter in the harness, reported by ``make coverage``, which fails when one is
not hit. That target is not built yet. Until it is, the list is the plan that
the directed and random tests were written against, and no point is claimed as
hit.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cover point
     - Hit when
   * - ``fmt_fp32``, ``fmt_bf16``, ``fmt_fp16``, ``fmt_int8``
     - A job of each table format completes
   * - ``mode_sum``, ``mode_sum_weighted``, ``mode_mean``,
       ``mode_mean_weighted``, ``mode_max``
     - A job of each mode completes
   * - ``out_fp32``, ``out_bf16``
     - A row is written in each output format
   * - ``align_class_0`` to ``align_class_15``
     - A request starts at each 4-byte offset within a 64-byte beat
   * - ``straddle_4k``
     - A request is split at a 4 KB boundary into two bursts
   * - ``straddle_4k_int8_header``
     - An INT8 header range crosses a 4 KB boundary
   * - ``slices_1`` to ``slices_4``
     - A row of each slice count completes
   * - ``empty_row``, ``empty_job``, ``all_empty_rows``
     - An empty row, a job with zero rows, and a job whose rows are all empty
   * - ``fault_<code>``
     - Each of the thirteen fault codes is recorded. ``ADDR_CHECK`` is hit in
       the gather issuer's unit test by forcing a mismatch
   * - ``index_equal_rows``
     - A column index equal to ``W_ROWS`` is refused
   * - ``nan_weight``, ``inf_weight``, ``subnormal_weight``
     - Each class of special weight reaches a lane
   * - ``abort_slots_outstanding``
     - An abort starts while the queue holds slots whose beats are still
       outstanding
   * - ``abort_grant_to_ar``
     - An abort starts between a grant and the AR handshake of its burst
   * - ``abort_older_fault``
     - The older job faults while the younger is aborting
   * - ``error_beat_first``, ``error_beat_middle``, ``error_beat_last``
     - An error response on the first, a middle and the last beat of a gather
       burst
   * - ``resume``
     - A queue is resumed from FAULTED and completes later jobs
   * - ``queue_reset_active``, ``queue_reset_aborting``,
       ``queue_reset_faulted``
     - A queue reset in each state
   * - ``quiesce_busy``
     - Quiesce is set while jobs run and ``QUIESCED`` is reached
   * - ``ring_wrap_doorbell``
     - The ring wraps while its doorbell is rewritten, and the tail wraps
       past 65,535
   * - ``doorbell_dropped``
     - A doorbell beyond the ring size is dropped
   * - ``doorbell_head_same_cycle``
     - A doorbell write lands in the cycle that head advances
   * - ``rw_star_refused``
     - An RW* write is answered SLVERR
   * - ``cap_change_mid_job``
     - Each of the four caps is written while a job of its queue runs
   * - ``cap_floor``
     - A cap is lowered below the largest request of a running job
   * - ``min_caps``
     - A job runs with every cap at its minimum (chunks 2)
   * - ``weight_zero``
     - A queue with weight 0 holds work while others run
   * - ``reorder_depth_1``, ``_8``, ``_64``
     - A beat is released after at least 1, 8 and 64 later-issued bursts
       returned before it
   * - ``ring_full``, ``tags_full``
     - Every slot or every tag is in use
   * - ``interlock_stall``
     - The reduction interlock stalls on a read-after-write hazard
   * - ``backpressure_<channel>``
     - Ready or valid held low for at least 16 cycles on each of gather AR
       and R, memory AR, R, AW, W and B, and the register AW, W, B, AR and R
   * - ``unknown_id_gather``, ``unknown_id_mem``
     - A response with an ID that is not outstanding
   * - ``reset_mid_traffic``, ``access_first_cycle``
     - Block reset with bursts outstanding on both ports, and an access in the
       first cycle after reset

Invariants
----------

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Invariant
     - Where it is checked
   * - Every return slot is filled and consumed exactly once
     - Return buffer checker (fill and release per slot), the return buffer's
       unit test, and a SymbiYosys proof at a small size
   * - Every chain follows CSR order
     - Bit-exact comparison of every output with the model on order-sensitive
       sets (``cancellation.json`` and the random sets, where a swap of two
       terms changes the bits), the arbiter checker (a queue's requests are
       taken in offer order) and the return buffer checker (release in slot
       order)
   * - No queue exceeds its caps
     - Fair arbiter checker against the effective caps, and the harness, which
       counts each queue's outstanding beats at the gather port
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
