Layout
======

We lay out Ibarra-MVDR unit by unit with the stock OpenROAD flow on ASAP7,
from synthesis through detailed routing and the flow's final report, against
the same clock of 2,083 ps (480 MHz) and the same port budgets as synthesis.
The whole block is about 5.6 million cells, far past what one run can place
and route on a build host, so only units of up to about 60,000 cells are laid
out.

Running
-------

``make pnr UNIT=<unit>`` (for example ``make pnr UNIT=ib_ctrl``) empties
``build/pnr/<unit>``, runs the flow's ``finish`` target there and then prints
the unit's figures with ``syn/pnr_report.py``. ``make pnr-report UNIT=<unit>``
prints them again. The script fails on a missing report, metric or section, on
a line it cannot read, on negative setup or hold slack after routing, and on a
router DRC violation. Antenna violations are printed but do not fail it.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``syn/config.mk``
     - Flow settings, shared with ``make synth``. The layout part sets the
       default utilization and placement density.
   * - ``syn/ib_top.sdc``
     - Clock, port delays and exceptions.
   * - ``syn/pnr.mk``
     - ``pnr`` and ``pnr-report`` targets and the per-unit floorplan settings.
   * - ``syn/pnr_report.py``
     - Figures of one or more units from the flow's reports.

Set-up
------

Synthesis is the same as for ``make synth`` (slang frontend, ``-noabc``, RAM
macros under ``IB_ASAP7_MACROS``), but the unit is never cut into black boxes.
Timing is analysed at two corners: WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V,
25 C), with RVT cells. The memory macros have one Liberty view, used at both
corners. The core is sized for 40% utilization and placed at a density of
0.60 unless ``syn/pnr.mk`` sets another value for the unit
(``PNR_UTIL_<unit>``, ``PNR_DENSITY_<unit>``). The flow places the RAM macros
itself, each with a halo of 2 um on every side (``MACRO_PLACE_HALO = 2 2``).
Each run uses four threads so that two runs can share the host.

The port budgets are those of ``doc/synthesis.rst``. Once the clock is
propagated, every flop sits at the end of the clock tree while an input
delay is still counted from the clock port. Before this was changed, the
first run of ``ib_axw`` showed hold violations of up to 150 ps on nearly every
input and stopped in clock tree synthesis when the hold repair reached its
buffer limit. The port delays are therefore given relative to the clock at
one of the unit's flops (``-reference_pin``), because the flop on the other
side of a port hangs on the same balanced tree. This moves the launch of an
input and the capture of an output by the same insertion delay as the flops
inside the unit, for minimum and maximum delays alike. With an ideal clock
it changes nothing, so the synthesis figures stand. At the chip ports it
assumes that the SoC balances its register slices with our tree.

Reset
~~~~~

``rst_n`` of a unit is driven by the reset synchronizer in ``ib_top``, so
it is a flop output like any other input between units and gets the same
budgets. A layout run sets ``IB_TIME_RESET``, and the SDC then times
recovery and removal at every asynchronous set and reset pin. The flow
buffers the reset nets in ``repair_design`` after global placement, before
the first timing repair after clock tree synthesis, so those checks see a
real reset tree. ``make synth`` has no placement and still cuts the reset
paths. At ``ib_top`` the chip's ``rst_n`` is read only by the synchronizer
and stays a false path.

Results
-------

The flow reports each timing figure as the worst over both corners, so a
setup figure is at most the slow-corner one and a hold figure at most the
fast-corner one. The corner that holds the worst path is given with each
figure. Cells are standard cells after routing, before fill, including tap
cells and the hold and clock buffers. Area is the instance area, macros
included.
