FMA lane
~~~~~~~~

The reduction runs on 32 lanes of ``hgm_fma32``. The lane computes
``a * b + c`` in binary32 with a single round-to-nearest-even, keeps
subnormals on input and output, and returns the canonical quiet NaN
``0x7FC00000`` for every NaN result. With ``op_max`` set it
returns ``max(b, c)`` at the same latency. In that operation ``+0`` is above
``-0``, any NaN operand gives the canonical NaN, and ``a`` is ignored.

The lane is a ten-stage pipeline that moves as one when ``advance`` is
asserted and holds every register otherwise. It has no ready output, so you
stall it by holding ``advance`` low and keep the inputs of a held operation
stable. ``a``, ``b`` and ``op_max`` enter with ``in_valid``. The addend ``c``
enters three advances later, at stage 3, because it is not needed before the
alignment step. This keeps the accumulate loop short.

.. list-table:: FMA lane stages
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - Unpack ``a`` and ``b``, normalize subnormal significands with a
       leading-zero count
   * - 1
     - Four partial products of at most 16 x 16 bits, product exponent
   * - 2
     - Add the two cross products
   * - 3
     - Final 32-bit product add. ``c`` arrives, alignment shift and window
       exponent, special results (NaN, infinity, max)
   * - 4
     - Align ``c`` in a 75-bit window with a sticky bit
   * - 5
     - Low 38 bits of ``P + C`` and ``C - P``
   * - 6
     - High 37 bits, select the non-negative result and its sign
   * - 7
     - Leading-zero count, normalization amount limited at the subnormal
       boundary
   * - 8
     - Normalize, exponent, guard and sticky
   * - 9
     - Round, pack, overflow to infinity, exact zero sign

.. list-table:: FMA lane timing
   :header-rows: 1

   * - Figure
     - Advances
   * - ``a``, ``b`` to ``result``
     - 10 (``FMA_LATENCY``)
   * - ``c`` to ``result``, the accumulate loop
     - 7 (``FMA_LATENCY - FMA_ADDEND_STAGE``)

The product is kept exact (48 bits) and sits at fixed bits of the window. The
addend is shifted right relative to it. When the addend is more than 27
binades above the product, it is placed at the top of the window and the
product only acts as a sticky term, which cannot change the rounded result.
An exact zero sum is ``+0`` unless both terms are zeros of the same sign. A
product below a quarter of the smallest subnormal, added to a zero, rounds to
a zero of the product's sign.

Dequant lane
~~~~~~~~~~~~

``hgm_dequant`` computes ``fma(scale, q, bias)`` for one INT8 element ``q``
(signed two's complement) and binary32 ``scale`` and ``bias``, with a single
round-to-nearest-even. Subnormals are kept, every NaN result is
``0x7FC00000``, and infinities and NaNs of ``scale`` and ``bias`` give the
result a fused multiply-add of ``binary32(q)`` gives. The product of the
24-bit significand and the 8-bit magnitude of ``q`` is exact, so the lane
holds one small multiply, an alignment add, a normalization and a rounding.

The work on ``scale`` and ``bias`` is the same for every element of a vector.
It is done once per vector in ``hgm_dequant_prep``, whose outputs
``scale_op``, ``addend_op`` and ``norm_op`` reach the lanes at the stages that
use them. You give ``scale`` and ``bias`` to the preparation at the same
advance as ``q`` to the lanes. Both move only when ``advance`` is asserted,
like the FMA lane. A lane with ``pass`` set returns ``pass_value`` unchanged
at the same latency.

.. list-table:: Dequant lane stages
   :header-rows: 1

   * - Stage
     - Lane
     - Preparation (once per vector)
   * - 0
     - Sign and magnitude of ``q``
     - Unpack ``scale`` and ``bias``, three times the significand, alignment
       shift, window exponent and normalization limit
   * - 1
     - 24 x 8 product, special results
     - Align the bias with a sticky bit, upper part plus and minus one
   * - 2
     - Add or subtract the bias in a 60-bit window, non-negative result and
       its sign
     -
   * - 3
     - Leading-zero count, normalization limited at the subnormal boundary,
       guard and sticky
     -
   * - 4
     - Round, pack, overflow to infinity, exact zero
     -

From ``q`` to ``result`` takes 5 advances (``DQ_LATENCY``).

The product is formed from the multiples of the scale significand ``M``
that every lane shares. The preparation registers ``3M`` (``scale_triple``)
next to ``M``. A lane splits the magnitude of ``q`` into four radix-4 digits,
selects ``0``, ``M``, ``2M`` or ``3M`` for each, and adds the four rows with
two carry-save levels and one carry-propagate adder, so a lane adds four rows
where a plain 24 x 8 multiplier adds eight.

The window holds, from bit 0, a sticky bit, two spare bits, the 31-bit
product and a two-bit gap below the 24-bit bias field at the top. The bias is
shifted right from the top. When it is more than 33 binades above the
product LSB, it stays at the top and the product only acts as a sticky term.
Because the product fills only the low 34 bits, the upper 26 bits of the sum
are the bias bits plus a carry, less a borrow, or zero. The preparation
computes those bits plus and minus one once per vector, so a lane needs only
two 34-bit adders.

A zero product (``scale`` or ``q`` zero) returns ``bias``, or, when ``bias``
is a zero too, ``-0`` only if both zeros are negative. An exact cancellation
gives ``+0``. Special results and pass-through values ride in the datapath
registers with a one-bit flag, so a lane carries no separate 32-bit value
through its stages.

Aligner and converter
~~~~~~~~~~~~~~~~~~~~~

``hgm_align_conv`` turns the beats of each request into vectors of 32
binary32 elements. Vector ``i`` of a slice holds elements ``32*i`` to
``32*i+31``, and lanes past ``meta.elems`` are zero. A beat first enters a
one-entry input register, so the vector selection and the realignment start
from flops and ``beat.ready`` does not depend on ``beat.info``. The register
is reloaded in the cycle its beat is consumed, so it costs no throughput.
The unit keeps the last two beats of the request in registers, so the
registered beat and those two form a 192-byte window. For each beat it emits
every vector whose last byte lies in that beat, or every remaining vector on
the last beat, one vector per cycle. It cuts the vector out of the window at
a 4-byte granularity from ``meta.elem_off``. A beat that ends more than one
vector is held until the last of them has been emitted.

The window and the cut are built as four instances of ``hgm_realign``. Slice
``s`` holds bits ``8s`` to ``8s+7`` of every 32-bit word of the input register,
the two older beats and the cut vector, with the shifter between them, because
a 4-byte shift never moves a bit to another byte position of its word. The
start word and the load, shift and extract enables are worked out once in the
unit and sent to all four slices.

INT8 elements start after the 8-byte header. For slice 0 they follow the
header in the same burst, in the first beat or, when ``meta.hdr_off`` is 56 or
60, in the second. For a later slice they start after ``meta.hdr_beats``
header beats. The scale is taken at ``meta.hdr_off`` of the first beat, and the
bias follows it or, when ``meta.hdr_off`` is 60, is the first word of the
second beat. Both travel with every vector of the request.

The extract stage is followed by 32 dequant lanes and one scale preparation.
INT8 vectors use them for ``fma(scale, q, bias)``. FP32, BF16 and FP16
elements are widened in the cycle after extraction, which is exact and needs
no arithmetic, and pass the lanes with ``pass`` set. Every format therefore
has the same latency, and vectors leave in order.

.. list-table:: Conversion per format
   :header-rows: 1

   * - Format
     - Conversion
     - Beats per vector
   * - FP32
     - Passed through, NaN made canonical
     - 2
   * - BF16
     - Exact widening, NaN made canonical
     - 1
   * - FP16
     - Exact widening with subnormals made normal, NaN made canonical
     - 1
   * - INT8
     - ``fma(scale, q, bias)`` in a dequant lane, one rounding
     - 0.5 (the ring is read at half rate)

A request whose elements end shortly into its last beat can end two vectors
(three for INT8) in that beat. It then takes one extra cycle.

A vector is offered at least 7 cycles after the handshake of its beat: extract,
five lane stages and the output skid. The pipeline advances while the spare
entry of the two-entry output skid is free. That condition is a register, so
``vec.ready`` has no path into the pipeline. The skid keeps one copy of that
register per lane and one for the extract stage and the preparation, so that
no single net drives every pipeline register. The copies carry a ``keep``
attribute, because synthesis would otherwise merge them into one flop.

A skid entry in front of the input register holds a beat that arrives while
the input register cannot take it. ``beat.ready`` is high while that entry is
empty, so it comes from a flop and depends neither on ``beat.valid`` nor on the
abort. The entry is emptied into the input register as soon as the register
frees, which keeps one beat per cycle.

Beats of a job under abort (``abort.jobs[qid][job]``) are taken like any other
and discarded from the input register. Vectors of such a job are dropped when
they leave the lanes. Vectors already in the output skid are still offered,
because a valid vector is never withdrawn, and the reduction unit drops them.
``abort.drained[DRAIN_ALIGN][q]`` is a register, high after reset. Every cycle
it is loaded with whether no beat at the input, in the input skid entry or in
the input register, no pipeline stage and no output skid entry belongs to an
aborted job of queue ``q``. It therefore reports the previous cycle.

Reduction
~~~~~~~~~

``hgm_reduce`` applies one vector per cycle to its accumulator. It holds
32 ``hgm_fma32`` lanes and an accumulator of ``ACC_VECTORS`` x 1024 bits,
addressed by ``meta.acc_base + vec_index``. The old value of each element is
chosen at lane stage 3.

The lanes are built as four instances of ``hgm_reduce_group``, each with 8
lanes, their 256 bits of the accumulator in its own ``hgm_ram_1r1w``, their
forwarding register, the old-value select and their 256 bits of the data of
both skids. ``hgm_reduce`` itself keeps the control pipeline, the interlock,
the vector info of both skids and the drain report, and sends the same
addresses, enables and selects to all four groups. The groups are equal, so
the layout places one laid-out group four times.

.. list-table:: Old value and operation
   :header-rows: 1

   * - Request
     - Old value
     - Lane operation
   * - ``first``, sum or mean
     - ``+0``
     - ``fma(weight, x, old)``
   * - ``first``, max
     - ``-Inf``, so the result is ``x`` with NaN made canonical
     - ``max(old, x)``
   * - Not ``first``
     - Forwarded result or RAM read
     - as above for the mode

The RAM sees at most one read and one write per cycle. The read is issued
when the operation is at stage 2, so the data arrives at stage 3. While the
pipeline is stalled the address of the waiting operation is read again, so
the read data never has to be held. A result is written back when it leaves
stage 10, unless the request is ``last``. Results of ``last`` requests go to
``final_vec`` instead and are not written back.

Interlock and forwarding
^^^^^^^^^^^^^^^^^^^^^^^^

A result written back as it leaves the lanes can be read by an operation that
reaches stage 3 two advances later. An operation that reaches stage 3 sooner
takes the value by forwarding: from the lane outputs when the older operation
is seven stages ahead, and from a register holding the previous lane outputs
when it is eight stages ahead. An operation that is not ``first`` does not
enter while a write to its address is at stages 1 to 6. Hits on one address
at least 7 cycles apart therefore run at one vector per cycle, and closer hits
wait until the distance is 7. Every operation thus reads the result of the
previous operation on its address, whatever the spacing, and the results never
depend on it.

Output, abort and drain
^^^^^^^^^^^^^^^^^^^^^^^

Final vectors leave in input order through a two-entry skid. As in the
aligner, the lanes advance while its spare entry is free. The skid keeps one
copy of that register per FMA lane, one for the control pipeline and one for
the forwarding register, and the input acceptance and accumulator read use
the original. From the vector
handshake to the final vector being offered takes at least 11 cycles. A vector
of a job under abort is dropped at the input skid, or when it leaves the lanes
without write-back. The interlock still counts it while it is in flight.
``abort.drained[DRAIN_REDUCE][q]`` is a register. It is high in a cycle when,
in the cycle before, neither skid and no stage held a vector of an aborted job
of queue ``q``. It is high after reset. The register keeps ``abort.jobs`` off
every output path, and the fault manager waits long enough after a change of
``abort.jobs`` for the one cycle of lag.

Throughput
~~~~~~~~~~

.. list-table:: Peak rates
   :header-rows: 1

   * - Format
     - Beats per cycle
     - Vectors per cycle
   * - FP32
     - 1
     - 0.5
   * - BF16, FP16
     - 1
     - 1
   * - INT8
     - 0.5
     - 1

The reduction adds no limit of its own as long as hits on one accumulator
address are at least 7 cycles apart and ``final_vec`` is taken.

Verification
~~~~~~~~~~~~

Each unit has a testbench in ``dv/unit``, run with ``make unit-<name>``. The
expected values come from softfloat (fused multiply-add, applied in chain
order), ml-dtypes and NumPy, never from the design.

.. list-table:: Unit tests
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``fma32``
     - About 63,000 directed vectors (special operands crossed, ties,
       overflow and underflow at the rounding boundary, exact cancellation)
       and 1,000,000 random vectors over exponent ranges, including near
       cancellation and subnormals, with random bubbles and stalls and a
       reset in mid-traffic
   * - ``dequant``
     - The preparation and 32 lanes. Every ``q`` from -128 to 127 against
       900 crossed pairs of special ``scale`` and ``bias`` values (zeros of
       both signs, subnormals, infinities, quiet and signaling NaNs, values
       near the largest normal) and 1,500 random pairs aimed at alignment
       past the window, exact and near cancellation, ties, overflow and the
       subnormal boundary, 614,400 results in all. 400 pass-through vectors
       are mixed in. Random bubbles and stalls and a reset in mid-traffic
   * - ``align_conv``
     - 1,000 random requests over all formats, slices, start offsets and
       lengths, with bubbles, backpressure, a reset in mid-traffic and an
       abort that begins just after a vector of the job leaves in
       mid-request
   * - ``reduce``
     - Interleaved chains over 64 accumulator vectors with random spacing
       down to back-to-back hits, sum, mean and max with NaN, infinities and
       signed zeros, backpressure on ``final_vec``, an abort and a reset in
       mid-traffic

The bound checkers assert the handshakes, the interlock (no older write to the
address of a reading operation between stage 3 and the lane output),
correct forwarding, chain order per accumulator address, canonical NaN
results, unchanged pass-through values in the dequant lanes and equal stall
copies. The reduction checker also asserts that its drain report equals the
held state of exactly one cycle before.

Synthesis and timing
~~~~~~~~~~~~~~~~~~~~

The units were synthesized one at a time with ``syn/unit_timing.sh`` at the
full size and timed at the slow corner before placement, at 2,083 ps, on data
pins only (``rst_n`` is left out until it is buffered). High-fanout nets are
buffered by ``repair_design`` first, as the floorplan step does. In the
reduction unit the FMA lanes are black boxes in synthesis and their own
netlist is stitched in for timing, so its cell count is the unit's own cells
plus 32 times those of ``hgm_fma32``. The aligner and converter is timed the
same way with its 32 ``hgm_dequant`` lanes, after a run of ``hgm_dequant`` on
its own. Its ports have the unit port budgets of Hingham-SpMM Architecture,
Layout.

.. list-table:: Cells and worst setup slack before placement
   :header-rows: 1

   * - Unit
     - Cells
     - Worst slack
     - Worst path
   * - ``hgm_fma32``
     - 11,092
     - +628 ps
     - ``addend`` input to the stage 3 window exponent
   * - ``hgm_dequant``
     - 3,333
     - +391 ps
     - ``addend_op`` input to the stage 3 window
   * - ``hgm_align_conv``
     - 159,799
     - +350 ps
     - Output skid valid flop to ``vec.valid``
   * - ``hgm_reduce``
     - 392,624
     - +306.8 ps
     - Output skid valid register to ``final_vec.valid``

In the aligner, the worst internal path has +628 ps, from the addend operand
of the scale preparation to the window of a dequant lane. Each bit of the scale significand and of
``scale_triple`` drives 128 row selects, and synthesis buffers it as a chain.
The 32 dequant lanes are about two thirds of the aligner, as the table below
shows. The lane count is set by the rate of one INT8 vector per cycle, so it
cannot be lowered. The stall register copies are kept in both netlists (33 in
the aligner, 34 in the reduction unit). None of these figures includes placement
or wires, so the high-fanout nets (the stall copies, the shared scale operands
and ``clk``) must be checked again after placement.

The aligner holds no state per queue, job slot, tag or slot apart from the
abort table it reads, so its size hardly follows the build parameters. The
reduced layout flow places the dequant lanes as macros, which is why the
aligner counts only about a third of its full cells there. A run of
``syn/unit_timing.sh hgm_align_conv rtl/dp.f`` with ``SYNTH_HIERARCHICAL=1``
keeps every module and gives the split below in ASAP7 cells. The split was
taken before the input skid entry was added, which adds a 512-bit beat with its
``meta_t`` and index, and the select in front of the input register, to the
aligner's own cells.

.. list-table:: ``hgm_align_conv`` by module, hierarchy kept
   :header-rows: 1

   * - Module
     - Cells
     - Area (um2)
   * - 32 dequant lanes (``hgm_dequant``)
     - 107,620
     - 12,847
   * - Extraction, widening and control (``hgm_align_conv`` itself)
     - 38,232
     - 4,612
   * - Output skid (``hgm_dp_skid``)
     - 9,808
     - 1,639
   * - Scale preparation (``hgm_dequant_prep``)
     - 1,810
     - 243
   * - Whole unit
     - 157,470
     - 19,341

Most of the aligner's own cells are the word shifter that cuts a 128-byte
FP32 vector at any 4-byte offset out of the 192-byte window, and the
registers of the three beats. Both are set by one FP32 vector every two beats
at any row alignment. The output skid holds the vector that is in flight when
``vec.ready`` falls, which keeps ``vec.ready`` off the pipeline enables. The
extraction register is kept, although feeding the extracted vector into the
lanes directly would save about 1,100 flops, because the earlier arrival of
every vector lengthened the worst target 4 latency in the target runs.
