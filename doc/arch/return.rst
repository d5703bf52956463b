Gather issuer
~~~~~~~~~~~~~

``hgm_gather_issue`` turns each grant into one to four AXI4 INCR bursts on the
gather port and writes one burst entry per burst into the return buffer. Each
burst takes its AXI read ID from a pool of free IDs that the issuer owns. It
keeps the window base, row stride, dimension, table format, mode and output
format of every dispatched job in a table indexed by queue and job slot, which
is written on each ``job`` dispatch.

Pipeline
^^^^^^^^

A grant passes eight register stages that move together. The pipeline stalls
only while its last stage still has bursts to send, so ``grant.ready`` depends
on registers alone.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - 1
     - Capture the grant and read the job table
   * - 2
     - Four partial products of ``column x stride`` (16x16 and 16x8 bits).
       Slice element count, byte ranges and the ``meta_t`` fields
   * - 3
     - First partial sum. Split of each range at 4 KB
   * - 4
     - Low 32 bits of the product. Pieces packed into bursts with their slot
       offsets
   * - 5
     - High 24 bits of the product
   * - 6
     - Low half of ``base + product``
   * - 7
     - High half of the address, the address check and the low page increment
   * - 8
     - The row's page and the next

No adder in the pipeline is wider than 33 bits.

Geometry
^^^^^^^^

The split uses only ``req.addr_low``, the low 12 bits of the first byte of the
first range, so the beat and burst counts always match the slots and IDs the
arbiter reserved. For 32-bit and 16-bit tables the first range starts past the
slice offset, and it lies in the page after the row start when ``addr_low`` is
below that offset. Each burst address is the row's page or the next one from
stage 8, joined with its 12-bit start. The full row address is only used for
these two pages and for the check. A row is at most 4,096 bytes (FP32 at
dimension 1,024) and a slice ends inside its row, so no request reaches a
third page, whatever the row's start.

When the low 12 bits of ``base + column x stride`` (plus the slice offset for
32-bit and 16-bit tables) differ from ``addr_low``, the issuer raises
``FAULT_ADDR_CHECK`` on ``FSRC_GATHER`` with the request's row and ``nnz`` 0.
It still issues every burst, at the true page with the low bits implied by
``addr_low``.

Bursts and the AR channel
^^^^^^^^^^^^^^^^^^^^^^^^^

The last stage sends one burst per cycle. In that cycle it takes the next ID
from the pool and drives ``burst`` with that ID, slot ``grant.slot`` plus the
beats of the earlier bursts, the beat count, the first and last burst flags
and the request's ``meta_t``. The same cycle loads the AR into a two-entry skid
buffer, so the AR handshake is at least one cycle after the burst entry.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Signal
     - Value
   * - ``m_gather_arid``
     - Burst ID from the pool
   * - ``m_gather_arlen``
     - Beats minus one
   * - ``m_gather_arsize``
     - 6 (64 bytes)
   * - ``m_gather_arburst``
     - INCR
   * - ``m_gather_arcache``
     - ``4'b0010``
   * - ``m_gather_arprot``, ``m_gather_arlock``
     - 0

An empty request takes the same pipeline and leaves as its ``meta_t`` on
``empty`` through a second skid buffer, with ``beats`` 0. Empty slices
therefore leave in grant order with respect to each other and to the bursts
of earlier grants.

ID pool
^^^^^^^

The pool is ``hgm_id_pool``. After reset it hands out the IDs that have never
been used, in the order 0, 1, ... ``NUM_TAGS - 1``, from a counter. After that
every ID comes from a FIFO of freed IDs, in the order they were freed. The next
ID waits in a register, so ``burst.tag`` and the AR payload come from a flop.

.. list-table::
   :header-rows: 1
   :widths: 28 22 50

   * - State
     - Size
     - Use
   * - Fresh counter
     - ``TAG_BITS + 1``
     - Next ID never used since reset, ``NUM_TAGS`` once all have been used
   * - Freed FIFO (``hgm_fifo``, flops)
     - ``NUM_TAGS`` x ``TAG_BITS``
     - Freed IDs in free order. It cannot overflow because only ``NUM_TAGS`` IDs
       exist
   * - Next ID register
     - ``TAG_BITS + 1``
     - The ID the next burst takes, and its valid flag
   * - Free register
     - ``TAG_BITS + 1``
     - ``free.tag_valid`` and ``free.tag``, registered before the FIFO write

Seen from the issuer, an ID is in use from the cycle its burst entry is
written until the return buffer pulses ``free.tag_valid`` with it, when the last
beat of its burst lands. The AR handshake of the burst follows the entry by at
least one cycle. A free sampled at clock edge n reaches the FIFO at edge n + 1,
so the ID can be written again with a burst entry sampled at edge n + 3 at the
earliest, and later when older freed IDs are ahead of it.

The issuer does not check the pool before it sends a burst. The fair arbiter
counts free IDs, reserves one for each burst of a grant and counts each
``free.tag_valid`` back, so the pool always holds an ID for the burst in the
last stage. The checker asserts this, together with two rules that it tracks
with a shadow bit per ID: a burst never takes an ID that is in use, and a free
never names an ID that is already in the pool.

Abort
^^^^^

The issuer never drops a granted request. A counter per queue and job slot
counts grants from the grant handshake to the AR handshake of their last
burst, or to the empty handshake. ``abort.drained[DRAIN_GATHER][q]`` is a
register, high after reset, that is loaded every cycle with whether every
aborted job of queue ``q`` (``abort.jobs`` or ``abort.flush``) has a count of
zero. It therefore reports the previous cycle.

Timing
^^^^^^

``syn/unit_timing.sh hgm_gather_issue rtl/ret.f`` synthesizes the full-size
issuer (42,531 cells, 5,370 of them in the ID pool) and times it at the slow
corner before placement, with the unit port budgets of Hingham-SpMM
Architecture, Layout. The last stage holds the first slot of each burst as a
register, added to ``grant.slot`` a stage earlier, so ``burst.entry`` is a
select on the burst index. The worst path runs from the burst index through
the last-burst compare to ``grant.ready``, with +167.3 ps of slack after the
script buffers high-fanout nets, and no reset endpoint fails. The worst
register-to-register path is the stage 2 partial product, with +862.7 ps, and
the worst endpoint in the ID pool has +1,254.6 ps.

Return buffer
~~~~~~~~~~~~~

``hgm_return_buf`` holds ``RB_SLOTS`` beats of 64 bytes in a data RAM behind
``hgm_ram_1r1w``. The arbiter allocates slots as a ring in grant order, and the
return buffer frees them in ring order. A gather ID is held only from the AR
handshake of its burst until the burst's last beat lands, and is then returned
to the gather issuer's pool. The burst's record stays in the ring at the
burst's first slot until the head has passed every slot of the burst. The ID
table and the landing lookup are in ``hgm_ret_ids``.

.. list-table::
   :header-rows: 1
   :widths: 28 24 48

   * - State
     - Size
     - Use
   * - ID table (flops)
     - per ID
     - Live, armed and dead flags, next landing slot, beats left, queue and
       job slot
   * - Row RAM
     - ``NUM_TAGS`` x 32
     - Row of each burst, read when an error beat lands
   * - Record RAM
     - ``RB_SLOTS`` x 150
     - ``meta_t``, first-burst flag and generation of each burst, at its first
       slot
   * - Data RAM
     - ``RB_SLOTS`` x 512
     - Beat data, written on landing and read on release
   * - Slot flags (flops)
     - per slot
     - First slot of a burst, filled, error
   * - Job-slot state (flops)
     - per queue and job slot
     - Generation, stale flag, slots in the ring, IDs live, released beats not
       yet taken

Landing
^^^^^^^

The burst entry writes the ID's table entry and the record at the burst's first
slot in the same cycle, and sets the first-slot flag. The entry is live from
then on. The return buffer watches the AR handshake on the gather port
(``m_gather_arvalid``, ``m_gather_arready`` and ``m_gather_arid``), which arms
the entry. The write clears the armed flag, so the AR must follow the write by
at least one cycle, as the issuer guarantees.

``m_gather_rready`` is high whenever ``rst_n`` is high. A beat passes three
stages.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - 1
     - Register the beat, its ID, ``m_gather_rresp`` and ``m_gather_rlast``,
       and sample the ID's armed flag
   * - 2
     - Read the ID table. The beat lands when the ID was armed in stage 1 and
       is still live. Write back the next slot and the beats left, so
       back-to-back beats of one ID land in consecutive slots, and register
       the landing slot
   * - 3
     - Write the data RAM, the filled flag and the error flag at the
       registered slot. Drive the free, status and fault outputs

In stage 3, ``free.beat_valid`` and ``status.beat_event`` pulse with the queue
for every landed beat, dead and error beats included. When the beat was the
burst's last (beats left reaching zero), ``free.tag_valid`` pulses with the ID
in the same cycle, and the issuer may write the ID again in the next cycle.

A beat that does not land pulses ``status.gather_id_error`` in stage 3 and
changes nothing else. It does not land when its ID is not below ``NUM_TAGS``,
is not live, or had no AR handshake in a cycle before the beat arrived. An
``m_gather_rlast`` that disagrees with the beats left also pulses
``status.gather_id_error``, and the beat still lands by the count. A stray beat
on an ID that has already been freed and armed again lands as a beat of the new
burst, as Hingham-SpMM Interface, Unexpected responses, describes.

An error beat (SLVERR or DECERR) fills its slot with the error flag set. Unless
its ID is dead or its job is under abort in stage 2, it raises
``FAULT_GATHER_SLVERR`` or ``FAULT_GATHER_DECERR`` on ``FSRC_RETURN`` in
stage 3, with the queue and job slot from the ID table, the row from the row
RAM and ``nnz`` 0. The owner is read with the beat, so a fault never names the
next owner of a reused ID.

Release
^^^^^^^

Release walks the ring one slot per cycle in two stages. In the head stage the
head slot advances when it is filled and the output path has room. It reads the
data RAM and the record RAM, and registers the slot's first-slot and error
flags. In the decision stage the record comes from the RAM at a burst's first
slot and from a holding register at its other slots. The slot is dropped when
it holds an error beat, when its job slot is under abort in that cycle, or when
the record's generation differs from the job slot's current one. Otherwise the
beat enters a three-entry output FIFO with its ``beat_info_t``. Whether
released or dropped, the slot is returned on ``free.slot_valid`` with its
queue in the next cycle.

The head advances only while the FIFO count plus the slot in the decision
stage is below three. A slot that is then dropped has also taken this credit,
which keeps the decision off the path to the RAM read. With ``beat.ready``
high, one slot is still released every cycle. The index in ``beat_info_t``
counts the slots passed since the first beat of the request's first burst, so
it is the beat's position in the request. ``err`` is always 0 in a released
beat.

Generations
^^^^^^^^^^^

Each job slot has a one-bit generation. The first cycle of an abort (rising
edge of ``abort.jobs[q][j]``, or of ``abort.flush[q]`` for both job slots)
advances it. The burst entry stamps the record with the generation that the job
slot will have after that cycle, or with its complement while the job is under
abort. Every record written before an abort then differs from its job slot's
generation and is dropped whole at release, whatever its beats did in the
cycle of the abort. A queue reset does not reset the generations.

An abort that begins while every record of its job slot in the ring is already
stale keeps the generation. A stale flag per job slot is set in the first cycle
of an abort and cleared once the abort has ended and the job slot has no slot
left in the ring. Without it, a queue reset right after a fault would turn the
one-bit generation back and release the faulted job's records once the reset
ends. This relies on the fence below, because only a dispatch could put a
current record next to stale ones.

Abort and drain
^^^^^^^^^^^^^^^

Every cycle, each live ID whose job slot is under abort is marked dead. An ID
written while its job is under abort is dead at the write. Dead IDs land and
are freed as usual, and their error beats raise no fault.

``abort.drained[DRAIN_RETURN][q]`` is a register, high after reset. Every
cycle it is loaded with whether, for every aborted job slot of queue ``q``, no
ID is live and no released beat waits between the decision stage and the
``beat`` handshake, so it reports the previous cycle. The drain never waits for
the ring head. Up to three beats of a job that were released before its abort
began can still be offered on ``beat`` while the abort is held, never after the
drain is reported. You must keep ``beat.ready`` independent of the abort.

``abort.fence[q][j]`` is high while the ring holds any slot of job slot
(``q``, ``j``). It rises in the cycle after the burst entry and falls in the
cycle in which the last such slot is returned on ``free.slot_valid``. The
descriptor fetcher must not dispatch a job into a fenced job slot. The fence
is a register loaded with the compare of the next ring count of its job slot,
so it has no lag against the count and no logic behind it.

Timing
^^^^^^

``syn/unit_timing.sh hgm_return_buf rtl/ret.f`` synthesizes the full-size
return buffer (78,453 cells, with 44 register files of 128 x 64, 32 for the
data RAM and 12 for the record RAM) and times it at the slow corner before
placement, with the unit port budgets of Hingham-SpMM Architecture, Layout.
Apart from ``m_gather_rready``, which is ``rst_n`` on a port of the block, no
path runs from an input to an output. The worst path runs from the read index of
the output FIFO to ``beat.info``, with +230.9 ps of slack after the script
buffers high-fanout nets, and no reset endpoint fails. The worst
register-to-register path runs from the head slot through the filled flag to
the read enable of a data RAM macro, with +455.8 ps. The landing slot is a
register, so its decode to the slot flags and the 32 data RAM macros starts a
cycle of its own. The table gives the worst endpoint of each part.

.. list-table::
   :header-rows: 1

   * - Part
     - Cells
     - Worst slack
   * - Slot flags, generations, counts and reports (``hgm_return_buf`` itself)
     - 5,039
     - +701.3 ps
   * - ID table and landing (``u_ids``)
     - 46,996
     - +859.4 ps
   * - Output FIFO (``u_out_fifo``)
     - 23,072
     - +808.5 ps
   * - Data RAM (``u_data_ram``)
     - 41
     - +455.8 ps
   * - Record RAM (``u_record_ram``)
     - 3,305
     - +455.8 ps

The head slot and landing slot registers still drive more load than the
library allows after the buffering (slews of up to 803 ps and 588 ps against a
limit of 320 ps), so the layout must buffer them. The return buffer has not
been laid out.

Protocol models
~~~~~~~~~~~~~~~

Two Murphi models in ``dv/murphi`` check the gather, return and abort protocol
with Rumur. ``make model`` builds both with ``-O2 -mcx16``, runs each on two
threads and fails on any error or on a cover point that is never reached.
``make model-liveness`` also fails on a liveness property that does not hold.
Neither is part of CI.

The message model (``gather_protocol.m``) takes one message per step. It holds
the fault manager with dispatch into two job slots, faults, the fault record,
resume and queue reset, and the arbiter with its free-ID count and the slot
and beat counts of each queue. One grant may still be made for a job after its
abort has begun, and the arbiter may instead drop it. The issuer writes each
burst entry with an ID from the pool (never-used IDs first, then freed IDs in
the order they were freed) and sends the ARs in grant order. The memory returns
beats of any ID in any order, in order within an ID, each OKAY or error. The
return buffer is the specified one, with the ID table, the records at first
slots, generations with the stale flag, dead flags, the fence and release in
ring order. A message that the receiving state does not expect is an error,
for example an R beat on an ID that is not armed or has no beats left, a burst
entry on a live ID, an AR on an armed ID, an empty pool at issue, or a record
written over one that has not been released. Ghost variables record which
burst owns each slot, which beat each slot holds and which bursts belong to an
aborted job. The model checks the following:

- Every beat lands in a slot that its burst reserved, and the head finds the
  beat that its record expects, so ownership, data and order hold.
- No beat of an aborted job is released, and no beat of a running job is
  dropped.
- No ID is written again while a beat of its previous burst can still land.
- No abort ends while a beat of an aborted burst is still to land.
- The free-ID count matches the pool, and the slot count of each queue equals
  the slots it holds in the ring and stays within its cap.
- From every state the ring can empty and every abort can end.

The pipeline model (``release_pipeline.m``) steps the return buffer one clock
at a time with its registers: the R input register, the ID table, the landing
register, the slot flags, the data and record RAMs, the generation and fence of
queue 0's job slot, the head, the decision stage with the held record, and the
output FIFO. Each cycle chooses a burst entry (queue, beats and any free ID),
an AR, an R beat, ``beat.ready``, and either a change of queue 0's abort or a
dispatch into its job slot. Only queue 0 is aborted, so queue 1 shows
interference. The model checks the same ownership, data, release and drain
rules as the message model. It also checks that the output FIFO never
overflows, that no abort ends while a beat of the aborted job waits in the
input register or the output FIFO, and that no beat of an aborted job is
offered on ``beat`` after its abort. ``make model-liveness`` adds two liveness
properties, that the head always moves on and that every abort ends.

Cover points make sure that the runs reach the cases of the ID pool and the
records.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Cover point
     - Model
   * - An ID is written again while beats of its earlier burst wait in the
       ring
     - ``gather_protocol``
   * - A dispatch waits on the fence
     - Both
   * - An abort begins in the cycle the last beat of a burst updates the ID
       table, and in the cycle it is written to its slot
     - ``release_pipeline``
   * - An abort begins between a burst entry and its AR
     - ``release_pipeline``
   * - A job dispatched after an abort into the same job slot takes the ID of
       a burst of the aborted job
     - ``release_pipeline``

.. list-table::
   :header-rows: 1
   :widths: 22 38 14 12 14

   * - Model
     - Size
     - States
     - Time
     - Result
   * - ``gather_protocol``
     - 2 queues, 2 IDs, 3 slots, slot cap 2, requests of one burst of 1 or 2
       beats or two bursts of 1 beat
     - 2,028,788
     - 138 to 209 s
     - No error
   * - ``release_pipeline``
     - 2 queues, 2 IDs, 3 slots, bursts of 1 or 2 beats, output FIFO of 2
     - 456,516
     - 112 to 162 s
     - No error
   * - ``release_pipeline`` with liveness
     - As above
     - 456,516
     - 316 to 415 s
     - No error

The times are for two threads. The sizes were cut to keep each run of
``make model`` under five minutes, and the liveness run, which takes longer, is
left to ``make model-liveness``. With four slots and both queues aborted, the
message model passes 13.7 million states without an error and does not finish
in 570 s on eight threads, so four slots are not checked.

Both models leave out requests of more than two bursts, bursts of more than
two beats, RAM contents other than the beat identity, and the meaning of the
metadata and the beat index. The memory always returns the right number of
beats with a correct RLAST, so the promise for stray beats is left to the unit
test. In the message model, queue 1 runs one job slot, is never aborted and
gets no error responses. A queue reset ends in ACTIVE rather than DISABLED, as
if software enabled the queue again at once.

The pipeline model leaves out error responses, queue reset and the second job
slot, so the stale flag never acts in it. Queue 1 sends only one-beat bursts,
and the output FIFO has two entries rather than three. The environment is
allowed more than the design allows it, so a pass also covers the design:

- The fault manager may end an abort after ignoring ``drained`` for two cycles
  rather than four.
- The issuer may write an ID again in the cycle after its last beat updates
  the ID table, and it may take any free ID rather than the oldest.
- A returned slot may be written again in the next cycle.
- A dispatch may follow in the cycle after the fence falls, and a burst entry
  of the new job in the cycle after the dispatch.

Findings
^^^^^^^^

Every trace is a directed case in ``dv/unit/return_buf`` under the name in the
table, and the decisions are in the design above. The last three cases were
also run against copies of
``hgm_return_buf`` with the fault of their trace planted, and each failed
because the stale beat was released. The queue reset during a held abort
fails when every rising edge of ``abort.jobs`` and of ``abort.flush`` advances
the generation. The second queue reset fails, after a queue reset and after a
job abort, when the stale flag is removed or is cleared as the abort ends. The
burst entry in the first cycle of an abort fails when the stamp is taken from
the generation register. The first of these cases still passes with only the
stale flag removed, because the flush rises while the job abort is held and the
generation sees a single abort. If you remove the stale flag from the message
model, or take the stamp from the generation register in the pipeline model,
the model fails within seconds on the trace of its finding.

.. list-table::
   :header-rows: 1
   :widths: 40 35 25

   * - Trace
     - Decision
     - Directed case
   * - Beat 0 of a two-beat burst lands, beat 1 returns SLVERR and aborts the
       job, and beat 0 is released because only tags with beats still to
       return had been marked dead
     - Mark every live tag of the job dead, up to the release of its last beat
     - Error beat behind a landed beat
   * - A request granted while its queue reset is held is released after the
       reset
     - Mark tags written under abort dead. The per-cycle marking also covers
       them, because the issuer holds each burst for a cycle after its write
     - Grant during a held abort
   * - The dead flag is a register, so the head releases a beat in the first
       cycle of the abort
     - Drop on ``abort.jobs`` in the release decision as well
     - Abort as the head unblocks, six offsets
   * - Releasing on FIFO occupancy alone overflows the FIFO by the beat in the
       read stage
     - Count the read stage in the release credit
     - Random traffic with throttled ``beat.ready``
   * - Drain reported from the landing count alone while a released beat waits
       for ``beat.ready``, and the beat leaves after the abort
     - Count released beats per job until the handshake
     - Abort with released beats held downstream
   * - A burst granted before the fault of its job is written during the
       abort, so it is dead and stamped stale, and lands. A queue reset takes
       over the abort, and the rise of ``abort.flush`` advances the generation
       a second time. Once the reset ends, the record matches its job slot
       again and its beat is released
     - Keep the generation while the job slot is under abort or holds stale
       records, with the stale flag of the next row
     - Queue reset during a held abort, with a landed stale record in the ring
   * - A queue reset aborts a job slot while a grant of its job is still in
       the issuer. The burst is written during the reset and lands, and its
       record still waits behind a slow beat of another queue when the reset
       ends. A second queue reset advances the generation of the empty job
       slot again, and the record is released
     - Keep the generation while the job slot holds stale records, with a
       stale flag that clears once the slot is neither aborted nor fenced
     - Second queue reset, or reset after a fault, with stale records in the
       ring
   * - A burst entry is written in the first cycle of its job's abort and
       stamped with the complement of the generation register, which is the
       generation the abort moves to. The beat lands, the abort ends after the
       drain, and the beat is released
     - Stamp with the complement of the generation after that cycle's update
     - Burst entry in the first cycle of an abort

Decisions
^^^^^^^^^

The specification left these points open, and the models settle them as
follows.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Question
     - Decision in the models
   * - Where is a slot dropped, given that the record RAM read takes a cycle?
     - In the decision stage, the cycle after the slot passes the head, with
       the abort of that cycle. The head takes release credit for every slot,
       dropped or not
   * - When does a slot leave the fence and the slot count of its queue?
     - In the cycle after its decision, together with ``free.slot_valid``
   * - When is an ID free again?
     - From the cycle after its last beat updates the ID table, one cycle
       earlier than the design frees it
   * - May ``drained`` be high in the first cycle of an abort, before the dead
       flags are set?
     - Yes. The fault manager ignores it for the first cycles of an abort, and
       two cycles are enough in the model
   * - Which jobs does a fault abort when both job slots are live?
     - The model tries both orders of dispatch, so the other job is aborted
       with the faulting one or keeps running

Verification
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 55 20

   * - Test
     - Coverage
     - Result
   * - ``make unit-return_buf``
     - 4 queues, 64 slots, 16 tags. Directed cases above, error beats on
       first, middle and last beats, unknown IDs, beats on tags whose AR
       waits for ``m_gather_arready``, an access in the first cycle after
       reset, then 60,000 cycles of random returns across IDs with random AR
       delays, throttled release, random aborts and queue resets, and two
       resets in mid-traffic. A reference model checks every released beat's data,
       metadata and index, the free and beat events, faults and the drain
       report
     - Pass
   * - ``make unit-gather_issue``
     - 4 queues, 16 tags. Windows at 4 KB and 64-byte edges, random strides
       and dimensions, all formats and slices, empty slices, wrong
       ``addr_low``, AR and empty backpressure, aborts, a reset in mid-traffic
       and a grant in the first cycle after reset. Every burst-table entry,
       AR and empty slice is compared with an independent split, and bursts
       are counted by their page from the row start. The largest row of every
       format is issued slice by slice 4 bytes after and 4 bytes before a page
       boundary, and a burst that would need a third page fails the test. One
       burst per cycle is checked with ready AR
     - Pass
   * - ``make model``
     - Both protocol models
     - Pass

``hgm_return_buf_chk`` sees the return buffer's ports only. It keeps its own
shadow of the ID table, the slots and the released beats and asserts that
every beat lands in its own reserved slot once, that every slot passes the
head once and in ring order, that every beat on ``beat`` is the next live
record with its own data, ``meta_t`` and index, and that no beat of a job is
offered after the job's abort has ended. It also asserts that no ID is
written while it is outstanding, that ``free.tag_valid`` pulses once per
burst 2 cycles after its last beat, that ``abort.fence`` is high exactly
while the ring holds a slot of its job slot, the drain report, the beat
events, the ID errors and the faults. A record counts as live when it has no
error beat, its job was not under abort when it passed the head, and no abort
of its job slot began after it was written. The checker is bound in the top
level, where the reduced-build tests ``stray_ids``, ``random_s1``,
``random_stall_s10``, ``decerr_reuse``, ``repeat_faults``,
``abort_outstanding``, ``held_ar_abort`` and ``reset_storm`` pass with it.
The full build has not been run with it. The unit test's file list does not
name it at present, so ``make unit-return_buf`` runs without it. Built with
the checker added, the unit test passed its full run and 60 further seeds.

``hgm_gather_issue_chk`` asserts that every AR follows its table write, that
the split matches the reserved beats and bursts, that no range starting in
the row's second page crosses 4 KB, and the handshake rules.

SymbiYosys proofs (``make formal``) check the return buffer at 2 queues, 8
slots and 4 IDs through the same checker. The harness plays the issuer with
its free-ID pool, the arbiter, a memory that answers armed IDs in any order
with any response, the consumer, and aborts and queue resets that end only
once the return buffer reports drained. Each proof is a bounded model check
from reset, so it shows that no property fails within its depth.

.. list-table::
   :header-rows: 1
   :widths: 20 50 12 18

   * - Proof
     - Property
     - Depth
     - Result
   * - ``slots``
     - No slot is lost or passed twice, and a slot passes only once filled
     - 14
     - Pass, 204 s
   * - ``records``
     - No live record is dropped, no stale or aborted record is released,
       and the fence
     - 13
     - Pass, 195 s
   * - ``records_long``
     - The same at 4 slots, 2 IDs and one-beat bursts, without reset
     - 18
     - Pass, 313 s
   * - ``id_reuse``
     - No ID returns to the pool while a beat of its burst can still land
     - 18
     - Pass, 68 s
   * - ``id_free``
     - Every ID returns to the pool exactly once per burst
     - 18
     - Pass, 79 s
   * - ``unknown_id``
     - Beat events, ID errors and faults, with any R ID and ``m_gather_rlast``
     - 14
     - Pass, 60 s
   * - ``progress``
     - A slot passes within 12 cycles and a released beat leaves within 6
       while the consumer and the memory keep to their gaps
     - 14
     - Pass, 81 s
   * - ``drain``
     - ``abort.drained`` stays low while a dead ID or a released beat of an
       aborted job waits
     - 10
     - Pass, 104 s
   * - ``cover``
     - Full ring and pool, slot and ID reuse, a stray beat on a freed ID, a
       fault, and a job slot aborted twice while the records of its first
       abort wait in the ring, which then pass the head with no abort held
     - 20
     - All 13 reached, 71 s

A copy of the checker that ignores aborts begun after a record was written
fails ``records`` at cycle 11, so that proof reaches records dropped by
their generation. The depths keep every proof well inside the 600 s limit.
No property is proved for unbounded time, because k-induction would need
invariants on the buffer's own registers. The progress bounds are only
checked within the depth, and a run of 14 cycles cannot show a wait much
longer than 12.
