Register block
~~~~~~~~~~~~~~

``hgm_regs`` is the AXI4-Lite slave. It holds every software-visible register
of the map in ``sw/hgm_regs.h`` in flops and drives them to the units on
``hgm_cfg_if``. It reads ring indices, busy and quiesced flags, fault records
and events from ``hgm_status_if``, and queue states from ``hgm_abort_if``.

Transfers
^^^^^^^^^

The write channels each have a one-entry holding register, so AW and W can
arrive in either order or together. Once both are held and no B response is
pending, the register is written and B is raised at the next edge. A read
address is held for one cycle while the map is decoded, and R is raised at the
next edge. While a B response waits for ``bready``, the holding registers can
take the next write, which is performed once that response is taken. At most
two writes are then unanswered, and writes take effect and are answered in
the order they arrive. One read is in progress at a time. Both ``ready``
outputs are gated by ``rst_n``, so nothing is accepted in reset and an access
offered in the first cycle after reset is taken at once.

.. list-table:: Response timing
   :header-rows: 1
   :widths: 50 50

   * - Event at clock edge n
     - Response
   * - Last of the AW and W handshakes
     - Register written and ``bvalid`` high at edge n + 1
   * - AR handshake
     - ``rdata`` and ``rvalid`` at edge n + 1
   * - ``INT_STATUS`` bit set with its enable
     - ``irq`` high at edge n + 1

The read data mux first selects each queue's register at the common offset,
then the queue. Both steps work on the registered address, so the mux has a
full cycle.

Write rules
^^^^^^^^^^^

Byte strobes are applied per byte. A field of one bit, or one narrow field
in byte 0 (``ENABLE``, ``RING_SIZE``, ``WEIGHT``, ``QUANTUM``, W1C and W1S
bits), is written only when ``wstrb[0]`` is set. Low address bits that the
interface defines as zero (ring base 5:0, completion base 3:0, window base
and stride 1:0) are held at zero. A ``WEIGHT`` or ``QUANTUM`` of 0 is stored
as 1, so no register setting leaves a queue without credit. The checker
asserts that neither field ever holds 0.

An RW* write (ring, completion ring and windows) is taken only when the queue
has ``ENABLE`` clear, its state is DISABLED and ``status.busy`` is low. Note
that this is one condition stricter than the interface, which does not name
``ENABLE``. The extra term only matters in the cycle between setting ``ENABLE``
and the fault manager moving the queue to ACTIVE.

A doorbell write is checked against the head of the same cycle. The new tail
is taken when ``(tail - head) mod 2^16`` is at most ``2^ring_log``. Otherwise
the tail is kept and ``INT_STATUS.DOORBELL`` is set. A queue reset write clears
``ENABLE`` and the tail at once and pulses ``cfg.queue_reset``. From the cycle
after that write until the state leaves RESETTING, the queue counts as
resetting, because the fault manager can stay in ABORTING for many cycles
while it offers a fault record. ``ENABLE`` and doorbell writes in that time
are ignored, so a doorbell written during the drain is lost without setting
``INT_STATUS.DOORBELL``, and ``ENABLE`` reads 0 when the reset ends. The tail
is cleared again when the state leaves RESETTING. ``RESUME`` pulses ``cfg.resume`` for one cycle.

``INT_STATUS`` causes are set by ``status.complete_event``,
``status.fault_event``, a doorbell refused by the ring check, and the state
leaving RESETTING.
A cause set in the cycle of its own W1C stays set. ``ERR_STATUS`` follows the
same rule for ``gather_id_error`` and ``mem_id_error``. The three counters are
32 bits, wrap and are cleared only by ``rst_n``.

A queue reads as idle (``Q_STATE.IDLE``, and the queue's share of
``STATUS.IDLE``) when ``status.busy`` is low and its state is not ABORTING.
``STATUS.QUIESCED`` is ``status.quiesced`` with ``QUIESCE`` set and no queue
in ABORTING. The fetch registers its flag, so the flag trails a clear of
``QUIESCE`` by a cycle, and the ``QUIESCE`` term hides that cycle. The state
term is needed because the drain release frees the faulting job's slot
before its fault record is written, and the interface counts that slot until
the record.

Fetch view
^^^^^^^^^^

The descriptor fetch sees ``ENABLE`` and the tail of every queue on
``cfg.enable`` and ``cfg.tail``. It needs the other settings of only one queue
at a time, so it looks them up instead of taking every queue's rings and
windows in parallel, which would give it about 2,700 more ports in the reduced
build. For each lookup the fetch drives a select from a register. The
register block answers every lookup at the next edge from a register, with
the setting as it stood in the cycle of the select, so neither side has a
path from an input to an output.

.. list-table::
   :header-rows: 1
   :widths: 16 34 50

   * - Lookup
     - Select
     - Answer
   * - Ring
     - ``ring_queue``
     - Ring base bits 63:6 and ``RING_SIZE``
   * - Format
     - ``format_queue``, ``format_window``
     - ``dim``, ``fmt`` and ``valid`` of the window
   * - Caps
     - ``cap_queue``
     - ``CAP_BEATS``, ``CAP_SLOTS``, ``CAP_ACC`` and ``CAP_CHUNKS``
   * - Dispatch
     - ``dispatch_queue``, ``dispatch_window``
     - The whole window (``dispatch_setting``)

``cfg.qcfg`` still carries the configuration of every queue to the other
units. The table windows reach no other unit, because only the fetch reads
them and it looks them up.

Timing
^^^^^^

``syn/unit_timing.sh hgm_regs rtl/front.f`` synthesizes the full-size register
block (111,166 cells) and times it at the slow corner before placement, with
the unit port budgets of the layout constraints (an input arrives 625 ps after
the clock and an output must be ready 625 ps after it). Every output comes from
a register or a short select of registers, and no path runs from an input to
an output. The worst path runs from a queue's tail register to ``cfg.tail``
with +490.1 ps of slack, and no path from ``rst_n`` fails. The lookups end at
their answer registers: a 64-to-1 window select and three 16-to-1 queue
selects.

Descriptor fetch
~~~~~~~~~~~~~~~~

``hgm_desc_fetch`` walks each queue's ring with its own fetch index, reads
64-byte descriptors on the descriptor client of the memory port, checks them
and broadcasts each job on ``hgm_job_if``. A queue holds at most two jobs, one
per job slot. A slot is taken when the descriptor read is started and is held
by the job until its record is done.

Fetch pipeline
^^^^^^^^^^^^^^

A queue is eligible when it is ACTIVE, enabled, not under abort or flush,
``CTRL.QUIESCE`` is clear, fetch differs from tail and one of its slots is
free. Eligibility is registered and masked again with the current state, so
a queue stopped in the last cycle is never picked. A round-robin pick then
reserves a slot, a landing entry and the fetch index, which advances by one.
The slot is the lowest free one whose fence (below) is low, or the lowest free
one when every free slot is fenced.
The picked queue selects the ring lookup of the register block (see `Fetch
view`_), which answers a cycle later. In that cycle the prep stage takes the
ring base and masks the index with the ring size, and the cycle after forms
``ring_base + (fetch mod 2^ring_log) * 64`` into the AR register. The read is
presented from the fourth clock edge after the pick. A new pick can start in
the cycle the previous one moves to the prep stage, so the fetch still issues
one descriptor read every two cycles.

There are four landing entries. The ARID tag is the entry number. Reads return
in any order and their beats may interleave, so each entry counts its own
beats. An entry becomes ready once both beats have landed. A descriptor starts
its checks only after the older descriptor of the same queue has started, so
jobs of one queue are dispatched in descriptor order. It also waits while its
slot is fenced.

Checks
^^^^^^

The checks run in ``hgm_desc_check``, a nine-stage pipeline that never
stalls. The descriptor stays in its landing entry in ``hgm_desc_fetch`` and
every stage reads the fields it needs from there, so the pipeline carries only
the entry number and the results so far. A read error is merged in by
``hgm_desc_fetch`` at the last stage. The output range end is formed from
four 16x16 partial products and 32-bit adds, with one add per stage.

The settings of the descriptor's queue come from three lookups, each selected
by one stage and answered in the next. The queue and window index are
carried down the stages in registers of their own, and each select is taken
straight from them. Stage 1 looks up the window format
(``dim``, ``fmt`` and ``valid``), stage 4 the caps, which stage 5 compares, and
stage 6 the whole window, which is sent with the job. The caps that decide
``DESC_CAP`` are therefore those in force while the descriptor is in stage 4.
Windows cannot change while the queue holds a slot, so both window lookups see
the same window.

.. list-table::
   :header-rows: 1
   :widths: 14 20 66

   * - Priority
     - Code
     - Condition
   * - 1
     - ``DESC_READ``
     - Either beat answered SLVERR or DECERR, or ``rlast`` on the wrong beat
   * - 2
     - ``DESC_MODE``
     - Mode 3, a reserved control bit set, or a reserved word not zero
   * - 3
     - ``DESC_WINDOW``
     - Window not valid, or ``dim`` outside 4 to 1,024
   * - 4
     - ``DESC_ALIGN``
     - An array address or ``out_stride`` not a multiple of 4
   * - 5
     - ``DESC_RANGE``
     - ``out_stride < dim * osize`` with ``rows > 1``,
       ``rowptr_addr + (rows + 1) * 4`` above 2^64, or, with ``rows > 0``,
       ``out_addr + (rows - 1) * out_stride + dim * osize`` above 2^64
   * - 6
     - ``DESC_CAP``
     - ``max_beats`` above ``CAP_BEATS`` or ``CAP_SLOTS``,
       ``2^max_acc_class`` above ``CAP_ACC``, or ``CAP_CHUNKS`` below 2

When several conditions hold, the one with the lowest priority number is
reported. The column and value arrays are not range checked here because
their lengths are not known until the row pointers are read.

The sizes sent with the job are computed in the same pipeline.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Value, with ``e = min(dim, 256)``
   * - ``last_slice``
     - ``(dim - 1) >> 8``
   * - ``max_beats``
     - ``ceil((60 + e * esize) / 64)`` for FP32, BF16 and FP16.
       ``ceil((68 + e) / 64)`` for INT8 up to ``dim`` 256, and 7 above
   * - ``max_acc_class``
     - Smallest c with ``32 * 2^c >= e``

Outcome
^^^^^^^

At the last stage a descriptor has one of three outcomes. The outcome is
decided there and registered, and it leaves on the ports in the next cycle.
A good descriptor is dispatched with ``job.valid``. A bad one asserts ``job.bad_valid`` and
``fault.valid[FSRC_DESC]`` with its code and zero row and nonzero index, and
its slot stays held until the fault manager releases it. A descriptor whose
queue is ABORTING, FAULTED or RESETTING, is under abort or flush, or has a
fault or drop outstanding is dropped. A queue paused by ``ENABLE`` or
``QUIESCE`` runs every descriptor that fetch has counted, and a descriptor
fault of a DISABLED queue is held until the fault manager takes it. The drop frees its slot and moves fetch back
by one. Once a queue drops a descriptor it drops every later one still in
flight and starts no read until none is left, so after the drops fetch points
at the oldest dropped descriptor.

Because the outcome is registered, a job or a bad descriptor decided in the
cycle before an abort or a flush of its queue leaves in the first cycle of
the abort. The fault manager aborts it as well, as it does any job
dispatched during an abort, and its slot is freed by the release.

.. list-table:: Ring indices and job slots
   :header-rows: 1
   :widths: 35 65

   * - Event
     - Effect
   * - ``record.done_valid`` of the queue
     - Head advances by one and slot ``done_job`` is freed
   * - ``abort.release_q``
     - The slots in ``abort.jobs`` are freed
   * - ``abort.release_q`` with ``abort.flush``
     - Head, fetch and every slot of the queue are cleared
   * - State changes from FAULTED to ACTIVE
     - Fetch is set to head

Job-slot fence
^^^^^^^^^^^^^^

The return buffer raises ``abort.fence[q][j]`` while its ring holds any slot
of job slot ``j`` of queue ``q``. No job is dispatched into a fenced slot,
because the one-bit generation that marks the records of an aborted job cannot
also tell them apart from those of a new job in the same slot. A bad
descriptor bound for a fenced slot waits as well, since its fault aborts that
slot. A job that completed normally has no slots left in the ring, so only a
slot freed by an abort can be fenced while it is free, and its fence falls
once the ring head has passed the aborted job's records. A fence left by an
aborted job still holds dispatch after a resume or a queue reset.

The wait is placed before the checks. Each landing entry keeps a registered
copy of its slot's fence, and an entry whose copy is high does not start its
checks. The descriptor stays in its entry and keeps its slot, the next
descriptor of the same queue waits behind it, and other queues go on. The copy
adds one cycle between the fence falling and the checks starting, and it keeps
the 32-to-1 fence select off the start logic.

The last stage reads the fence again. A descriptor whose slot became fenced
after its checks started is dropped, like one whose queue stopped, and is
fetched again later. The return buffer never raises the fence of a free slot,
so you will see this only when a testbench drives the fence.

Status
^^^^^^

``status.busy`` of a queue is high while any of its slots is held, which
covers descriptor reads in flight and dispatched jobs. ``status.quiesced`` is
a register. It rises one cycle after ``CTRL.QUIESCE`` is set and no queue
holds a slot, and falls one cycle after ``CTRL.QUIESCE`` is cleared.

``abort.drained[DRAIN_DESC]`` of a queue is a register that is set when, in
the cycle before, no descriptor of the queue was between its pick and the
output register. After reset it reads 1. Like every unit's report it lags by
one cycle, which the fault manager's hold after each change of ``abort.jobs``
or ``abort.flush`` covers. Because a descriptor in flight is dropped under any
abort of its queue, the fault manager cannot finish an abort while one of them
is outstanding.

Timing
^^^^^^

``syn/unit_timing.sh hgm_desc_fetch rtl/front.f`` synthesizes the full-size
fetch (25,544 cells, 18,794 of them in ``hgm_desc_check``) and times it at the
slow corner before placement, with the same unit port budgets as the register
block. No path runs from an input to an output. The outcome, the drain report,
``status.quiesced`` and every lookup select come from registers. The worst
path runs from the output register's entry number through the 4-to-1 field
select to ``job.fields`` with +204.4 ps of slack, and the worst path inside
``hgm_desc_check`` has +646.8 ps. No path from ``rst_n`` fails.

Ports
^^^^^

The layout takes the fetch from the reduced top netlist, where it has 1,895
ports and 20,274 cells (9,978 of them in ``hgm_desc_check``).

.. list-table:: Ports in the reduced build
   :header-rows: 1
   :widths: 30 15 55

   * - Interface
     - Ports
     - Largest signals
   * - ``hgm_job_if``
     - 508
     - ``job.fields`` (501)
   * - ``hgm_fault_if``
     - 390
     - ``fault.info`` of all five sources (385), of which the fetch drives one
   * - ``hgm_cfg_if``
     - 355
     - ``dispatch_setting`` (134), ``tail`` (64), ``ring_base`` (58), caps (64)
   * - ``hgm_mem_rd_if``
     - 353
     - ``r_data`` (256), ``ar_addr`` (64)
   * - ``hgm_status_if``
     - 133
     - ``head`` and ``fetch`` (64 each)
   * - ``hgm_record_if``
     - 86
     - ``fault_record`` (77), which the fetch does not read
   * - ``hgm_abort_if``
     - 68
     - ``drained`` of all eight units (32), of which the fetch drives one
   * - Clock and reset
     - 2
     - ``clk``, ``rst_n``

``hgm_desc_check`` alone has 1,801 ports, 1,420 of them the fields of the four
landing entries that its stages select from. Laid out as a part of its own, it
would carry those fields as ports on both sides of the cut.

Memory port
~~~~~~~~~~~

``hgm_mem_port`` shares the 256-bit ``m_mem`` port between the descriptor
fetch and the CSR streamer, which only read, and the output writer, which only
writes.

.. list-table::
   :header-rows: 1
   :widths: 25 25 50

   * - Client
     - ID
     - Responses
   * - Descriptor fetch
     - ``{0, tag}`` on AR
     - R with ID bit 7 clear
   * - CSR streamer
     - ``{1, tag}`` on AR
     - R with ID bit 7 set
   * - Output writer
     - ``{0, tag}`` on AW
     - Every B

Each client's AR or AW request first enters a two-entry skid buffer of its
own, so every client ``ready`` is a flop and no path runs from a client input
to a client output. The two read clients' buffer heads share AR in round
robin. After a grant the other client has priority, so a client that waits
through one grant wins the next. AR, AW and W each leave through a two-entry
skid buffer, so every ``m_mem`` output is a flop. A flag that rises at the
first edge after ``rst_n`` rises gates every client ``ready`` and the inputs
of the client buffers, so a client and the port always agree on a handshake.
The burst attributes are fixed (``ARSIZE`` and ``AWSIZE`` 5, INCR, cache
``4'b0010``, protection 0, no lock).

R and B pass two register stages. A response handshaken at edge n is
presented to its client from edge n + 2. ``rready`` and ``bready`` are the
same flag, so they rise at the first edge that sees ``rst_n`` high and then
stay high.

The port keeps a three-bit count of outstanding bursts per read ID and per
write tag, raised at the AR or AW handshake on ``m_mem`` and lowered by the
last R beat or the B. AXI returns the responses of one ID in order, so up to
seven bursts can be outstanding on one ID. A request leaves its client's
buffer only while its ID has fewer than seven bursts, counting the one that
may wait in the AR or AW skid buffer. An eighth request waits at the head of
its client's buffer until a burst of that ID ends. A held read client does not
block the other one, which then wins the arbitration. The count of an ID is lowered one cycle before its
client sees the last response, so a client that counts its own bursts and
stays within seven is never held. A response whose ID has a zero count is
dropped and pulses ``status.mem_id_error`` once for the cycle, even when an R
and a B are both stray.

The checker keeps its own count per ID from the pick to the last response the
client receives. It asserts that no eighth burst is picked on an ID and that a
request with room waits only for the skid buffer or the other read client.

Timing
^^^^^^

``syn/unit_timing.sh hgm_mem_port rtl/front.f`` synthesizes the full-size port
(19,984 cells, 2,755.2 um2) and times it at the slow corner before placement,
with the unit port budgets of Layout and ``rst_n`` timed after buffering. The
worst paths end at the four client readies, with +332.7 ps of slack. The worst
register-to-register path has +1,280.4 ps and the worst path from ``rst_n``
+1,212.1 ps.

Verification
~~~~~~~~~~~~

Each unit has a bound checker and a unit testbench. The testbenches take their
register offsets, field positions and descriptor layout from
``sw/hgm_regs.h`` through DPI-C, so the header and the RTL decode are checked
against each other. You run them with ``make unit-regs``,
``make unit-desc_fetch`` and ``make unit-mem_port``.

.. list-table::
   :header-rows: 1
   :widths: 18 62 20

   * - Test
     - Contents
     - Result
   * - ``regs``
     - Reset value and access type of every register of all 16 queues, the
       unmapped pages and ``BUILD`` of the reduced build, byte
       strobes, RW* refusal while enabled, not DISABLED or busy, doorbell
       limit with head wrap and the largest ring, W1C and W1S, set against
       clear in one cycle, ``irq``, reset during a transfer and an access in
       the first cycle after reset, ``IDLE`` and ``QUIESCED`` in every queue
       state, every fetch lookup of every queue and window, ``WEIGHT`` and
       ``QUANTUM`` written 0 and other values in every queue and in the
       reduced build, 6,000 random accesses with backpressure against a
       reference model
     - Passes, 15,130 checks
   * - ``desc_fetch``
     - Ring wrap, every fault code and the valid limits, each cap, two jobs
       per queue, fault of the younger job, abort of two dispatched jobs,
       abort and disable with a read in flight, queue reset, quiesce, round
       robin, random traffic on four queues with their own caps,
       out-of-order interleaved reads, faults, resumes and resets, reset in
       mid-traffic
     - Passes, 2,165 checks
   * - ``mem_port``
     - Routing of interleaved out-of-order R and B, round robin, stray R and
       B IDs, backpressure on every channel, reset in mid-traffic with
       requests in the first cycle after it, up to three bursts on one ID,
       an eighth read and write held on a full ID while the other read client
       is taken every cycle, random traffic up to ten bursts deep per ID
     - Passes, 85,689 checks

No formal proof covers these units. The top-level tests run them with the rest
of the block.
