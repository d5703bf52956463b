FMA lane
~~~~~~~~

Every arithmetic result of the block comes from one lane design,
``hgm_fma32``. It computes ``a * b + c`` in binary32 with a single
round-to-nearest-even, keeps subnormals on input and output, and returns the
canonical quiet NaN ``0x7FC00000`` for every NaN result. With ``op_max`` set it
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

Aligner and converter
~~~~~~~~~~~~~~~~~~~~~

``hgm_align_conv`` turns the beats of each request into vectors of 32
binary32 elements. Vector ``i`` of a slice holds elements ``32*i`` to
``32*i+31``, and lanes past ``meta.elems`` are zero. The unit keeps the last
two beats of the request in registers, so the current beat and those two form
a 192-byte window. For each beat it emits every vector whose last byte lies in
that beat, or every remaining vector on the last beat, one vector per cycle.
It cuts the vector out of the window at a 4-byte granularity from
``meta.elem_off``. A beat that ends more than one vector is held (``ready``
low) until the last of them has been emitted.

INT8 elements start after the 8-byte header. For slice 0 they follow the
header in the same burst, in the first beat or, when ``meta.hdr_off`` is 56 or
60, in the second. For a later slice they start after ``meta.hdr_beats``
header beats. The scale is taken at ``meta.hdr_off`` of the first beat, and the
bias follows it or, when ``meta.hdr_off`` is 60, is the first word of the
second beat. Both travel with every vector of the request.

Every format passes through 32 ``hgm_fma32`` lanes after widening, so all
formats have the same latency and leave in order.

.. list-table:: Conversion per format
   :header-rows: 1

   * - Format
     - Lane operation
     - Beats per vector
   * - FP32
     - ``fma(1.0, x, -0)``, which returns ``x`` exactly and makes NaN
       canonical
     - 2
   * - BF16
     - Exact widening, then as FP32
     - 1
   * - FP16
     - Exact widening with subnormals made normal, then as FP32
     - 1
   * - INT8
     - ``fma(scale, q, bias)`` with ``q`` converted exactly, one rounding
     - 0.5 (the ring is read at half rate)

A request whose elements end shortly into its last beat can end two vectors
(three for INT8) in that beat. It then takes one extra cycle.

From a beat handshake to the vector being offered takes 12 cycles: extract,
convert, ten lane stages and the output skid. The pipeline advances while the
spare entry of the two-entry output skid is free. That condition is a
register, so ``vec.ready`` has no path into the pipeline.

Beats of a job under abort (``abort.jobs[qid][job]``) are taken and
discarded. Vectors of such a job are dropped when they leave the lanes.
Vectors already in the output skid are still offered, because a valid vector
is never withdrawn, and the reduction unit drops them.
``abort.drained[DRAIN_ALIGN][q]`` is high when no beat at the input, no
pipeline stage and no skid entry belongs to an aborted job of queue ``q``.

Reduction
~~~~~~~~~

``hgm_reduce`` applies one vector per cycle to its accumulator. It holds
32 ``hgm_fma32`` lanes and an accumulator of ``ACC_VECTORS`` x 1024 bits in
``hgm_ram_1r1w``, addressed by ``meta.acc_base + vec_index``. The old value of
each element is chosen at lane stage 3.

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
aligner, the lanes advance while its spare entry is free. From the vector
handshake to the final vector being offered takes at least 11 cycles. A vector
of a job under abort is dropped at the input skid, or when it leaves the lanes
without write-back. The interlock still counts it while it is in flight.
``abort.drained[DRAIN_REDUCE][q]`` is high when neither skid and no stage holds
a vector of an aborted job of queue ``q``.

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
   * - ``align_conv``
     - 1,000 random requests over all formats, slices, start offsets and
       lengths, with bubbles, backpressure, an abort and a reset in
       mid-traffic
   * - ``reduce``
     - Interleaved chains over 64 accumulator vectors with random spacing
       down to back-to-back hits, sum, mean and max with NaN, infinities and
       signed zeros, backpressure on ``final_vec``, an abort and a reset in
       mid-traffic

The bound checkers assert the handshakes, the interlock (no older write to the
address of a reading operation between stage 3 and the lane output),
correct forwarding, chain order per accumulator address and canonical NaN
results.

``hgm_fma32`` alone was synthesized with ``syn/unit_timing.sh`` and timed at
the slow corner before placement. Its worst setup slack is +628 ps at
2.083 ns, and the worst register-to-register path (the stage 1 partial
product) has +869 ps. That run does not buffer the ``advance`` net, which
fans out to every register of the lanes. The aligner and the reduction unit
have been elaborated in Yosys at the reduced size without latches or loops,
but not synthesized or timed.
