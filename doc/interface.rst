Hingham-SpMM Interface
======================

Hingham-SpMM is a sparse-times-dense gather and reduction engine with sixteen
job queues. For every CSR row of a job it gathers the table rows named by the
row's column indices, weights them by the row's values and reduces them into one
output row. Every output element is a chain of binary32 operations in CSR order,
so its bits depend only on the inputs and never on memory return order, on the
traffic of other queues or on stalls.

This document describes what you see at the ports and registers of ``hgm_top``.
It is complete enough to write a testbench and a reference model from it.

Clock, reset and parameters
---------------------------

The block has one clock domain. ``clk`` runs the engine, the register port and
both AXI master ports at 480 MHz. Clock conversion to the network on chip is
done outside the block.

``rst_n`` is a synchronous, active-low reset for the whole block. It must be
held low for at least one rising edge of ``clk``. Reset returns every register
to its reset value, puts every queue in DISABLED with its doorbell, head and
fetch indices at 0, clears every interrupt cause, counter, fault register and
error flag, and frees every internal resource. RAM contents are not cleared,
and no RAM word is used before it is written.

While ``rst_n`` is low, the block accepts and starts no transfer. From the
first rising edge of ``clk`` with ``rst_n`` low, every ``valid`` and ``ready``
output of the three ports and ``irq`` are held low.
An access presented in the first cycle after ``rst_n`` rises is accepted and
completed normally, although the block may hold its ready signals low for some
cycles first.

Reset forgets every outstanding AXI transaction, so the memory system behind
``m_gather`` and ``m_mem`` and the register master must be reset together with
the block. A response to a transaction issued before reset would arrive with an
ID that is not outstanding (see `Unexpected responses`_).

The block is parameterized at elaboration. The full build is taped out. The
reduced build runs the layout flow from the same sources and constraints.

.. list-table::
   :header-rows: 1
   :widths: 18 10 10 62

   * - Parameter
     - Full
     - Reduced
     - Meaning
   * - ``NUM_QUEUES``
     - 16
     - 4
     - Job queues, each with its own register page
   * - ``RB_SLOTS``
     - 512
     - 64
     - Return buffer slots of one 64-byte gather beat. This is the most gather
       beats that can be outstanding
   * - ``NUM_TAGS``
     - 128
     - 16
     - Gather burst IDs. This is the most gather bursts that can be outstanding
   * - ``ACC_VECTORS``
     - 256
     - 64
     - Accumulator vectors of 32 binary32 elements (32 KB and 8 KB)
   * - ``CSR_CHUNKS``
     - 64
     - 16
     - CSR staging chunks of 8 nonzeros

The following figures are fixed in both builds: 32 FMA lanes, four table
windows per queue, two dispatched jobs per queue, four row streams per queue and
8 accumulator vectors reserved per queue.

Ports
-----

.. list-table:: Clock, reset and strap
   :header-rows: 1
   :widths: 20 10 8 62

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - 480 MHz clock for the whole block
   * - ``rst_n``
     - in
     - 1
     - Synchronous active-low reset
   * - ``instance_id``
     - in
     - 3
     - Static strap. It must not change while ``rst_n`` is high. It is read in
       the ID register and written in every completion record
   * - ``irq``
     - out
     - 1
     - Level interrupt, registered (see `Interrupts`_)

Register port
~~~~~~~~~~~~~

``s_axil_*`` is an AXI4-Lite slave with a 16-bit address and 32-bit data.

.. list-table::
   :header-rows: 1
   :widths: 18 8 8 66

   * - Signal
     - Dir
     - Width
     - Description
   * - ``s_axil_awvalid``
     - in
     - 1
     - Write address valid
   * - ``s_axil_awready``
     - out
     - 1
     - Write address ready
   * - ``s_axil_awaddr``
     - in
     - 16
     - Byte address. Bits 1:0 are ignored
   * - ``s_axil_awprot``
     - in
     - 3
     - Ignored
   * - ``s_axil_wvalid``
     - in
     - 1
     - Write data valid
   * - ``s_axil_wready``
     - out
     - 1
     - Write data ready
   * - ``s_axil_wdata``
     - in
     - 32
     - Write data
   * - ``s_axil_wstrb``
     - in
     - 4
     - Byte strobes
   * - ``s_axil_bvalid``
     - out
     - 1
     - Write response valid
   * - ``s_axil_bready``
     - in
     - 1
     - Write response ready
   * - ``s_axil_bresp``
     - out
     - 2
     - OKAY, or SLVERR for a refused RW* write
   * - ``s_axil_arvalid``
     - in
     - 1
     - Read address valid
   * - ``s_axil_arready``
     - out
     - 1
     - Read address ready
   * - ``s_axil_araddr``
     - in
     - 16
     - Byte address. Bits 1:0 are ignored
   * - ``s_axil_arprot``
     - in
     - 3
     - Ignored
   * - ``s_axil_rvalid``
     - out
     - 1
     - Read data valid
   * - ``s_axil_rready``
     - in
     - 1
     - Read data ready
   * - ``s_axil_rdata``
     - out
     - 32
     - Read data
   * - ``s_axil_rresp``
     - out
     - 2
     - Always OKAY

AW and W are accepted in either order. Every write gets one B response and
every read one R response. A byte lane whose ``wstrb`` bit is low is not
written, and for W1C and W1S fields the bits of that lane have no effect.
Unmapped addresses read 0. Writes to unmapped addresses and to RO registers are
ignored and answered OKAY.

Gather port
~~~~~~~~~~~

``m_gather_*`` is an AXI4 master with read channels only. It carries table row
reads and nothing else.

.. list-table::
   :header-rows: 1
   :widths: 18 8 8 66

   * - Signal
     - Dir
     - Width
     - Description
   * - ``m_gather_arvalid``
     - out
     - 1
     - Read address valid
   * - ``m_gather_arready``
     - in
     - 1
     - Read address ready
   * - ``m_gather_arid``
     - out
     - 7
     - Burst ID, below ``NUM_TAGS``. Every outstanding burst has its own ID.
       An ID can be issued again in any cycle after the last beat of its
       previous burst has been accepted on R
   * - ``m_gather_araddr``
     - out
     - 64
     - Start address of the burst, 4-byte aligned and not necessarily
       64-byte aligned
   * - ``m_gather_arlen``
     - out
     - 8
     - Beats minus one. A burst has 1 to 17 beats
   * - ``m_gather_arsize``
     - out
     - 3
     - 6 (64 bytes)
   * - ``m_gather_arburst``
     - out
     - 2
     - INCR (``2'b01``)
   * - ``m_gather_arlock``
     - out
     - 1
     - 0
   * - ``m_gather_arcache``
     - out
     - 4
     - ``4'b0010``
   * - ``m_gather_arprot``
     - out
     - 3
     - ``3'b000``
   * - ``m_gather_rvalid``
     - in
     - 1
     - Read data valid
   * - ``m_gather_rready``
     - out
     - 1
     - Follows ``rst_n``. The block never stalls the R channel
       because it reserves return buffer space before it issues a burst
   * - ``m_gather_rid``
     - in
     - 7
     - Read ID
   * - ``m_gather_rdata``
     - in
     - 512
     - Read data. Byte lane i carries a byte whose address is i modulo 64
   * - ``m_gather_rresp``
     - in
     - 2
     - OKAY, SLVERR or DECERR
   * - ``m_gather_rlast``
     - in
     - 1
     - Last beat of a burst. It must be correct

The memory may return bursts of different IDs in any order and interleave
their beats. Beats of one ID return in order, as AXI requires. A burst never
crosses a 4 KB boundary. At most ``NUM_TAGS`` bursts and ``RB_SLOTS`` beats are
outstanding. SLVERR and DECERR raise faults (see `Faults`_). EXOKAY must not be
returned because the block never issues exclusive accesses.

A burst is outstanding from its AR handshake until its last beat is accepted.
The block counts the beats of each burst against ``m_gather_arlen`` and frees
the ID with the beat that completes the count, whatever its response. Freed
IDs are issued again in the order in which they were freed, and an ID can
appear on AR again a few cycles after its last beat. The IDs are therefore not
a measure of age, and the memory must not assume that a new burst on an ID
follows the previous one in time by any margin.

Because an ID is held for one memory round trip and a few cycles of issue and
landing, ``NUM_TAGS`` bounds the rate of short rows. At the target memory
(mean round trip 288 cycles) an ID is held about 298 cycles, so rows of one
beat reach about 0.43 beats per cycle and rows of two beats about 0.86. Rows
of three or more beats are bound by the return buffer's slots instead and run
at the full port rate when their rows hold enough nonzeros. Two other limits
apply to rows with few nonzeros:

- A row slice holds its accumulator block from its first request until the
  output writer has taken its last vector, which is at least one memory round
  trip (about 300 cycles at the target memory). In the full build a queue
  alone holds at most 17 slices of 256 elements (its 8 reserved vectors and
  the 128 shared ones, see `Accumulator space`_), and a 16-bit slice of 256
  elements brings 8 beats for each nonzero. A queue of rows wider than 256
  elements with one nonzero each therefore moves at most about
  17 x 8 / 300 = 0.45 beats per cycle, and its rows need about three nonzeros
  on average to reach the full port rate.
- The output writer takes 8 elements of an output row per cycle in either
  format (the 256-bit ``m_mem`` write data for FP32 outputs, its 8
  multipliers for BF16 outputs), while a gather beat brings 32 elements of a
  16-bit row or 16 of an FP32 row. 16-bit rows therefore need four or more
  nonzeros per row on average to run at the full port rate, and FP32 rows
  two or more.

A row that is not 64-byte aligned takes one beat more
than an aligned row of the same size whenever it crosses a 64-byte boundary,
so FP32 rows of dimension 16 and 16-bit rows of dimension 32 take one beat
when aligned and usually two at a 4-byte offset.

Memory port
~~~~~~~~~~~

``m_mem_*`` is a full AXI4 master with 256-bit data and 8-bit IDs. It carries
descriptor reads, CSR array reads, output row writes and completion record
writes.

.. list-table::
   :header-rows: 1
   :widths: 18 8 8 66

   * - Signal
     - Dir
     - Width
     - Description
   * - ``m_mem_awvalid``
     - out
     - 1
     - Write address valid
   * - ``m_mem_awready``
     - in
     - 1
     - Write address ready
   * - ``m_mem_awid``
     - out
     - 8
     - Bit 7 is 0. Bits 6:0 are the output writer's tag. Several bursts of one
       ID may be outstanding, and their B responses must return in issue order
   * - ``m_mem_awaddr``
     - out
     - 64
     - Start address, 4-byte aligned
   * - ``m_mem_awlen``
     - out
     - 8
     - Beats minus one
   * - ``m_mem_awsize``
     - out
     - 3
     - 5 (32 bytes)
   * - ``m_mem_awburst``
     - out
     - 2
     - INCR (``2'b01``)
   * - ``m_mem_awlock``
     - out
     - 1
     - 0
   * - ``m_mem_awcache``
     - out
     - 4
     - ``4'b0010``
   * - ``m_mem_awprot``
     - out
     - 3
     - ``3'b000``
   * - ``m_mem_wvalid``
     - out
     - 1
     - Write data valid
   * - ``m_mem_wready``
     - in
     - 1
     - Write data ready
   * - ``m_mem_wdata``
     - out
     - 256
     - Write data. Byte lane i carries a byte whose address is i modulo 32
   * - ``m_mem_wstrb``
     - out
     - 32
     - High exactly for the bytes of the output row slice or of the 16-byte
       completion record that the beat carries
   * - ``m_mem_wlast``
     - out
     - 1
     - Last beat of a burst
   * - ``m_mem_bvalid``
     - in
     - 1
     - Write response valid
   * - ``m_mem_bready``
     - out
     - 1
     - Registered. Low from the first rising edge of ``clk`` with ``rst_n``
       low, and high from the first rising edge after ``rst_n`` rises
   * - ``m_mem_bid``
     - in
     - 8
     - Write response ID
   * - ``m_mem_bresp``
     - in
     - 2
     - OKAY, SLVERR or DECERR
   * - ``m_mem_arvalid``
     - out
     - 1
     - Read address valid
   * - ``m_mem_arready``
     - in
     - 1
     - Read address ready
   * - ``m_mem_arid``
     - out
     - 8
     - Bit 7 names the read client (0 descriptor fetch, 1 CSR streamer).
       Bits 6:0 are the client's own tag. Several bursts of one ID may be
       outstanding, and their responses must return in issue order
   * - ``m_mem_araddr``
     - out
     - 64
     - Start address, 4-byte aligned
   * - ``m_mem_arlen``
     - out
     - 8
     - Beats minus one
   * - ``m_mem_arsize``
     - out
     - 3
     - 5 (32 bytes)
   * - ``m_mem_arburst``
     - out
     - 2
     - INCR (``2'b01``)
   * - ``m_mem_arlock``
     - out
     - 1
     - 0
   * - ``m_mem_arcache``
     - out
     - 4
     - ``4'b0010``
   * - ``m_mem_arprot``
     - out
     - 3
     - ``3'b000``
   * - ``m_mem_rvalid``
     - in
     - 1
     - Read data valid
   * - ``m_mem_rready``
     - out
     - 1
     - Registered. Low from the first rising edge of ``clk`` with ``rst_n``
       low, and high from the first rising edge after ``rst_n`` rises
   * - ``m_mem_rid``
     - in
     - 8
     - Read ID
   * - ``m_mem_rdata``
     - in
     - 256
     - Read data. Byte lane i carries a byte whose address is i modulo 32
   * - ``m_mem_rresp``
     - in
     - 2
     - OKAY, SLVERR or DECERR
   * - ``m_mem_rlast``
     - in
     - 1
     - Last beat of a burst. It must be correct

No burst on the memory port crosses a 4 KB boundary. W beats follow the order
of their AW handshakes, and a W beat may be presented before its AW is
accepted. Every W beat of an accepted AW is sent, even after the job that owns
it is aborted. R and B responses of different IDs may return in any order.

A descriptor read is one 2-beat burst at a 64-byte aligned address. CSR reads
fetch the row pointer, column and value arrays in bursts of any length that
the CSR streamer chooses. They touch only 32-byte beats that hold at least one
byte of the arrays a dispatched job uses: row pointer entries 0 to ``rows``,
and column and value entries from ``rowptr[0]`` to ``rowptr[rows] - 1``. The
value array is not read for unweighted jobs or max mode. A completion record
write is one beat with 16 bytes enabled.

Unexpected responses
~~~~~~~~~~~~~~~~~~~~

An R beat on ``m_gather`` whose ID is not outstanding is dropped and sets
``ERR_STATUS.GATHER_ID``. This covers an ID whose AR handshake has not yet
happened in an earlier cycle and an ID whose burst has already received all its
beats. An ``m_gather_rlast`` that disagrees with the beat count also sets
``ERR_STATUS.GATHER_ID``, and the beat is still taken by the count. An R beat or
B response on ``m_mem`` whose ID is not outstanding is dropped and sets
``ERR_STATUS.MEM_ID``. None of these raises a fault or an interrupt.

A stray beat can only be detected while its ID is not outstanding. Once a
freed ID has been issued again, an extra beat of its previous burst cannot be
told apart from the first beat of the new burst, and it is taken as that beat.
The data of the job that owns the new burst can then be wrong. Every other job
is unaffected, every return buffer slot is still filled and released exactly
once, the later genuine last beat of the new burst finds no beat left and sets
``ERR_STATUS.GATHER_ID``, and nothing hangs. A memory that follows AXI never
sends such a beat.

Registers
---------

Access types used below:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Type
     - Behaviour
   * - RO
     - Read only. Writes are ignored and answered OKAY
   * - RW
     - Read and write at any time
   * - RW*
     - Queue configuration. A write is taken only while the queue is DISABLED
       and idle (``Q_STATE.IDLE`` is 1). Otherwise the write is ignored and
       answered SLVERR
   * - W1C
     - Read the flag. Writing 1 clears it and writing 0 has no effect. When an
       event sets the flag in the cycle a write clears it, the flag stays set
   * - W1S
     - Writing 1 starts an action. The bit reads as 0

Fields that are not listed read 0 and ignore writes.

Status registers change a few cycles after the port event that causes them.
A read returns the value held in the cycle after its AR handshake. The table
gives the first cycle in which each register holds its new value, counted from
the cycle of the event's handshake.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Event
     - Registers changed
   * - B response of a completion record (cycle X)
     - ``HEAD``, ``CNT_JOBS``, ``INT_STATUS.COMPLETE`` and ``Q_STATE.IDLE``
       from X+5, ``irq`` from X+6
   * - B response of a fault record (cycle X)
     - ``HEAD``, the fault registers and the FAULTED state from X+5,
       ``CNT_FAULTS`` and ``INT_STATUS.FAULT`` from X+6, ``irq`` from X+7.
       While a job dispatched during the abort still drains, the record is
       counted when the queue leaves ABORTING instead
   * - Last R beat of a descriptor read (cycle Y)
     - A bad descriptor shows ABORTING from Y+14 at the earliest. A good one
       changes no register. ``FETCH`` changes only when the descriptor is
       dropped, from Y+12 at the earliest
   * - Gather R beat (cycle G)
     - ``CNT_BEATS`` from G+3. An error response shows ABORTING from G+4 at
       the earliest

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 16 8 12 54

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - ``0x48470100``
       plus strap
     - 31:16 magic ``0x4847``. 15:8 version ``0x01``. 2:0 ``instance_id``
   * - 0x0004
     - ``BUILD``
     - RO
     - see below
     - 4:0 ``NUM_QUEUES``. 11:8 log2 ``RB_SLOTS``. 15:12 log2 ``NUM_TAGS``.
       19:16 log2 ``ACC_VECTORS``. 23:20 log2 ``CSR_CHUNKS``
   * - 0x0008
     - ``CTRL``
     - RW
     - 0
     - 0 ``QUIESCE``
   * - 0x000C
     - ``STATUS``
     - RO
     - 0x2
     - 0 ``QUIESCED``: ``QUIESCE`` is set and every queue is idle.
       1 ``IDLE``: every queue is idle
   * - 0x0010
     - ``ERR_STATUS``
     - W1C
     - 0
     - 0 ``GATHER_ID``. 1 ``MEM_ID``
   * - 0x0014
     - ``IRQ_SUMMARY``
     - RO
     - 0
     - Bit q is set when queue q has an enabled cause pending, that is when
       ``INT_STATUS & INT_ENABLE`` of queue q is not zero

``BUILD`` reads ``0x00687910`` in the full build and ``0x00464604`` in the
reduced build.

Queue registers
~~~~~~~~~~~~~~~

Queue q has a register page at ``0x1000 + q * 0x100``. The offsets below are
within the page. Pages of queues at or above ``NUM_QUEUES`` are unmapped.

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 10 56

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - ``RING_BASE_LO``
     - RW*
     - 0
     - 31:6 descriptor ring base address bits 31:6. Bits 5:0 read 0
   * - 0x04
     - ``RING_BASE_HI``
     - RW*
     - 0
     - 31:0 ring base address bits 63:32
   * - 0x08
     - ``RING_SIZE``
     - RW*
     - 0
     - 3:0 ``ring_log``, the ring holds ``2^ring_log`` descriptors (1 to
       32,768)
   * - 0x0C
     - ``CPL_BASE_LO``
     - RW*
     - 0
     - 31:4 completion ring base address bits 31:4. Bits 3:0 read 0
   * - 0x10
     - ``CPL_BASE_HI``
     - RW*
     - 0
     - 31:0 completion ring base address bits 63:32
   * - 0x14
     - ``DOORBELL``
     - RW
     - 0
     - 15:0 tail index, free running. Reads the last accepted tail
   * - 0x18
     - ``HEAD``
     - RO
     - 0
     - 15:0 head index, free running. Index of the next completion record
   * - 0x1C
     - ``FETCH``
     - RO
     - 0
     - 15:0 fetch index, free running. Index of the next descriptor to fetch
   * - 0x20
     - ``Q_CTRL``
     - RW, W1S
     - 0
     - 0 ``ENABLE`` (RW). 1 ``RESUME`` (W1S). 2 ``RESET`` (W1S)
   * - 0x24
     - ``Q_STATE``
     - RO
     - 0x100
     - 2:0 queue state (see `Queue states`_). 8 ``IDLE``: the queue is not
       ABORTING and has no dispatched job and no descriptor read outstanding.
       9 ``DB_DROPPED``:
       copy of ``INT_STATUS.DOORBELL``
   * - 0x28
     - ``WEIGHT``
     - RW
     - 1
     - 7:0 weight of the queue's share of gather beats and of the shared
       accumulator space. A write of 0 stores 1, which is then read back
   * - 0x2C
     - ``QUANTUM``
     - RW
     - 8
     - 7:0 beats of credit per unit of weight in each round. A write of 0
       stores 1, which is then read back
   * - 0x30
     - ``CAP_BEATS``
     - RW
     - 0xFFFF
     - 15:0 most gather beats outstanding (granted and not yet returned)
   * - 0x34
     - ``CAP_SLOTS``
     - RW
     - 0xFFFF
     - 15:0 most return buffer slots held (granted and not yet released)
   * - 0x38
     - ``CAP_ACC``
     - RW
     - 0xFFFF
     - 15:0 most accumulator vectors held (allocated and not yet freed),
       checked when a row slice takes its block
   * - 0x3C
     - ``CAP_CHUNKS``
     - RW
     - 0xFFFF
     - 15:0 most CSR staging chunks held, at least 2 in effect (see `CSR
       staging`_)
   * - 0x40
     - ``INT_STATUS``
     - W1C
     - 0
     - 0 ``COMPLETE``. 1 ``FAULT``. 2 ``DOORBELL``. 3 ``RESET_DONE``
   * - 0x44
     - ``INT_ENABLE``
     - RW
     - 0
     - Enables, one per ``INT_STATUS`` bit
   * - 0x48
     - ``FAULT_CODE``
     - RO
     - 0
     - 7:0 fault code of the last fault record. 31:16 its descriptor index
   * - 0x4C
     - ``FAULT_ROW``
     - RO
     - 0
     - 31:0 ``fault_row`` of the last fault record
   * - 0x50
     - ``FAULT_NNZ``
     - RO
     - 0
     - 31:0 ``fault_nnz`` of the last fault record
   * - 0x54
     - ``CNT_JOBS``
     - RO
     - 0
     - 31:0 completion records written with fault code 0
   * - 0x58
     - ``CNT_BEATS``
     - RO
     - 0
     - 31:0 gather R beats returned for the queue, including beats with error
       responses and beats of aborted jobs
   * - 0x5C
     - ``CNT_FAULTS``
     - RO
     - 0
     - 31:0 fault records written
   * - 0x80 + 0x20 w
     - window w
     - RW*
     - 0
     - Table window w (0 to 3), see below

The fault registers are loaded when a fault record's write completes and keep
their value until the next fault record. A queue reset does not clear them.
The three counters wrap at 2^32 and are cleared only by ``rst_n``.

Each queue has four table windows. Window w of queue q is at
``0x1000 + q * 0x100 + 0x80 + w * 0x20``.

.. list-table::
   :header-rows: 1
   :widths: 8 14 8 8 62

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - ``W_BASE_LO``
     - RW*
     - 0
     - 31:2 table base address bits 31:2. Bits 1:0 read 0
   * - 0x04
     - ``W_BASE_HI``
     - RW*
     - 0
     - 31:0 table base address bits 63:32
   * - 0x08
     - ``W_ROWS``
     - RW*
     - 0
     - 31:0 table row count. A column index must be below it
   * - 0x0C
     - ``W_STRIDE``
     - RW*
     - 0
     - 23:2 row stride in bytes. Bits 1:0 read 0
   * - 0x10
     - ``W_FORMAT``
     - RW*
     - 0
     - 10:0 dimension ``dim``. 17:16 element format (0 FP32, 1 BF16, 2 FP16,
       3 INT8). 31 ``VALID``

Because the window base and stride are multiples of 4, every table row starts
on a 4-byte boundary. The stride is not checked against the row size, and rows
may overlap because they are only read. The window registers are written by
the privileged driver, so a job can only gather from tables that the driver
granted to its queue.

Memory layouts
--------------

All multi-byte fields are little endian.

Descriptor
~~~~~~~~~~

A descriptor is 64 bytes. Descriptor index ``i`` of queue q is read from
``ring_base + (i mod 2^ring_log) * 64``.

.. list-table::
   :header-rows: 1
   :widths: 8 16 76

   * - Byte
     - Field
     - Contents
   * - 0
     - ``control``
     - 1:0 mode (0 sum, 1 mean, 2 max). 2 weighted. 3 output format (0 FP32,
       1 BF16). 5:4 table window. 15:6 reserved, zero. 31:16 job tag
   * - 4
     - ``rows``
     - CSR row count of the job. Zero is allowed
   * - 8
     - ``rowptr_addr``
     - Address of ``rows + 1`` unsigned 32-bit row offsets, 4-byte aligned
   * - 16
     - ``col_addr``
     - Address of the unsigned 32-bit column indices, 4-byte aligned
   * - 24
     - ``val_addr``
     - Address of the binary32 values, 4-byte aligned. It is not read when the
       job is unweighted or its mode is max
   * - 32
     - ``out_addr``
     - Address of output row 0, 4-byte aligned
   * - 40
     - ``out_stride``
     - Bytes between output rows, a multiple of 4
   * - 44
     - ``reserved``
     - Five words, zero

Row r of the job has the nonzeros ``k = rowptr[r]`` to ``rowptr[r+1] - 1``.
The column index of nonzero k is at ``col_addr + 4k`` and its value at
``val_addr + 4k``. ``rowptr[0]`` need not be 0. The row's nonzero count is
``n = rowptr[r+1] - rowptr[r]``.

Completion record
~~~~~~~~~~~~~~~~~

A completion record is 16 bytes. The record of descriptor index ``i`` is
written at ``cpl_base + (i mod 2^ring_log) * 16``.

.. list-table::
   :header-rows: 1
   :widths: 8 14 78

   * - Byte
     - Field
     - Contents
   * - 0
     - ``status``
     - 15:0 job tag. 23:16 fault code, 0 on success. 26:24 ``instance_id``.
       31 valid, always 1
   * - 4
     - ``desc_index``
     - 15:0 descriptor index ``i`` (free running). 19:16 queue
   * - 8
     - ``fault_row``
     - Row of the fault, 0 on success (see `Faults`_)
   * - 12
     - ``fault_nnz``
     - Nonzero index of the fault, 0 on success (see `Faults`_)

The job tag of a record is the one in the descriptor's control word. It is 0
when the descriptor read itself failed. Because the valid bit is always 1, you
can clear the completion ring and poll it.

Table rows
~~~~~~~~~~

The table row of column c starts at ``A = base + c * stride`` of the job's
window. Element e (0 to ``dim - 1``) is found as follows.

.. list-table::
   :header-rows: 1
   :widths: 12 30 58

   * - Format
     - Element e
     - Row contents
   * - FP32
     - ``A + 4e``
     - binary32 elements
   * - BF16
     - ``A + 2e``
     - bfloat16 elements
   * - FP16
     - ``A + 2e``
     - IEEE binary16 elements
   * - INT8
     - ``A + 8 + e``
     - Binary32 scale at ``A``, binary32 bias at ``A + 4``, then signed
       two's complement 8-bit elements

The block reads whole 64-byte beats, so it can read bytes outside the row up to
the 64-byte aligned boundaries around the bytes it needs. It never reads past
the 4 KB page that holds those bytes.

Row slices and gather requests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A row is reduced in slices of at most 256 elements. Slice s covers elements
``256s`` to ``min(256s + 255, dim - 1)``, so a row has ``ceil(dim/256)``
slices, and each slice holds ``elems`` elements. Every slice of every output
row runs the row's whole nonzero list in CSR order. For each nonzero the block
reads the slice's bytes of the table row as one request:

* FP32, BF16 and FP16: one range ``[A + 256 s * esize, + elems * esize)``, with
  ``esize`` the element size in bytes.
* INT8 slice 0: one range ``[A, A + 8 + elems)`` with the header and the
  elements.
* INT8 slice s > 0: two ranges, the header ``[A, A + 8)`` first, then the
  elements ``[A + 8 + 256 s, + elems)``.

Every range is split at each 4 KB boundary into INCR bursts. A burst starts at
its first byte and has ``ceil((start mod 64 + length) / 64)`` beats. A request
has 1 to 4 bursts.

The largest request of a window, ``max_beats``, bounds the beats of every
request of the window at any 4-byte start offset. It is computed from the
widest slice at a start offset of 60 mod 64, as follows.

* FP32, BF16 and FP16: ``ceil((60 + min(dim, 256) * esize) / 64)``.
* INT8 with ``dim`` up to 256: ``ceil((68 + dim) / 64)``.
* INT8 with ``dim`` above 256: 7, that is five beats for 256 elements and two
  for a separate header. Note that this is also the figure for ``dim`` 257 to
  508, where no request needs more than 6.

The accumulator block of a slice is ``2^acc_class`` vectors, the smallest power
of two not below ``ceil(elems / 32)``. ``max_acc_class`` is that of the widest
slice.

.. list-table:: Largest request at full width
   :header-rows: 1
   :widths: 30 20 20 30

   * - Format, ``dim`` 256 or more
     - ``max_beats``
     - Block vectors
     - Bursts per request
   * - FP32
     - 17
     - 8
     - 1 or 2
   * - BF16, FP16
     - 9
     - 8
     - 1 or 2
   * - INT8, ``dim`` 256
     - 6
     - 8
     - 1 or 2
   * - INT8, ``dim`` above 256
     - 7
     - 8
     - 2 to 4

Output rows
~~~~~~~~~~~

Output row r starts at ``out_addr + r * out_stride``, and output element e of
the row is at ``out_addr + r * out_stride + e * osize``, with ``osize`` 4 for
FP32 and 2 for BF16 output. The row holds ``dim * osize`` bytes. Slice s of row
r is written at ``out_addr + r * out_stride + 256 s * osize`` in one or two
bursts, split at 4 KB. ``wstrb`` enables only the bytes of the slice, so bytes
between output rows are never written. The output window of a job is the set
of bytes of its ``rows`` output rows. The block never writes an enabled byte
outside the output window of the job that owns the write.

A slice needs ``write_beats = ceil((O mod 32 + elems * osize) / 32)`` beats of
the memory port, with ``O`` the slice's start address. This count is also what
an empty row slice is charged in arbitration.

Numerics
--------

All arithmetic is IEEE 754 binary32 with round to nearest even, and
subnormal inputs and results are kept (no flush to zero). ``w_k`` is the value
of nonzero k and ``x_k`` the element of its table row after conversion. ``n``
is the row's nonzero count.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Case
     - Result for every element of the row
   * - Sum, weighted
     - ``acc = fma(w_k, x_k, acc)`` for each nonzero in CSR order, starting
       from ``acc = +0``. One rounding per step
   * - Sum, unweighted
     - The same chain with ``w_k = 1.0``. The value array is not read
   * - Mean
     - The sum chain (weighted or not), then one multiply by ``recip(n)``, the
       correctly rounded binary32 value of ``1/n``
   * - Max
     - ``acc = x_0``, then ``acc = max(acc, x_k)`` in CSR order. Weights are
       ignored and the value array is not read. ``+0`` is above ``-0``. A NaN
       operand gives NaN
   * - Empty row (``n = 0``)
     - ``+0`` in every element, in every mode
   * - FP32 element
     - Taken as is
   * - BF16, FP16 element
     - Exact widening to binary32. FP16 subnormals become normal binary32
       values
   * - INT8 element
     - ``x = fma(scale, q, bias)`` with ``q`` the signed element converted
       exactly to binary32. One rounding
   * - FP32 output
     - The binary32 result
   * - BF16 output
     - The binary32 result rounded to bfloat16, nearest even. Values beyond the
       bfloat16 range round to infinity. Subnormals are kept
   * - NaN
     - Every NaN the block writes is the canonical quiet NaN (``0x7FC00000``,
       BF16 ``0x7FC0``), whatever the NaN inputs were

Note that the first step of a sum is ``fma(w_0, x_0, +0)``, so a product of
``-0`` gives a result of ``+0``. A NaN anywhere in a chain makes the result
NaN in every mode, because NaN propagates through both ``fma`` and ``max``.

Software model
--------------

Setting up a queue
~~~~~~~~~~~~~~~~~~

While the queue is DISABLED and idle, you write its ring base, ring size,
completion ring base and the table windows that its jobs use. You may set its
weight, quantum, caps and interrupt enables at any time. Then you set
``Q_CTRL.ENABLE`` and the queue enters ACTIVE.

Submitting jobs
~~~~~~~~~~~~~~~

Each queue owns a ring of ``2^ring_log`` descriptors and a completion ring with
the same number of 16-byte records. Three 16-bit free-running indices walk the
rings. Ring slots are taken modulo ``2^ring_log``.

.. list-table::
   :header-rows: 1
   :widths: 14 20 66

   * - Index
     - Advanced by
     - Meaning
   * - tail
     - software (``DOORBELL``)
     - One past the last descriptor written by software
   * - fetch
     - the block
     - Next descriptor to be read
   * - head
     - the block
     - Next completion record to be written

To submit jobs you write descriptors into the ring slots from tail onwards,
then write the new tail to ``DOORBELL``. A doorbell write is accepted when
``(tail - head) mod 2^16`` is at most ``2^ring_log``. Otherwise it is dropped,
``DOORBELL`` keeps its old value and ``INT_STATUS.DOORBELL`` is set. Writing the
current tail again has no effect. The tail may pass 65,535 and wrap to 0, and
ring slots wrap at ``2^ring_log``, so a doorbell can be rewritten across a wrap
of either one. You must never move the tail backwards. The outcome of doing so
is not defined.

The block fetches descriptor ``fetch`` when the queue is ACTIVE, ``CTRL.QUIESCE``
is clear, fetch differs from tail and one of the queue's two job slots is free.
Fetch advances by one when the block decides to read the descriptor, a few
cycles before the read's AR handshake on ``m_mem``. The descriptor is validated
when it arrives and dispatched into a job slot. At most two jobs per queue are
dispatched at a time.

Completion
~~~~~~~~~~

A job is complete when every output row slice has been written and every B
response of those writes has returned. The block then writes the completion
record. After the record's own B response returns, head advances by one,
``CNT_JOBS`` increments (``CNT_FAULTS`` for a fault record) and
``INT_STATUS.COMPLETE`` is set (``FAULT`` for a fault record). Jobs of one
queue complete in descriptor order. Jobs of different queues complete in any
order.

When you read a head value of ``h``, every record below ``h`` and every output
row of those jobs is in memory. You may then reuse the ring slots below ``h``
and the buffers of their jobs. You must not change a descriptor or the arrays
of a job between the doorbell that submits it and its completion.

A job with zero rows writes no output and completes as soon as it is its turn.

Interrupts
~~~~~~~~~~

``irq`` is high when any queue has a bit set in both ``INT_STATUS`` and
``INT_ENABLE``. It follows the status one cycle later and stays high until
software clears the cause or its enable. ``ERR_STATUS`` does not raise
``irq``.

.. list-table::
   :header-rows: 1
   :widths: 8 16 76

   * - Bit
     - Cause
     - Set when
   * - 0
     - ``COMPLETE``
     - A completion record with fault code 0 has been written
   * - 1
     - ``FAULT``
     - A fault record has been written. The queue is then FAULTED, or DISABLED
       when a queue reset took over the abort
   * - 2
     - ``DOORBELL``
     - A doorbell write was dropped
   * - 3
     - ``RESET_DONE``
     - A queue reset has finished, the queue is DISABLED and holds no
       resource

Faults
------

A fault belongs to one job. It aborts that job and the younger job of the same
queue, if one has been dispatched. An older job of the queue runs on and
completes first. When the aborted jobs hold nothing inside the block, the
fault record is written for the faulting job and the queue enters FAULTED. The
younger aborted job gets no record, because it will be fetched again when you
resume.

.. list-table::
   :header-rows: 1
   :widths: 8 18 18 56

   * - Code
     - Name
     - Raised by
     - Condition and record fields
   * - 0x01
     - ``DESC_MODE``
     - descriptor fetch
     - Mode 3, or a reserved bit or word not zero
   * - 0x02
     - ``DESC_WINDOW``
     - descriptor fetch
     - The selected window is not valid, or its ``dim`` is outside 4 to 1,024
   * - 0x03
     - ``DESC_ALIGN``
     - descriptor fetch
     - ``rowptr_addr``, ``col_addr``, ``val_addr`` or ``out_addr`` is not
       4-byte aligned, or ``out_stride`` is not a multiple of 4
   * - 0x04
     - ``DESC_RANGE``
     - descriptor fetch
     - ``out_stride`` is below ``dim * osize`` while ``rows`` is above 1, or
       the row pointer array or the output window wraps past 2^64. An array
       or output window whose last byte is at 2^64 - 1 does not wrap
   * - 0x05
     - ``DESC_CAP``
     - descriptor fetch
     - ``max_beats`` is above ``CAP_BEATS`` or ``CAP_SLOTS``,
       ``2^max_acc_class`` is above ``CAP_ACC``, or ``CAP_CHUNKS`` is below 2
   * - 0x10
     - ``ROWPTR_ORDER``
     - CSR streamer
     - ``rowptr[r+1] < rowptr[r]``. ``fault_row`` is r
   * - 0x11
     - ``INDEX_RANGE``
     - CSR streamer
     - A column index is not below ``W_ROWS``. ``fault_row`` is its row and
       ``fault_nnz`` its index k in the column array. The bad nonzero is never
       gathered
   * - 0x20
     - ``DESC_READ``
     - descriptor fetch
     - SLVERR or DECERR on the descriptor read
   * - 0x21
     - ``CSR_READ``
     - CSR streamer
     - SLVERR or DECERR on a row pointer, column or value read
   * - 0x22
     - ``GATHER_SLVERR``
     - return buffer
     - SLVERR on a gather beat. ``fault_row`` is the row of the request
   * - 0x23
     - ``GATHER_DECERR``
     - return buffer
     - DECERR on a gather beat. ``fault_row`` is the row of the request
   * - 0x24
     - ``WRITE_RESP``
     - output writer
     - SLVERR or DECERR on the B response of an output row write
   * - 0x30
     - ``ADDR_CHECK``
     - gather issuer
     - Internal check. The full gather address disagrees with the low address
       bits that the request was sized with. It must never be seen

``fault_row`` and ``fault_nnz`` are 0 where the table gives no value for them,
except for ``CSR_READ``, ``WRITE_RESP`` and ``ADDR_CHECK``, where their values are not
defined. A descriptor that fails validation or cannot be read still takes a
job slot, so its record keeps its place in descriptor order. No part of such a
job runs. The response to a completion record write is not checked.

Abort, resume, reset and quiesce
--------------------------------

Queue states
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 6 16 78

   * - Value
     - State
     - Meaning
   * - 0
     - DISABLED
     - No descriptor is fetched. Jobs already dispatched run to completion
   * - 1
     - ACTIVE
     - Descriptors are fetched and jobs run
   * - 2
     - ABORTING
     - A fault is draining the aborted jobs. No descriptor is fetched
   * - 3
     - FAULTED
     - The fault record is written. No descriptor is fetched
   * - 4
     - RESETTING
     - A queue reset is draining every job of the queue

.. list-table:: State changes
   :header-rows: 1
   :widths: 22 40 38

   * - From
     - Event
     - To
   * - DISABLED
     - ``ENABLE`` written 1
     - ACTIVE
   * - ACTIVE
     - ``ENABLE`` written 0
     - DISABLED
   * - ACTIVE, DISABLED
     - Fault of a dispatched job
     - ABORTING
   * - ABORTING
     - Every unit drained and the fault record written
     - FAULTED
   * - FAULTED
     - ``RESUME`` written 1
     - ACTIVE, or DISABLED when ``ENABLE`` is 0
   * - any but RESETTING
     - ``RESET`` written 1
     - RESETTING
   * - RESETTING
     - Every unit drained
     - DISABLED

``RESUME`` in any state other than FAULTED is ignored.

Abort
~~~~~

On a fault the block stops starting work for the aborted jobs and drops their
items in flight. Gather bursts already granted are still issued, and their
beats are discarded as they return. Output bursts already accepted on AW send
all their W beats. The abort ends when no unit holds anything of the aborted
jobs and no AXI transaction of theirs is outstanding. The fault record is then
written ahead of rows of other queues that wait for the output writer. The
queue enters FAULTED and ``INT_STATUS.FAULT`` is set after the record's B
response.

The abort completes within 2,000 cycles of the last returned beat of the
faulting job. When an older job of the queue is still running, the fault
record follows that job's completion record, and the 2,000 cycles count from
the later of the faulting job's last returned beat and the B response of the
older job's record. Other queues continue throughout, and their outputs are
not changed by the abort.

The abort does not wait for the return buffer to release the aborted jobs'
beats in ring order. Beats of an aborted job that are still in the return
buffer when the abort ends are dropped when they reach its head. Until they
have, no job is dispatched into the aborted job's slot of the queue. A job
resumed after a fault can therefore start up to one return-buffer drain later
(at most the memory latency of the beats ahead of them), while the queue's
other job slot runs on. A queue reset ends only after these beats have been
dropped (see `Queue reset`_).

Resume
~~~~~~

Writing ``Q_CTRL.RESUME`` in FAULTED sets fetch to head, which is one past the
faulting descriptor, and the queue fetches again. The younger aborted job is
therefore fetched and run again from the start. To skip a faulting job, you
fix or replace the descriptors from head onwards before you resume.

Queue reset
~~~~~~~~~~~

Writing ``Q_CTRL.RESET`` starts a queue reset in any state but RESETTING. It
clears ``ENABLE``, aborts every job of the queue without a fault record and
drains them as an abort does. The reset ends when every resource of the queue
is free: its return buffer slots, gather IDs, CSR chunks and accumulator
blocks, the shared blocks that the arbiter sweeps included. The doorbell, head
and fetch indices are then 0, the queue enters DISABLED and
``INT_STATUS.RESET_DONE`` is set. A request in the first cycle after
``RESET_DONE`` is set, such as one of another queue's job that needs the whole
shared space, finds every resource of the reset queue free.

``RESET_DONE`` is set at most ``ACC_VECTORS + 7`` cycles (263 in the full
build, 71 in the reduced build) after the drain of the queue's jobs ends, or 5
cycles after the return buffer drops the queue's last slot, whichever is
later. The drain ends when no unit holds anything of the queue and no AXI
transaction of it is outstanding, and no earlier than 4 cycles after the reset
begins. The last slot is dropped when the ring head passes it, so it can wait
for the beats of other queues ahead of it. When no other queue's beats wait
ahead of the queue's slots, ``RESET_DONE`` is set at most ``RB_SLOTS +
ACC_VECTORS`` cycles (768 in the full build, 128 in the reduced build) after
the queue's last AXI transfer on any port.

A descriptor read decided before the ``RESET`` write can still appear on
``m_mem`` AR after the write's B response. Its descriptor is dropped.

The queue's registers, windows, caps, weight, fault registers and counters
keep their values. A reset that meets an abort, a fault record, a doorbell or
an RW* write is described under `Concurrent requests`_.

Pausing a queue
~~~~~~~~~~~~~~~

You pause one queue by clearing ``Q_CTRL.ENABLE``, or every queue by setting
``CTRL.QUIESCE`` (see `Global quiesce`_). Both stop descriptor fetch and
dispatch only. Jobs that are already dispatched are not paused. Their row
slices take CSR chunks and accumulator blocks, wait for shared space and are
granted at the queue's weight exactly as before, and the jobs run to their
completion records. ``WEIGHT`` and ``QUANTUM`` cannot pause a queue, because a
write of 0 stores 1.

.. list-table::
   :header-rows: 1
   :widths: 22 39 39

   * - Effect on
     - ``ENABLE`` cleared
     - ``QUIESCE`` set
   * - Queues
     - That queue
     - Every queue
   * - Descriptor fetch
     - Stops once the reads in flight have returned. A read decided before
       the write can still appear on ``m_mem`` AR after the write's B
       response, and its job runs
     - Stops once the reads in flight have returned. A read decided before
       the write can still appear on ``m_mem`` AR after the write's B
       response, and its job runs
   * - Dispatched jobs
     - Run to their records, including one whose descriptor read was in
       flight
     - Run to their records, including one whose descriptor read was in
       flight
   * - CSR chunks
     - Taken and freed as before until the jobs end
     - Taken and freed as before until the jobs end
   * - Accumulator blocks
     - Taken, waited for and freed as before until the jobs end
     - Taken, waited for and freed as before until the jobs end
   * - Paused when
     - ``Q_STATE.IDLE`` reads 1
     - ``STATUS.QUIESCED`` reads 1

Once paused, a queue holds no chunk, block, slot or ID, so it never holds up
another queue. Setting ``ENABLE`` or clearing ``QUIESCE`` starts fetch again.

Global quiesce
~~~~~~~~~~~~~~

Setting ``CTRL.QUIESCE`` stops descriptor fetch on every queue. Jobs already
dispatched run to completion, and so does a job whose descriptor read is in
flight. Faults during quiesce are handled as usual.
``STATUS.QUIESCED`` is set once every queue is idle. Doorbells are still
accepted. Clearing ``QUIESCE`` resumes fetch and clears ``QUIESCED``. Queue
states do not change.

Concurrent requests
-------------------

Where two requests meet on one register, address or resource, the outcome is
given below. Where the order is free, each of the outcomes listed can occur.

Registers and doorbells
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Requests
     - Outcome
   * - Register read and write of one register accepted in one cycle
     - The read returns either the old or the new value. The order is free.
       The write always takes effect
   * - W1C write in the cycle an event sets the same bit
     - The bit stays set
   * - RW* write while the queue is not DISABLED or not idle
     - Ignored and answered SLVERR
   * - Doorbell write in the cycle that head advances, including a new tail
       that passes the end of the ring or wraps past 65,535
     - The check uses either the old or the new head. The order is free. A
       dropped doorbell keeps ``DOORBELL`` and sets ``INT_STATUS.DOORBELL``,
       and you can write the same tail again once ``HEAD`` has moved. A tail
       that fills the ring counted from a ``HEAD`` value you have read is
       always accepted. One counted from the completion records you have seen
       can be dropped, because a record is in memory a few cycles before
       ``HEAD`` passes it
   * - Doorbell written with the current tail in any cycle, including one in
       which fetch or head passes the end of the ring
     - No effect
   * - Doorbell written while the queue is RESETTING, after the ``RESET``
       write while ``Q_STATE`` still reads ABORTING, or accepted just before
       the ``RESET`` write
     - Lost. It is not checked against the ring, it does not set
       ``INT_STATUS.DOORBELL``, and ``DOORBELL`` reads 0 when the reset
       ends
   * - Doorbell written in the cycle a queue reset ends
     - Either lost or taken. The order is free, and ``DOORBELL`` reads 0 or
       the tail you wrote to show which. You write the doorbell after you
       have read ``RESET_DONE``
   * - RW* write in the cycle the queue becomes DISABLED and idle, as at the
       end of a queue reset
     - Either taken and answered OKAY, or ignored and answered SLVERR. The
       order is free, and the response always tells which
   * - ``ENABLE`` written 0 while a descriptor read is in flight
     - Every descriptor that ``FETCH`` has counted runs to its record,
       including one whose read was in flight, and fetch then stops. Once
       ``Q_STATE.IDLE`` is set, ``HEAD`` equals ``FETCH`` and both stay there
       until you enable the queue
   * - ``CTRL.QUIESCE`` set while a descriptor read is in flight
     - On every queue, each descriptor that ``FETCH`` has counted runs to
       its record, including one whose read was in flight. Once
       ``STATUS.QUIESCED`` is set, ``HEAD`` equals ``FETCH`` on every queue
       and both stay there until you clear ``QUIESCE``
   * - ``RESET`` and other ``Q_CTRL`` bits in one write
     - The reset takes place and the queue ends DISABLED with ``ENABLE``
       clear
   * - ``ENABLE`` written while the queue is RESETTING, or after the
       ``RESET`` write while ``Q_STATE`` still reads ABORTING
     - Ignored. ``ENABLE`` reads 0 when the reset ends, and you enable the
       queue after you have read ``RESET_DONE``
   * - ``RESUME`` written in the cycle the queue enters FAULTED
     - Either taken or ignored. The order is free. When ``Q_STATE`` still
       reads FAULTED afterwards, the write was ignored and you write
       ``RESUME`` again
   * - Any other register write in the cycle a fault record is posted
     - Takes effect as in any other cycle. The record, the fault registers
       and ``CNT_FAULTS`` do not depend on it
   * - ``INT_ENABLE`` written in the cycle a fault sets ``INT_STATUS``
     - ``INT_STATUS`` is set either way, and ``irq`` follows the new enable
       from the cycle after the write's B response
   * - Read of ``HEAD``, ``CNT_JOBS`` or ``CNT_FAULTS`` in the cycle a
       record's B response advances it
     - The read returns either the old or the new value. A value you have
       read never goes back, and a ``HEAD`` you have read never counts a
       record that is not yet in memory

Arbitration and caps
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Requests
     - Outcome
   * - ``CAP_BEATS`` or ``CAP_SLOTS`` written while the queue holds grants
       or waits for a grant
     - The cap acts on requests granted after the write's B response.
       Requests granted earlier are still issued and are never recalled, so
       after a write that lowers a cap the queue can hold more than the new
       cap until they return. While ``m_gather_arready`` is high, every burst
       that the queue issues more than 32 cycles after the B response fits
       the new cap
   * - ``CAP_ACC`` lowered while row slices of the queue hold blocks
     - The cap acts on every block taken from 2 cycles after the write's B
       response. Row slices that already hold a block issue their remaining
       requests, because these take no accumulator space, so the queue's held
       vectors fall to the new cap as those row slices finish. The first request of a row's
       next slice takes a new block and obeys the cap. While
       ``m_gather_arready`` is high, no burst that the queue issues more than
       32 cycles after the B response starts a row slice whose block takes
       the queue's held vectors beyond the new cap
   * - ``CAP_CHUNKS`` written below the chunks the queue holds
     - The queue takes no new chunk until it holds fewer than the cap, except
       the kept-back chunk for the row slice that owns a block, so that row
       slice goes on. The chunks it holds are freed as their nonzeros are
       granted, and every job of the queue runs to its end (see `CSR
       staging`_)
   * - Weight or quantum written while jobs run
     - Takes effect within 20 cycles of the write, and every turn of the
       queue that begins later gets the new credit. A turn begins at its
       first burst on ``m_gather`` AR, or earlier by the cycles just before
       that burst in which no burst is issued, because its first request can
       wait for a gather ID, return buffer slots or room in the grant path. A
       write that comes within 16 cycles of a weight or quantum change of
       another queue can take up to 15 cycles longer, because the arbiter
       works out one queue's credit per cycle
   * - ``WEIGHT`` or ``QUANTUM`` written 0 while rows of the queue are in
       progress, on any number of queues
     - The register stores 1, and the queue goes on at that setting. Its
       row slices finish and free their blocks and chunks, and every queue
       runs its jobs to completion
   * - ``WEIGHT`` or ``QUANTUM`` written while the queue waits for shared
       space
     - The waiter keeps its age. Its share and that of every other queue
       follow the new ``W``, which can move the first waiter and its claim
   * - Cap of a waiting queue written below its waiting request's needs
     - The waiter keeps its age and is passed over until its request fits
       again. The next eligible waiter becomes first and claims a region
   * - Abort of a waiting request's job, or queue reset, while the queue
       waits for shared space
     - The waiter leaves. When it was first, the next eligible waiter becomes
       first and claims a region
   * - ``ENABLE`` cleared or ``QUIESCE`` set while the queue waits for
       shared space
     - The waiter stays and keeps its age, and its eligibility does not
       change. Its row slice gets its block as in an enabled queue, and the
       job runs to its record
   * - Block freed in the cycle a waiter joins, or two waiters join in one
       cycle
     - The order of waiters that join in one cycle is free, and a block freed
       in that cycle can go to either of them or to the first waiter
   * - Cap lowered below the largest request of a dispatched job
     - The effective cap is the larger of the register and the largest
       request of every job of the queue that still has a request to be
       granted (and at least 2 chunks). A job stops counting once each of its
       requests has been granted or dropped. While ``m_gather_arready`` is
       high, every burst that the queue issues more than 32 cycles after a
       job's last request was granted, and after that job's completion record
       B, keeps the queue's outstanding beats within the larger of
       ``CAP_BEATS`` and the ``max_beats`` of the queue's other jobs that have
       not yet written their records. The full cut applies from the next
       dispatch, which fails with ``DESC_CAP`` if the job does not fit
   * - Cap written in the cycle a descriptor of the queue is validated
     - The check uses either the old or the new cap. The order is free. A
       job checked against the old cap runs under the effective cap of the
       row above, and one checked against the new cap fails with
       ``DESC_CAP`` if it does not fit

Faults, resets and quiesce
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Requests
     - Outcome
   * - Fault of the older job while the younger job is aborting
     - The abort is extended to the older job and the record is written for
       the older job. The younger job gets no record
   * - Several faults in one job
     - Exactly one record is written, for one of them. Which one is not
       defined, and the fault registers match the record
   * - Fault on one queue while others run
     - The other queues' outputs and records are unchanged
   * - Queue reset while the queue is ABORTING
     - The reset takes over the abort. The fault record may or may not be
       written. The queue ends DISABLED, never FAULTED
   * - Queue reset while a fault record is being written (its W sent and its
       B not yet returned), or in the cycle a fault is raised
     - A record that was handed to the output writer is still written.
       ``RESET_DONE`` is set only after its B response. That B response
       loads the fault registers, increments ``CNT_FAULTS`` and sets
       ``INT_STATUS.FAULT`` as for any other record, and ``HEAD`` is 0
       afterwards. Without a record, the fault registers, ``CNT_FAULTS`` and
       ``INT_STATUS.FAULT`` keep their values. A success record whose job's
       output B responses have all returned before the reset may or may not
       be written. A record that is written is exact and is counted as any
       other
   * - Queue reset while row slices of the queue hold shared accumulator
       blocks, and an access in the first cycle after ``RESET_DONE``
     - ``RESET_DONE`` is set only after the arbiter has swept the blocks. A
       new job of the reset queue, or a job of another queue that needs the
       whole shared space, finds the space free from that cycle
   * - ``CTRL.QUIESCE`` set while a queue is ABORTING
     - The abort runs to its end, and ``STATUS.QUIESCED`` is set only after
       the fault record's B response, with the queue in FAULTED. A
       ``RESUME`` while quiesced moves the queue to ACTIVE, and it fetches
       nothing until you clear ``QUIESCE``
   * - Abort of a job in the cycle one of its gather beats lands, or while
       one of its granted bursts waits for ``m_gather_arready``
     - The burst is still issued and its beats still land. None of them
       reaches the reduction after the abort has begun, and the ID is freed
       with the last beat as usual
   * - An ID freed and issued again while beats of its previous burst wait
       in the return buffer
     - The waiting beats are released or dropped as their own job decides.
       The new burst's beats never take their slots

Memory and outputs
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Requests
     - Outcome
   * - Output rows of two jobs that interleave (one job's rows in the gaps
       that another job's stride leaves), on any queues
     - Both outputs are exact, because ``wstrb`` enables only the bytes of
       each row
   * - Output windows of two jobs that share bytes, on any queues
     - Both jobs complete normally. The order of their writes is free.
       Every element is written whole in one beat, so each shared element
       ends with the value of one of the two jobs, never a mix
   * - Output window of a job overlapping an input array or table of a
       running job
     - The values read are not defined
   * - Outputs of a faulted, aborted or reset job
     - Each row may or may not have been written. Every write stays inside
       the job's output window

Chip reset during transfers
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``rst_n`` can fall in any cycle, including one in the middle of a burst. The
memory system and the register master must then be reset too (see `Clock,
reset and parameters`_).

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Transfer in progress when ``rst_n`` falls
     - Outcome
   * - Gather read burst with some of its beats returned
     - The block takes no further beat. The rest of the burst must not be
       sent after reset, because the ID is no longer outstanding
   * - Memory port read burst with some of its beats returned
     - The block takes no further beat, and the rest of the burst must not be
       sent after reset
   * - Memory port write burst with some of its W beats sent
     - The block sends no further W beat and never finishes the burst. The
       bytes of the beats the memory accepted may be written, and no other
       byte of the burst is. No output row or record of a job from before
       the reset is written after it
   * - Register access whose response has not been taken (AW taken and W
       not, a write answered and its B held, a read with its R held)
     - No response is sent after reset, and every register holds its reset
       value, whether or not the write was performed

Resource sharing
----------------

Gather bandwidth
~~~~~~~~~~~~~~~~

Gather bandwidth is shared by deficit round robin in beats. Every queue has a
deficit counter. In each round a queue with work gains ``WEIGHT * QUANTUM``
beats of credit. A request is granted when the queue's credit covers it, and
its gather beats are then subtracted. An empty row slice moves no gather beats
and is charged its ``write_beats`` instead, so a job of empty rows is shared
fairly too. A queue keeps its credit while it has work and loses it when it has
none. Its deficit never exceeds its credit per round plus its largest request,
which is the larger of ``max_beats`` and the largest ``write_beats`` of an empty
slice, ``(min(dim, 256) * osize + 62) / 32`` rounded down, over its dispatched
jobs. A queue that cannot use its turn, because of its caps, its accumulator
space or requests not yet prepared, therefore gets back at most one round of
credit. Whenever the queue that holds the turn has no ready request within its
credit, another queue with a ready request within the credit it kept is granted,
and the turn moves on only when there is none. A queue that missed its turn,
for example because its beat cap holds its only request in flight, therefore
spends the credit it kept later in the round. No queue gains credit in a cycle in which no queue has a ready
request. A queue is backlogged while a dispatched job has requests still to be
granted and its next job waits in its ring. Over time, backlogged queues
receive gather beats in proportion to their weights. Within a queue, the four CSR streams are served
in rotation, and which ready stream is granted first is free.

You should give every queue the same quantum and set it no higher than 32
beats. The default of 8 beats per unit of weight keeps the shares within the
figures of target 2.

The caps limit what one queue can hold. A request is granted only if after the
grant the queue's outstanding beats and held slots stay within ``CAP_BEATS``
and ``CAP_SLOTS``. The first request of a row slice, which takes the slice's
accumulator block, is granted only if the queue's held vectors then stay within
``CAP_ACC``. The other requests of the slice take no accumulator space and do
not look at ``CAP_ACC``. A job is dispatched only if its largest request fits
the caps (otherwise ``DESC_CAP``), and until its last request has been granted
its caps never act below that request. Once every request of the job has been
granted or dropped, the job no longer holds the caps up, whatever the other
jobs of the queue do (see `Arbitration and caps`_).

Return-buffer slots
~~~~~~~~~~~~~~~~~~~

The return buffer's slots are shared by weight while they are scarce. Each
queue has a slot share ``S[q] = RB_SLOTS * WEIGHT[q] / W[q]``, rounded down to
an eighth of a slot, where ``W[q]`` is the sum of ``WEIGHT`` over the queues
with work and counts queue q whether it has work or not. ``L[q]`` is the
largest ``max_beats`` of the queue's jobs that still have requests to grant,
the floor of its caps above. The slot limit acts while
fewer than ``RB_SLOTS / 4`` slots are free, some queue waits for an
accumulator block (see `Accumulator space`_) and every queue with work has
``S[q]`` of at least ``2 * L[q]``. While it acts, the slot cap of queue q is

.. code-block:: text

   min(CAP_SLOTS, floor(S[q] + L[q] / 2))

so the queue's average hold stays near its share, and the cap floor still lets
it take its largest request. Otherwise only ``CAP_SLOTS`` applies. With a
smaller share the limit would round a queue's hold to whole requests by more
than a quarter of the share, and a queue held only by its floor would take the
beats that the limit keeps from the others, so the limit then stays off for
every queue. Slots held above the limit are not taken back, and the queue takes
no slot until it is back under it. After a change of work or of a ``WEIGHT``,
the share reaches its new value within ``(log2(RB_SLOTS) + 5) * NUM_QUEUES +
8`` cycles (232 in the full build, 52 in the reduced build). The limit takes
effect on grants within six cycles of its conditions starting to hold, and is
lifted within six cycles of their end.

CSR staging
~~~~~~~~~~~

The column indices and values of a queue's nonzeros are staged in chunks of 8
nonzeros, taken from a pool of ``CSR_CHUNKS`` chunks that every queue shares.
``CAP_CHUNKS`` limits the chunks a queue holds, and its floor is 2. A job is
dispatched only if ``CAP_CHUNKS`` is at least 2 (otherwise ``DESC_CAP``), and
while a job runs the cap acts as at least 2.

The pool is shared by weight. A job stages ahead freely while it holds fewer
chunks than its queue's share

.. code-block:: text

   share[q] = max(floor((CSR_CHUNKS - n) * WEIGHT[q] / W), 2)

where ``n`` is the number of queues that are active or hold chunks and ``W``
is the sum of their ``WEIGHT``. A queue that is neither active nor holds
chunks is counted in ``n`` and ``W`` as if it were, so its share is in place
when its first job starts. At equal weights the share is
``max((CSR_CHUNKS - n) / n, 2)``. After a change of ``n``, ``W`` or a
``WEIGHT``, the share reaches its new value within
``log2(CSR_CHUNKS) * NUM_QUEUES + 8`` cycles (104 in the full build, 24 in the
reduced build). The share counts the chunks of each job, so the next job of a
queue can stage its first chunks while the last rows of the current one
drain.

Two rules keep the pool busy without letting a queue hold chunks that another
queue needs:

- A job that holds two chunks or more and is under its share takes a further
  chunk only while the free chunks of the pool, less the kept-back ones,
  outnumber the chunks that the active jobs holding fewer than two still need
  to reach two.
- A job that holds its share or more takes a further chunk only while the free
  chunks, less the kept-back ones, outnumber the chunks that the jobs under
  their share may still take (the share of each such job less the chunks it
  holds). A queue that is enabled but has no job to walk counts here with two
  chunks, so its next job finds its first chunks free.

A queue whose requests are granted slowly therefore never holds chunks that a
faster queue needs to reach its share, and the pool is not left idle while no
queue needs it.

One chunk of every busy queue is kept back for the row slice that owns an
accumulator block, so that slice can always stage its next nonzeros. A row
slice without a block takes a chunk only while the rules above allow it and
the queue holds at most ``CAP_CHUNKS - 2`` chunks, and this includes the next
slice of a row whose earlier slice holds a block. The row slice that owns a
block takes a chunk while the rules above allow it and the queue holds fewer
than ``CAP_CHUNKS`` chunks. Otherwise it takes only the kept-back chunk, so a
queue holds at most one chunk beyond its cap. Once the queue holds no other
chunk for row slices that own a block, the slice that needs one is given its
kept-back chunk within ``2 x NUM_QUEUES`` cycles (32 in the full build) while
the CSR read queue has room.

When you write a cap below the chunks a queue holds, those chunks are freed as
their nonzeros are granted, and meanwhile the queue takes no chunk except the
kept-back one. The row slice that owns a block therefore goes on, and until the
queue is back under its cap it holds at most one chunk more than the fewest it
has held since the write. A lower ``WEIGHT`` acts on the share in the same
way.

Descriptor and CSR reads on the memory port are not weighted. The two read
clients share the port in round robin.

Accumulator space
~~~~~~~~~~~~~~~~~

Each row slice holds one accumulator block from its first request until the
output writer has taken its last vector. A block is ``2^acc_class`` aligned
vectors (see `Row slices and gather requests`_). The top ``8 * NUM_QUEUES``
vectors are reserved, eight for each queue, so every queue can always hold one
block of the largest size. The other ``S = ACC_VECTORS - 8 * NUM_QUEUES``
vectors (128 at full size, 32 in the reduced build) are shared. A first
request takes its block from its own queue's reservation when one fits there,
and from the shared space otherwise.

The shared space is divided by weight among the queues with work, the same
queues that take part in the round robin. ``H[q]`` is the number of shared
vectors that queue q holds, and ``W`` is the sum of ``WEIGHT`` over the queues
with work. Queue q is under its share while ``H[q] * W < S * WEIGHT[q]``, and
over it otherwise. The
arbiter refreshes the flag of one queue per cycle in rotation and clears it
whenever it grants the queue a shared block, so a queue takes at most one
shared block per refresh. With every queue backlogged and the shared space the
limit, each queue's average ``H[q]`` is within one block of
``S * WEIGHT[q] / W``.

A queue becomes a waiter when one of its first requests cannot get a block,
either because no block of its size is free in its reservation or in the part
of the shared space it may use. Waiters are kept in order of age. A waiter is
eligible while its waiting request fits the queue's caps and the request's
job is not being aborted. ``Q_CTRL.ENABLE`` and ``CTRL.QUIESCE`` play no part,
because the dispatched jobs of a paused queue run to their end (see `Pausing a
queue`_). The first waiter is the oldest eligible waiter that is under its
share, or the oldest eligible waiter when none is under its share. A waiter
that is not eligible is passed over and keeps its age. A waiter leaves when its
waiting request is granted its block, or when the request is withdrawn by an
abort of its job or a queue reset. A block granted to another row slice of the
same queue does not end the wait.

The first waiter claims the aligned region of its block size, in the shared
space, that has the fewest vectors in use. No new block is placed inside the
claim, and the first waiter takes the region once it has emptied. Outside the
claim shared space is allocated as usual, except that while an eligible waiter
that is under its share waits, a queue that is over its share takes no shared
space. Blocks of one or two vectors are taken from the top of the free space
and blocks of four or eight from the bottom. When the first waiter changes, its
claim is dropped and the new first waiter claims a region of its own. Nothing
is taken back: a queue over its share keeps its blocks until their row slices
finish. The arbiter works out eligibility, the first waiter and the claim from
registers, so each follows the change that causes it by one to three cycles.

Wait for shared space
~~~~~~~~~~~~~~~~~~~~~

The wait of the first waiter is counted from the cycle its claim is made to
the cycle its block is granted, while it stays the first waiter. It is at most

.. code-block:: text

   T = K * ((R + Rf) * Csum + 2 * Dsum) + R + Rf + P + 2 * Trt

with the terms below. Every division is rounded up.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Term
     - Meaning
   * - ``M``
     - Largest latency of the memory in cycles, for a read on ``m_gather``
       from the cycle ``ARVALID`` is raised to the first R beat, and for a
       write on ``m_mem`` from the cycle ``AWVALID`` is raised to the B
       response
   * - ``D``
     - ``8 + (M + 32) / 32``, the most cycles per beat that the return buffer
       takes to release its beats when the output writer is the limit (rows of
       one nonzero with the widest outputs, 64 writes outstanding)
   * - ``Trt``
     - ``M + 96 + RB_SLOTS * D``, the longest time from the grant of a request
       to the release of its last beat, and from the grant of the last request
       of a row slice to the free of its block
   * - ``K``
     - ``D + (M + 32) / NUM_TAGS``, the cycles per beat that the gather port
       moves at least while requests wait
   * - ``Cp``
     - ``WEIGHT * QUANTUM`` of queue p
   * - ``Lp``
     - Largest request of queue p in beats, as in the deficit limit above
   * - ``Csum``, ``Dsum``
     - Sums of ``Cp`` and of ``Cp + Lp`` over the queues with work during the
       wait
   * - ``np``
     - For each queue p with a row slice in the claim when it is made, the
       largest number of requests still to be granted (remaining nonzeros of
       the slice) of any such row slice
   * - ``R``
     - Largest over those queues of ``(4 * np * Lp + Cp + Lp) / Cp``, the
       rounds in which every row slice in the claim is granted its last
       request with the queue's four streams served in rotation
   * - ``Rf``
     - ``(5 * Lf + Cf) / Cf`` for the first waiter's queue f, the rounds in
       which it is granted once the claim has emptied
   * - ``P``
     - Sum over the queues p in the claim of ``(4 * np * Lp / (Gp - Lp + 1))
       * Trt``, where ``Gp`` is the smaller of ``CAP_BEATS`` and ``CAP_SLOTS``
       of queue p, with ``CAP_SLOTS`` taken as its slot limit while that acts
       (see `Return-buffer slots`_), at least ``Lp``. A queue with ``Gp`` of ``RB_SLOTS`` or more
       adds 0. This is the time a queue's own caps can hold its row slices

The bound assumes that the memory takes every AR, AW and W transfer in the
cycle it is offered, as the target memory does. Because a claim is held only
while its owner is the first waiter, no claim stays in force (``claim_valid``
high with one ``claim_queue``) for more than ``T + 2`` cycles. A waiter that is
not first is not covered. While it stays under its share, only older eligible
waiters that are under their share go ahead of it.

The bound is a worst case. It charges every round with the full credit and
largest request of every queue with work, and every beat with the slowest
release of the return buffer, so the waits you measure are usually far below
it.

As an example, take the reduced build with the four queues at ``WEIGHT`` 1 and
``QUANTUM`` 8, caps at their reset values and ``M`` of 384 cycles (800 ns).
Queues 1, 2 and 3 run BF16 rows of ``dim`` 32 with FP32 outputs, so ``Lp`` is 5
(2 gather beats, 5 write beats). Queue 1 holds one-vector blocks at vectors 7,
15, 23 and 31 of the shared space for rows with 200 nonzeros left. Queue 0
runs BF16 rows of ``dim`` 256, so ``L0`` is 33, and it waits for an
eight-vector block. Every aligned eight-vector region holds one vector, and the
claim holds one row slice of queue 1, so ``n1`` is 200. Then ``D`` is
``8 + 416 / 32 = 21``, ``Trt`` is ``384 + 96 + 64 * 21 = 1,824``, ``K`` is
``21 + 416 / 16 = 47``, ``Csum`` is 32, ``Dsum`` is ``41 + 3 * 13 = 80``,
``R`` is ``(4 * 200 * 5 + 13) / 8 = 502``, ``Rf`` is ``(165 + 8) / 8 = 22``
and ``P`` is 0, so

.. code-block:: text

   T = 47 * (524 * 32 + 160) + 524 + 0 + 3,648 = 799,788 cycles

Testbenches can observe the sharing state in the arbiter instance
``u_fair_arb`` of ``hgm_top``:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Signal
     - Meaning
   * - ``shared_held[q]``
     - ``H[q]`` in vectors, including grants up to the previous cycle
   * - ``claim_valid``
     - A claim is in force
   * - ``claim_queue``
     - Queue of the first waiter that holds the claim
   * - ``claim_base``, ``claim_class``
     - First vector and size class of the claimed region

Performance targets
-------------------

The targets are measured with a testbench memory whose latency is uniform
between 400 and 800 ns (192 to 384 cycles at 480 MHz, mean 600 ns), and which
reorders across IDs.

.. list-table::
   :header-rows: 1
   :widths: 6 50 44

   * - No.
     - Workload
     - Target
   * - 1
     - One queue, BF16, ``dim`` 128, aligned rows, 1 to 80 nonzeros per row,
       with jobs of 16 rows or more
     - At least 90% of gather-port cycles carry a beat
   * - 2
     - Sixteen queues at equal weight, one issuing ``dim`` 1,024 rows and
       fifteen issuing ``dim`` 32 rows. Every queue uses FP32 or BF16 tables
       with aligned rows, and its rows hold 1 to 80 nonzeros
     - Every queue's beat share is within 5% (relative) of its weight share in
       every 100,000-cycle window
   * - 3
     - One queue faulting repeatedly on bad indices among the traffic of
       target 2
     - The other queues' shares move by under 2% (relative), against their
       shares in the same traffic without faults, with the faulting queue left
       out, in 100,000-cycle windows. Their outputs stay bit-identical. Each abort completes within 2,000 cycles of the
       faulting job's last returned beat
   * - 4
     - An eight-nonzero job on an idle queue under full load from fifteen
       other queues
     - It finishes within four times its unloaded latency

At 480 MHz the gather port moves 30.7 GB/s. FP32 and 16-bit rows of three or
more beats run at full port rate when their rows hold enough nonzeros to cover
a block's round trip and their output writes (see `Gather port`_ for the
figures). INT8 rows, at 64 elements per beat, run at
half rate. Rows of one or two beats are bound by the 128 gather bursts that can
be outstanding, at about 0.43 and 0.86 beats per cycle at the target memory
(see `Gather port`_).
