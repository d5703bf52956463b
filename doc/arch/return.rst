Gather issuer
~~~~~~~~~~~~~

``hgm_gather_issue`` turns each grant into one to four AXI4 INCR bursts on the
gather port and writes one burst-table entry per burst into the return buffer.
It keeps the window base, row stride, dimension, table format, mode and output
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
first range, so the beat and burst counts always match the slots and tags the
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

The last stage sends one burst per cycle. In that cycle it drives ``burst``
with tag ``grant.tag + i``, slot ``grant.slot`` plus the beats of the earlier
bursts, the beat count, the first and last burst flags and the request's
``meta_t``. The same cycle loads the AR into a two-entry skid buffer, so the
AR handshake is at least one cycle after the table write.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Signal
     - Value
   * - ``m_gather_arid``
     - Burst tag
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

Abort
^^^^^

The issuer never drops a granted request. A counter per queue and job slot
counts grants from the grant handshake to the AR handshake of their last
burst, or to the empty handshake. ``abort.drained[DRAIN_GATHER][q]`` is high
when every aborted job of queue ``q`` has a count of zero.

Return buffer
~~~~~~~~~~~~~

``hgm_return_buf`` holds ``RB_SLOTS`` beats of 64 bytes in a data RAM behind
``hgm_ram_1r1w``. Slots and tags are two rings that the arbiter allocates in
grant order and the return buffer frees in ring order. The head slot always
belongs to the burst of the head tag, so release needs no slot-to-tag table.

.. list-table::
   :header-rows: 1
   :widths: 28 22 50

   * - State
     - Size
     - Use
   * - Data RAM
     - ``RB_SLOTS`` x 512
     - Beat data, written on landing and read on release
   * - Metadata RAM
     - ``NUM_TAGS`` x ``meta_t``
     - Written with the burst entry, read on release
   * - Row RAM
     - ``NUM_TAGS`` x 32
     - Row of each burst, read when an error beat lands
   * - Tag table (flops)
     - per tag
     - Live, dead and sent flags, first-burst flag, slot base, beat count,
       received count, queue and job slot
   * - Slot flags (flops)
     - per slot
     - Filled and error
   * - Job counters
     - per queue and job slot
     - Beats not yet landed, and beats between release and the ``beat``
       handshake

Landing
^^^^^^^

``m_gather_rready`` is high whenever ``rst_n`` is high. An R beat is
registered, and in the next cycle it lands at ``slot + received`` of its tag,
sets the slot's filled flag (and its error flag for SLVERR or DECERR) and
increments the received count. ``free.beat_valid`` and ``status.beat_event``
follow with the queue one cycle later, for every landed beat including dead
and error beats. ``m_gather_rlast`` is not used, because the received count
already marks the last beat.

The return buffer also watches the AR handshake of the gather port
(``m_gather_arvalid``, ``m_gather_arready`` and ``m_gather_arid``). Each tag
has a sent flag, which is cleared by the burst-table write and set by the AR
handshake of the tag. A beat is dropped and pulses ``status.gather_id_error``
when any of these holds in the cycle it arrives:

- its ID is not below ``NUM_TAGS``,
- its tag is not live, which includes a tag written in that same cycle,
- the AR of its tag has not been accepted in an earlier cycle,
- its burst has already received all its beats.

Only a slave that breaks AXI can send the third kind, for example a beat on a
tag whose AR still waits for ``m_gather_arready``. Such a beat leaves every
count, flag and slot of the buffer unchanged.

An error beat that is not dead raises ``FAULT_GATHER_SLVERR`` or
``FAULT_GATHER_DECERR`` on ``FSRC_RETURN`` two cycles after it arrives, with
the row from the row RAM and ``nnz`` 0. The fault is raised on landing rather
than at release so that the abort does not wait for the ring head.

Release
^^^^^^^

Release decides one slot per cycle at the head. The head slot goes when it is
filled and it is either dropped or the output path has room. It is dropped
when it holds an error beat, when its tag is dead or when its job is under
abort in that same cycle. A released beat reads the data RAM and the metadata
RAM and enters a three-entry output FIFO one cycle later with its
``beat_info_t``. A beat is released only while the FIFO occupancy plus the beat
in the read stage is below three, which keeps full rate while ``beat.ready``
stays high. The index in ``beat_info_t`` counts the slots passed since the first
beat of the request's first burst, so it is the beat's position in the
request. ``err`` is always 0 in a released beat.

The cycle after a slot passes the head, ``free.slot_valid`` pulses with its
queue, and ``free.tag_valid`` pulses as well when it was the burst's last slot.
The metadata read for that beat has then already been made, so the arbiter can
hand the tag out again at once.

Abort and drain
^^^^^^^^^^^^^^^

Every cycle, each live tag (written and not yet freed) whose job is under
abort, or whose queue has ``abort.flush`` set, is marked dead. A tag written
while its job's abort is held is marked dead at the write. Dead beats land
normally and are dropped at the head. The dead flag stays with the tag until
it is freed, so beats that land after the abort has been released are still
dropped, and a resumed queue's new tags are never affected.

``abort.drained[DRAIN_RETURN][q]`` is high when, for every aborted job of queue
``q``, no beat is still to land and no released beat is waiting between the
read stage and the ``beat`` handshake. Up to four beats of a job that were
released before its abort began can therefore still be offered on ``beat``
while the abort is held. They are never offered after the abort ends, and the
consumer must keep ``beat.ready`` independent of the abort.

Timing
^^^^^^

``syn/unit_timing.sh hgm_gather_issue rtl/ret.f`` and
``syn/unit_timing.sh hgm_return_buf rtl/ret.f`` synthesize each full-size unit
and time it at the slow corner before placement, with 30% of the period as
input and output delay on every port.

.. list-table::
   :header-rows: 1
   :widths: 22 18 18 42

   * - Unit
     - Cells
     - Worst slack
     - Worst path
   * - ``hgm_gather_issue``
     - 37,255
     - +758.1 ps
     - ``abort.flush`` to ``abort.drained``
   * - ``hgm_return_buf``
     - 74,508
     - +544.9 ps
     - Head slot to the read address of the data RAM

The return buffer's figure includes 35 register files of 128 x 64. Each tag
keeps the slot its next beat lands in, so the landing slot is a read of that
table with no adder behind it. When the slot was summed from the burst's base
and the beats received, the full-size run of ``make synth`` failed by 71.5 ps
on that path. Each bit of the landing slot still drives the write address of
the 32 data RAM macros and the slot flag decoder, and the largest net of the
unit has a fanout of 2,242. Before the timing script resizes the drivers of
such nets the unit has +310.5 ps, where the run before the output FIFO became
an ``hgm_fifo`` failed by 499.9 ps, and the layout must buffer them. In the
full-size run with the per-tag slot, the unit has -421.0 ps before resizing and
+548.8 ps after. The return buffer has not been laid out.

The gather issuer's worst register-to-register path, from the stage 1
registers to a partial product of the address, has +837.6 ps.

Protocol models
~~~~~~~~~~~~~~~

Two Murphi models in ``dv/murphi`` were checked with Rumur before the RTL was
written. ``make model`` runs both and fails on any error.

The message model (``gather_protocol.m``) has the arbiter rings, an in-order
issuer with burst-table writes and AR handshakes, a memory that returns beats
of any ID in any order (in order within an ID, each beat OKAY or error), the
return buffer as specified, and a fault manager with fault
abort, resume and queue reset. One grant may still be made for a queue after
its abort has begun, and the arbiter may instead drop it. Ghost variables
record which slot each tag owns and which items belong to an aborted job. A
message that the receiving state does not expect is an error: an R beat for
an ID with no outstanding beat, a beat landing in a filled or foreign slot, a
table write to a live tag, an AR for an outstanding ID, or a drain reported
while an aborted burst is outstanding. The model also checks that no beat of
an aborted job is released, that the head slot holds the next beat of the head
tag, that the two rings agree, and that from every state the rings can empty.

The pipeline model (``release_pipeline.m``) steps the design one clock at a
time with the registers as built: the R input register, the tag table with
received counts and dead flags, the slot flags and data, the head pointers,
the RAM read stage, the three-entry output FIFO and the drain counters. Each
cycle chooses a burst-table write, an AR, an R beat, ``beat.ready`` and an
abort change. The free pulses reach the arbiter from the read stage. It checks
slot ownership, that each released beat is the one of its slot's tag and
position, FIFO overflow, that no table write meets an in-flight metadata read
of the same tag, the drain report, and that the ring can always empty.

.. list-table::
   :header-rows: 1
   :widths: 22 38 20 20

   * - Model
     - Size
     - States
     - Result
   * - ``gather_protocol``
     - 2 queues, 2 tags, 4 slots, bursts of 1 or 2 beats
     - 502,528
     - No error
   * - ``gather_protocol``
     - 2 queues, 3 tags, 4 slots, bursts of 1 or 2 beats (run by hand)
     - 8,611,776
     - No error
   * - ``release_pipeline``
     - 2 queues, 2 tags, 4 slots, bursts of 1 or 2 beats
     - 684,223
     - No error

The three-tag message model takes about three minutes on eight threads, so
``make model`` runs the two-tag size. The three-tag pipeline model was stopped
after 15 minutes and more than 6 million states without an error. Both models
leave out requests of more than one burst (so the index counter is only
covered by the unit test), RAM contents other than the beat identity, and the
meaning of the metadata. The pipeline model aborts only queue 0 and lets the
abort end in the same cycle as a table write of that queue, which the issuer
would not allow.

Findings
^^^^^^^^

Each trace below became a directed case in ``dv/unit/return_buf``.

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

The checkers ``hgm_return_buf_chk`` and ``hgm_gather_issue_chk`` are bound in
both tests. They assert that every slot is filled once and consumed once in
ring order, that no tag is rewritten before its last beat is released, that
dead beats and beats of jobs under abort never enter the output path, that
every AR follows its table write, that the split matches the reserved beats
and bursts, that no range starting in the row's second page crosses 4 KB,
that the output FIFO indices stay below its depth, and the handshake rules.

SymbiYosys proofs (``make formal``) check the return buffer at 8 slots, 4 tags
and 2 queues by k-induction, without a depth bound. They show that every
reserved slot is filled exactly once with the beat of its tag and position,
that release follows ring order and frees each slot and tag exactly once, that
an R with an ID that has no outstanding beat never lands, and that the head
moves within 6 cycles while the consumer and the memory stay within stated
limits. A cover run reaches a full ring, a tag reuse and both waiting bounds, so
the constraints are not vacuous. The proofs do not check beat data, metadata,
faults or the drained report. The unknown-ID proof includes an R that arrives
in the same cycle as the burst table write for its tag, and an R on a tag
whose AR has not been accepted. The AR of each burst is a free input, issued
in tag order at least one cycle after the table write.
