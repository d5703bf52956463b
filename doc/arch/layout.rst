Layout
------

The reduced build is laid out unit by unit. With its 32 FMA lanes it is several
times the size that one layout run can hold on a build machine (about 60,000
cells take 18 GB on ASAP7), so ``make pnr`` takes every unit of ``hgm_top``
through the OpenROAD flow on its own, from the one ``syn/config.mk`` and
``syn/constraint.sdc``. The units are not assembled into a top-level layout.

You start it with ``make pnr``. It runs these steps:

#. The reduced top is synthesized once with its hierarchy kept and the three
   lanes (``hgm_fma32``, ``hgm_dequant`` and ``hgm_out_fmul``) as black boxes.
   The nets between the units are cut in this netlist, because an interface
   signal that several units drive in part (``fault.valid``, for example) fails
   the flow's multiple-driver check once each unit ties its undriven bits.
#. Each lane is laid out once from its RTL, and the flow writes its abstract (a
   LEF view and a timing model at each corner).
#. Each unit is cut out of the top netlist with the modules below it
   (``syn/pnr_netlist.py``) and laid out. A unit places its lanes as macros
   from their abstracts. A unit over the cell limit is split into parts first,
   as described below.
#. ``syn/check_pnr.sh`` reads back every routed run and prints one results row
   per run.

Taking the units from the top netlist keeps their ports at the widths of the
reduced build. A unit synthesized alone would get its interface ports at the
full-build default of 16 queues.

Port constraints
~~~~~~~~~~~~~~~~

Every run is constrained by the same SDC, so a unit's ports carry the budget of
the block's own ports: 30% of the period as maximum input and output delay and
20 ps as minimum. Paths between two units are therefore checked as two halves
against this split, not end to end.

The port delays are taken from the clock at one flop of the unit
(``-reference_pin`` in the SDC), which stands for the flops of the neighbouring
unit once the top-level clock tree balances the units. An input that feeds a
flop directly therefore needs hold buffers only for the skew inside the unit's
own tree, not for its whole insertion delay (190 to 260 ps at the slow corner
in ``hgm_fault_mgr`` and ``hgm_mem_port``). Before clock-tree synthesis the clock is ideal and the
reference flop sees it at the edge, so placement and the unit timing of
``syn/unit_timing.sh`` and ``make synth`` see the same delays as from the clock
edge. Note that the model holds only if the top-level tree delivers the clock to
every unit's flops at the same time, to within the 20 ps minimum delay.

Macros and the power grid
~~~~~~~~~~~~~~~~~~~~~~~~~

A run whose abstract is placed by another run (a lane or a part) routes only up
to M6, because its abstract blocks every layer that it uses. A run that places
such macros takes its power grid from ``syn/pdn_macros.tcl``. It is the
platform's grid with M7 straps added, and the M7 straps cross the macros and
connect to their M6 power pins. The register-file macros keep the platform's
connection from M4 to M5.

Split units
~~~~~~~~~~~

A unit above the cell limit (``HGM_PNR_CELL_LIMIT``, 60,000 cells) is laid out
as several runs:

* Direct children that hold no lane and are equal as elaborated (same module
  and parameters) form a set, and every set with at least ``HGM_PNR_PART_MIN``
  cells in all (4,000 by default) is a part with one run. Its abstract is placed
  once per instance. Equal instances are compared before synthesis, because
  synthesis can give them slightly different cell counts (981 and 987 cells
  for two stream lanes of ``hgm_csr_stream``).
* The glue run, ``<unit>_glue``, holds the unit's own logic, its small
  children and every child that places lanes, with the parts and the lanes as
  macros.

A part is named after the unit and its module (``hgm_out_writer_out_jobs``, for
example), or after its instance when two parts share a module. The parts are
laid out before the glue, and the glue run needs the abstract of every part. A
part that is still over the limit is not split again, and the run is refused.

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
   * - ``hgm_out_fmul``
     - One output scale multiplier, placed 8 times in the glue run of
       ``hgm_out_writer``
   * - ``hgm_reduce``
     - Accumulator, skids and interlock, with 16 ``fakeregfile_64x64`` macros
       and the 32 lane macros
   * - ``hgm_align_conv``
     - Aligner, widening and dequantization preparation, with the 32 lane
       macros
   * - Parts and glue of a split unit
     - As described under split units
   * - Each other unit
     - The unit with every module below it

A unit with many ports and few cells gets its die from the pin count, because
each pin takes about 0.1 um of die edge. Its core utilization is lowered in the
unit's block of ``syn/config.mk``.
Such a die is slow to route for its size. ``hgm_fault_mgr``, at 8% utilization,
took about two hours and 7 GB for 8,740 cells, most of it in detailed routing.

The pin placer packs pins at its minimum pitch of two tracks beside the cells
that they connect to. On a die that is too small for its pins, detailed routing
stops converging after a few passes (``hgm_mem_port`` stalled at 720 violations
at 40%). At 25% the violations of ``hgm_mem_port`` still lay within about 15 um
of the edge, but they fell to 0 in four passes.

A part that holds a register file needs a core at least as tall as the macro
and its halo. The segment store part of ``hgm_csr_stream`` (1,327 cells and one
64x64 register file, 28 um tall) stopped in macro placement at 40%, where its
core was 31 um, and is laid out at 30%.

Checks
~~~~~~

A run passes when every signal net is routed, the router reports no DRC
violation, and the worst setup and hold slack at both the slow (``WC``) and the
fast (``BC``) corner is zero or more, with the parasitics extracted from the
routed design. A run that was not laid out, or whose report is missing, fails.
Hold is repaired to 10 ps past zero (``HOLD_SLACK_MARGIN``) in every run.
With a margin of zero, ``hgm_fault_mgr`` ended at -0.1 ps of hold slack at the
slow corner, because the parasitics of the routed design differ slightly from
the estimate that the repair used. With the margin it ended at +12.5 ps.
The router also writes its violations after every pass
(``5_route_drc.rpt-N.rpt`` among the run's reports), so a run that is stopped
early still shows where they lie.

You can lay out a subset with ``HGM_PNR_RUNS``, for example
``make pnr HGM_PNR_RUNS="hgm_fma32 hgm_reduce"``. A unit that places a lane needs
the lane's run, either in the same call or from an earlier one. A run whose
netlist and settings are unchanged resumes from the steps that it has finished.

The reduced top is synthesized again whenever a call selects a unit that the
last synthesis did not keep. To lay out several units in separate calls from one
synthesis, name them all in ``HGM_PNR_KEEP`` on the first call, for example
``make pnr HGM_PNR_RUNS=hgm_fault_mgr HGM_PNR_KEEP="hgm_fault_mgr hgm_mem_port"``.
