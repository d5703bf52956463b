Layout
------

The reduced build is laid out unit by unit. With its 32 FMA lanes it is several
times the size that one layout run can hold on a build machine (about 60,000
cells take 18 GB on ASAP7), so ``make pnr`` takes every unit of ``hgm_top``
through the OpenROAD flow on its own, from the one ``syn/config.mk`` and
``syn/constraint.sdc``. The units are not assembled into a top-level layout.

You start it with ``make pnr``. It runs these steps:

#. The reduced top is synthesized once with its hierarchy kept and the two
   lanes (``hgm_fma32`` and ``hgm_dequant``) as black boxes. The nets between
   the units are cut in this netlist, because an interface signal that several
   units drive in part (``fault.valid``, for example) fails the flow's
   multiple-driver check once each unit ties its undriven bits.
#. Each lane is laid out once from its RTL, and the flow writes its abstract (a
   LEF view and a timing model at each corner).
#. Each unit is cut out of the top netlist with the modules below it and laid
   out. ``hgm_reduce`` places its 32 FMA lanes and ``hgm_align_conv`` its 32
   dequantization lanes as macros from those abstracts.
#. ``syn/check_pnr.sh`` reads back every routed run and prints one results row
   per run.

Taking the units from the top netlist keeps their ports at the widths of the
reduced build. A unit synthesized alone would get its interface ports at the
full-build default of 16 queues.

Every run is constrained by the same SDC, so a unit's ports carry the budget of
the block's own ports: 30% of the period as maximum input and output delay and
20 ps as minimum. Paths between two units are therefore checked as two halves
against this split, not end to end. Note that input delays start at the ideal
clock edge while the flops that capture them see the propagated clock, so an
input that feeds a flop directly needs hold buffers worth the whole insertion
delay of the unit's clock tree. In these runs the insertion delay is 80 to
130 ps at the fast corner and 160 to 220 ps at the slow corner.

Runs
~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Run
     - Contents
   * - ``hgm_fma32``
     - One FMA lane, placed 32 times in ``hgm_reduce``
   * - ``hgm_dequant``
     - One dequantization lane, placed 32 times in ``hgm_align_conv``
   * - ``hgm_reduce``
     - Accumulator, skids and interlock, with 16 ``fakeregfile_64x64`` macros
       and the 32 lane macros
   * - ``hgm_align_conv``
     - Aligner, widening and dequantization preparation, with the 32 lane
       macros
   * - Each other unit
     - The unit with every module below it

A unit with many ports and few cells gets its die from the pin count, because
each pin takes about 0.1 um of die edge. Its core utilization is lowered in the
unit's block of ``syn/config.mk``.

Checks
~~~~~~

A run passes when every signal net is routed, the router reports no DRC
violation, and the worst setup and hold slack at both the slow (``WC``) and the
fast (``BC``) corner is zero or more, with the parasitics extracted from the
routed design. A run that was not laid out, or whose report is missing, fails.
``make pnr`` refuses a run above 60,000 cells (``HGM_PNR_CELL_LIMIT``).

You can lay out a subset with ``HGM_PNR_RUNS``, for example
``make pnr HGM_PNR_RUNS="hgm_fma32 hgm_reduce"``. A unit that places a lane needs
the lane's run, either in the same call or from an earlier one.
