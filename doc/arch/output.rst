Output writer
~~~~~~~~~~~~~

The output writer (``hgm_out_writer``) turns final vectors and empty row slices
into writes on the memory port, counts the B responses of every job and writes
the completion and fault records. It is a chain of decoupled stages:

#. The input stage takes final vectors and empty slices into a two-entry skid
   each, so that ``final_vec.ready`` and ``empty.ready`` come from flops. From
   the skid heads it places one item per cycle in the item queue, a 64-entry
   RAM queue. The first item of every row slice also enters the slice
   preparation pipeline.
#. Slice preparation computes the binary32 reciprocal of the row count and the
   slice address ``out_addr + row * out_stride + 256 * slice * osize``, where
   ``osize`` is 4 for FP32 and 2 for BF16 output. It takes 32 cycles and
   accepts one slice per cycle. Its results go to the slice queue.
#. The scheduler takes one slice at a time. It issues the AW work of the slice
   and then feeds the elements of its items to the format pipeline, one group
   of 8 per cycle.
#. The format pipeline scales the 8 elements of a group and packs them into a
   256-bit word. An FP32 word is one group and a BF16 word is two.
#. The beat builder shifts the word stream to the start offset of the slice,
   adds the byte strobes and drives W.
#. The tag unit (``hgm_out_tags``) gives every burst a write tag and turns
   each B response into a row count or a finished record.

The item and slice queues use the read register of their RAM as the queue
head. The next entry is read in the cycle the head is taken, so either queue
delivers one entry per cycle with no head buffer of its own. This relies on
the RAM wrapper holding its read data between reads, as the register-file
macros and the flop model both do. Each queue holds 65 entries (64 in the RAM
and the head).

The job fields that slice preparation needs (``out_addr``, ``out_stride``,
``rows`` and ``last_slice``) and the descriptor index and job tag of the
records are kept in a table RAM with one entry per queue and job slot, written
at dispatch. The reciprocal unit hands the queue and job of a slice to the
table one cycle before its result, so the fields arrive in step with it. At
full size the 32 entries of 162 bits are placed in a 64-entry table so that
the wrapper maps them to register-file macros.

Slice reads come at a fixed time and go first. The record builder reads the
table in a cycle without a slice read. If its read is refused, new final
vectors and empty slices are held in the input skids (``lookup_hold``) from
the next cycle until the read is made, and because a slice read follows its slice start by the reciprocal
latency, a free cycle comes within 32 cycles. A record is read once per job,
so the hold is rare and short.

The job slots count their outstanding B halves in flops, because each B
response changes one slot and the completion check looks at every slot each
cycle. At most one B response arrives per cycle, so one subtractor serves all
32 counters.

Vectors of one request must arrive in order and must not be interleaved with
another request. An empty slice is taken only between requests. The
accumulator block of a request is freed (``free.acc_valid``) in the cycle
after its last vector is taken, whether the job is aborted or not.

Output rate
^^^^^^^^^^^

The reduction takes at most one vector of 32 elements per cycle, and an output
row of ``n`` nonzeros leaves it only after ``n`` vectors of each of its
slices. Final vectors therefore carry at most ``32 / n`` elements per cycle
for 16-bit and INT8 tables, and ``16 / n`` for FP32 tables, where the gather
port needs two beats per vector. The write port takes 8 FP32 or 16 BF16
elements per beat.

.. list-table:: Write rates
   :header-rows: 1

   * - Output
     - Elements per cycle
     - Gather port at full rate for
   * - FP32
     - 8, the port rate
     - 4 or more nonzeros a row (2 or more from FP32 tables)
   * - BF16
     - 8, half the port rate
     - 4 or more nonzeros a row (2 or more from FP32 tables)
   * - Empty slice, either format
     - One zero beat per cycle, the port rate
     - no gather beats

The 8 multipliers therefore give BF16 output the rate the port gives FP32
output, and neither limits the gather port unless rows have fewer than 4
nonzeros. Target 1 and the utilisation runs use 1 to 80 nonzeros a row, 40.5
on average, which needs about 0.8 elements per cycle. Targets 2 and 3 use 8
and 16, and target 4 uses 8 in its probe and 20 to 40 in its load. More
multipliers would only speed up BF16 rows of 1 to 3 nonzeros.
An empty slice writes zero words that bypass the multipliers, so its rate is
set by the port alone.

Mean scale and output format
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

For mean, every element is multiplied by the reciprocal of ``meta.row_nnz``
in one binary32 multiply with round-to-nearest-even. For sum and max the same
multiplier runs with ``1.0``, which is exact, so every output passes the same
pipeline. Subnormal inputs and results are kept, ``Inf`` times the reciprocal
is ``Inf``, and every NaN becomes ``0x7FC00000``. BF16 output rounds the
binary32 result to nearest even, and NaN becomes ``0x7FC0``. Empty slices
write ``+0`` in every mode.

The 8 multipliers (``hgm_out_fmul``) share one scale per group. The format
pipeline unpacks the scale once and registers its normalized significand
``B`` and ``3B``. Each lane splits its own normalized significand into 12
radix-4 digits, selects ``0``, ``B``, ``2B`` or ``3B`` for each, and reduces
the 12 rows to a sum and a carry word in five carry-save levels. The next
stage adds the two into the 48-bit product. The sticky bit of the rounding
comes from trailing zeros, because the exact product has as many trailing
zeros as its two significands together, so no mask of the shifted-out bits is
needed. The multiply takes 6 cycles. The 8 BF16 results of the first group of
a word are kept in the low half of the output word until the second group
fills the high half.

The reciprocal unit (``hgm_out_recip``) is a restoring divider with one
quotient bit per stage. The count ``n`` is shifted left until its leading one
is bit 31, giving ``D``. If ``D`` is ``2^31``, ``n`` is a power of two and the
result is exact. Otherwise the unit divides ``2^32`` by ``D``. After step
``i`` it holds ``2^(32+i) = Q_i * D + R_i`` with ``0 <= R_i < D``, so after
24 steps ``Q`` is ``floor(2^56 / D)`` and ``R`` is the exact remainder. The
round bit is the last quotient bit and the sticky bit is ``R != 0``, both
exact, so the rounding is correct for every 32-bit count. A count of zero
gives ``+Inf``. The unit testbench also compares 90,635 counts with a
binary128 quotient rounded to binary32, including every count below
``2^16`` and every ``2^k - 1``, ``2^k`` and ``2^k + 1``.

Write bursts
^^^^^^^^^^^^

A row slice covers the bytes ``[A, A + elems * osize)``. It is written with
INCR bursts of 32-byte beats (AWSIZE 5), split at the 4 KB boundary, so a slice
is one or two bursts. Bytes outside the slice are never strobed.

.. list-table:: Write burst fields
   :header-rows: 1

   * - Field
     - Value
   * - AWADDR
     - First byte of the burst rounded down to 32 bytes. The second burst of a
       split slice starts on the 4 KB boundary
   * - AWLEN
     - Beats of the burst minus one, at most 32
   * - AWID
     - Client bit 0 and a write tag from a ring of 64
   * - WSTRB
     - Partial on the first and last beat of the slice, full in between
   * - W order
     - Same as AW order. Every W beat of an issued AW is sent, also after an
       abort

W may run ahead of AW. The memory port must accept W before its AW.

The tag unit allocates tags from a ring of 64 in AW order and retires them in
that order once their B responses have returned. Its tag table is a RAM with
one write port, read once per B response. It is placed in a 128-entry table,
of which 64 entries are used, because the wrapper keeps a 64-entry table of
this width in flops, which take about seven times the area of the macro. A split slice takes two tags, and the entry of the second tag
is written in the cycle after the first, when the scheduler never allocates.
Its B response cannot arrive before its AW, which leaves the unit later.

Completion and fault records
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A job is complete once ``2 * rows * (last_slice + 1)`` halves have returned
their B responses. A slice counts two halves, and each burst of a split slice
returns one. A job with zero rows completes at once. Only the oldest live job
of a queue can complete, so jobs of one queue complete in descriptor order.
A job that is aborted, that took a bad descriptor or that saw a B error never
completes.

The record is written at ``cpl_base + (desc_index mod 2^ring_log) * 16``. Its
layout is the ``hgm_cpl_t`` layout of the register header. The instance ID
comes from ``cfg.instance_id``. After the B response of the record,
``record.done_valid`` pulses with ``done_fault`` low and
``status.complete_event[q]`` pulses. A fault record request from the fault
manager is taken ahead of completion records and ahead of every queued row
slice of other queues. It waits only for the slice that is being streamed.
Its ``done_valid`` pulse has ``done_fault`` high.

A B error (SLVERR or DECERR) on a row write raises ``FAULT_WRITE_RESP`` for
the job, with the row of the burst and nonzero index 0. A B error on a record
write is not reported.

Abort
^^^^^

While ``abort.jobs[q][j]`` is set, new slices of that job are dropped as they
leave the input skids. The readies never depend on ``abort.jobs``, so an
aborted vector is always taken first and dropped afterwards. A slice that is open when the abort arrives is closed with a marker and
then dropped whole by the scheduler, so no burst is ever started for part of a
slice. The marker is an item like any other. While the item queue is full the
slice stays open and no final vector is taken, because the scheduler pairs
each slice with the items up to its terminal one. Slices that already have their AW issued are written completely.

``abort.drained[DRAIN_OUT][q]`` is driven from a register that is set by
reset. Its next value is high when no item of an aborted job of the queue is
in an input skid and no slice of such a job is queued, open or waiting for a B
response. During a queue reset it also waits for a record of that queue that
is still in flight. The report therefore lags the writer's own state by one
cycle, as the reports of the other units do.

Synthesis and timing
^^^^^^^^^^^^^^^^^^^^

``syn/unit_timing.sh hgm_out_writer rtl/out.f`` synthesizes the writer at full
size and times it at the slow corner at 2,083 ps before placement, on data pins
only. The flat run gives 83,834 ASAP7 cells and a worst setup slack of
+187.8 ps, on a path from the ``job.fields`` input through the adder of the
dispatch halves target to the ``remaining`` counter. For the split by module,
the same script runs with ``SYNTH_HIERARCHICAL=1``, which keeps every module.
Keeping the hierarchy stops optimization across module boundaries, so its
totals differ a little from the flat run.

.. list-table:: ``hgm_out_writer`` by module, hierarchy kept
   :header-rows: 1

   * - Module
     - Cells
     - Area (um2)
   * - Output multipliers (8 of ``hgm_out_fmul``)
     - 33,264
     - 4,192
   * - Write tag table (one 128 x 64 macro)
     - 3
     - 275
   * - Job table (``hgm_out_jobs``, without its RAM)
     - 13,320
     - 1,695
   * - Reciprocal (``hgm_out_recip``)
     - 10,111
     - 2,001
   * - Slice preparation (``hgm_out_prep``, without the reciprocal)
     - 8,213
     - 1,216
   * - Scheduler and input stage (``hgm_out_writer`` itself)
     - 9,676
     - 1,249
   * - Beat builder, format, records and tags
     - 13,840
     - 1,760
   * - Item, slice and job RAMs (23 macros of 64 x 64)
     - 29
     - 5,275
   * - Whole unit
     - 88,456
     - 17,663

The hierarchical run has a worst setup slack of +473.3 ps, on a path from the
``final_vec.valid`` input through the choice between a final vector and an
empty slice to the normalized divisor of the reciprocal. It predates the input
skids and the last change to the job table, which takes the zero flag of a
dispatched job from its row count and only shortens a path.

The unit port budgets of ``syn/constraint.sdc`` (inputs arrive 625 ps after
the clock and outputs are due 625 ps after it) are checked with the
multipliers black-boxed from their own run:

.. code-block:: console

   $ JOBS=2 bash syn/unit_timing.sh hgm_out_fmul rtl/out.f
   $ BLACKBOXES=hgm_out_fmul JOBS=2 bash syn/unit_timing.sh hgm_out_writer rtl/out.f

.. list-table:: Unit timing with port budgets
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - Worst setup slack
     - Failing outputs
   * - ``hgm_out_fmul``
     - 4,049
     - 514
     - +525.5 ps
     - none
   * - ``hgm_out_writer``, eight multipliers included
     - 95,457
     - 19,009
     - +146.0 ps
     - none

The worst path of the writer runs from the ``job.fields`` input into the
``remaining`` counter of the job table, the worst path to an output port has
+281.4 ps, and no reset endpoint fails.

Fault manager
~~~~~~~~~~~~~

The fault manager (``hgm_fault_mgr``) keeps one state per queue and drives the
abort handshake for every unit.

.. list-table:: Queue states
   :header-rows: 1

   * - State
     - Entered when
     - Left when
   * - DISABLED
     - Reset, or a queue reset has finished
     - ``enable`` is set. After a queue reset ``enable`` must have been
       cleared first
   * - ACTIVE
     - ``enable`` is set, or ``resume`` while FAULTED
     - ``enable`` is cleared, or a live job faults
   * - ABORTING
     - A live job faults
     - The fault record has its B response and every aborted job is released
   * - FAULTED
     - As above. ``status.fault_event[q]`` pulses
     - ``resume`` or a queue reset
   * - RESETTING
     - ``queue_reset``
     - Every unit has drained the queue and the arbiter's sweep of its
       blocks has ended

The manager tracks which job slots of a queue are live and which was
dispatched first. A slot becomes live at a dispatch (``job.valid``) or at a
bad-descriptor dispatch (``job.bad_valid``). It stops being live at its
record's ``done_valid`` or at the release of its abort.

A fault of a live job J aborts J and the job dispatched after it. An older job
runs on. Faults of jobs that are not live are ignored. When several faults hit
one job, the first one is kept, and within one cycle the lowest source index
wins. A fault of the older job while the younger one aborts adds the older job
to the abort and moves the record to it. A job dispatched while the queue is
aborting is aborted as well.

``abort.jobs[q]`` is held until every ``abort.drained[u][q]`` is high. The
manager ignores ``drained`` for the first four cycles after the job mask
changes, so a unit must lower ``drained`` within four cycles of a new mask.
Then ``abort.release_q[q]`` pulses for one cycle with the jobs still asserted,
and the jobs are cleared in the next cycle. If the older job is still live,
the manager waits for its completion. Then it requests the fault record
(``record.fault_valid``) with the code, row and nonzero index of the kept
fault. Requests of several queues are taken in round-robin order. When the
record's ``done_valid`` arrives, ``status.fault_record[q]`` and
``status.fault_desc_index[q]`` are updated and the queue is FAULTED.

A queue reset aborts both job slots and asserts ``abort.flush[q]``. No record
is written. After the release the queue stays RESETTING while
``abort.holding[q]`` is high, that is until the arbiter's sweep of its blocks
has ended and it holds no slot, beat or queued grant, and only then is
DISABLED, so ``RESET_DONE`` comes when every resource of the queue is free. A queue reset that
arrives while a fault record request is waiting takes effect once the request
is taken.

Timing
^^^^^^

``syn/unit_timing.sh hgm_fault_mgr rtl/out.f`` synthesizes the full-size
manager (35,075 cells) and times it at the slow corner before placement, with
30% of the period as input and output delay on every port. The worst path runs
from ``job.qid`` to a queue's ``status.fault_record`` with +711.7 ps of slack,
and the worst register-to-register path, from the registered fault of a source
to the same register, has +1,234.4 ps.

Interface signals
^^^^^^^^^^^^^^^^^

Two interface signals serve these units in particular.

.. list-table:: Signals
   :header-rows: 1

   * - Signal
     - Driver
     - Use
   * - ``job.bad_valid``
     - Descriptor fetch
     - A descriptor that failed validation took ``job.slot``. Only
       ``desc_index`` and ``job_tag`` of ``job.fields`` are meaningful. The
       fault for it must not be raised before this pulse
   * - ``cfg.instance_id``
     - Top level
     - Instance-ID strap, written into every record

Tests
^^^^^

.. list-table:: Unit tests
   :header-rows: 1

   * - Test
     - What it runs
   * - ``make unit-out_writer``
     - 82 jobs on four queues with FP32 and BF16 output, sum, mean and max,
       dimensions 4 to 1,024, rows near 4 KB boundaries, empty rows and mean
       counts from 1 to ``2^32 - 1``. Random AW and W backpressure and B
       responses reordered across IDs. Two B errors with abort, release and
       fault record. A reset in mid-traffic with a dispatch in the first
       cycle after it. A fault record taken ahead of 32 queued row bursts,
       with new slices held back so that only queued rows are counted.
       An abort of an open request while the item queue is full.
       The reciprocal sweep described above. A sweep of 20,000 words
       through a second format pipeline, half FP32 and half BF16 (each BF16
       word as two groups), with
       reciprocals and arbitrary scales, subnormals, infinities and NaNs.
       Expected values come from ``gen.py`` (softfloatpy and ml-dtypes)
   * - ``make unit-fault_mgr``
     - Directed cases: a fault in job n+1 while job n drains, a fault in job n
       while n+1 issues, several faults on one queue, an older job faulting
       after the younger was released, a bad descriptor, queue reset with
       and without a pending abort, a unit that holds ``drained`` low, resume,
       a reset in mid-abort, and queue resets held by the arbiter through a
       sweep of random length and by slots left in the ring. Each reset must
       end in the second cycle after the arbiter lets go of the queue

Both tests pass. The abort time bound is measured at the top level, not here.
