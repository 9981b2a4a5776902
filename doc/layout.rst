Layout
======

We lay out Ibarra-MVDR unit by unit with the stock OpenROAD flow on ASAP7,
from synthesis through detailed routing and the flow's final report, against
the same clock of 2,083 ps (480 MHz) and the same port budgets as synthesis.
The whole block is about 5.6 million cells, far past what one run can place
and route on a build host, so only units of up to about 60,000 cells are laid
out whole. The larger units are laid out through their parts (see Parts of
the large units).

Running
-------

``make pnr`` lays out every run listed in ``syn/pnr.mk`` one after the
other: the units of up to about 60,000 cells whole (``PNR_WHOLE``, with
``ib_rst_sync``, the only logic of ``ib_top`` outside its units) and the parts
of the larger ones (``PNR_PARTS``). Each run empties ``build/pnr/<unit>`` and
runs the flow's ``finish`` target there, and every run is tried even when one
fails. ``syn/pnr_report.py`` then prints the figures of every run and fails on
a missing report, metric or section, on a line it cannot read, on negative
setup or hold slack after routing, on a router DRC violation, and on every
unit or level of ``PNR_UNLAID``, which have no layout run yet.
``make pnr UNIT=<unit>`` (for example ``make pnr UNIT=ib_ctrl``) lays out one
run and reports it alone, and ``make pnr-report UNIT=<unit>`` prints its
figures again. The flow itself stops on a net it could not route.
Antenna violations are printed but do not fail it.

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
     - ``pnr`` and ``pnr-report`` targets, with room for per-unit floorplan
       settings.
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

The flow repairs hold after clock tree synthesis and again after global
routing. We ask it for 20 ps of hold slack rather than zero
(``HOLD_SLACK_MARGIN``), because detailed routing can still move a path by a
few ps, and the inputs into a register file sit close to zero once the
repair stops. This only adds buffers and eases no check.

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

``rst_n`` of a unit is driven by the reset synchronizer in ``ib_top`` through
a buffer tree across the block, so it gets the block-wide budgets of
``doc/synthesis.rst`` (1,450 ps input maximum). A layout run sets ``IB_TIME_RESET``, and the SDC then times
recovery and removal at every asynchronous set and reset pin. The flow
buffers the reset nets in ``repair_design`` after global placement, before
the first timing repair after clock tree synthesis, so those checks see a
real reset tree. ``make synth`` has no placement and still cuts the reset
paths. At ``ib_top`` the chip's ``rst_n`` is read only by the synchronizer
and stays a false path.

Results
-------

The figures after clock tree synthesis come from the flow's report of that
step, with wires estimated from the placement. The routed figures come from
its final report, which times the detailed routes with parasitics extracted
by OpenRCX. The flow reports each timing figure as the worst over both
corners, so a setup figure is at most the slow-corner one and a hold figure
at most the fast-corner one. The corner of the worst path is given with each
figure. Cells are the standard cells after routing without fill, so tap
cells, tie cells (one for every tied pin) and the clock, hold and repair
buffers are counted, which is why the counts exceed those of synthesis.
Area is the instance area including the macros, and utilization is that area
over the core area.

Every row was run with ``make pnr UNIT=<unit>`` on a clean copy of the tree
at the commit given. Slack and TNS are in ps, WNS first. Rows at ``0aa5a50``
and later were run with the present port budgets, route allowances, driving cells and
loads (``doc/synthesis.rst``). The other rows are from the earlier
constraints, which had no route allowance, driving cell or load and held a
unit output only to 10 ps, and have not been run again.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Area (um2)
     - Utilization
     - Setup after CTS
     - Hold after CTS
     - Setup routed
     - Hold routed
     - DRC
     - Antenna
     - Tree
   * - ``ib_axw``
     - 3,013
     - 3
     - 662
     - 44.1%
     - 103 / 0 (WC)
     - 23 / 0 (BC)
     - 102 / 0 (WC)
     - 16 / 0 (BC)
     - 0
     - 0
     - 2026-12-23, ``0aa5a50``
   * - ``ib_ctrl``
     - 10,115
     - 0
     - 1,265
     - 46.0%
     - 7 / 0 (WC)
     - 21 / 0 (WC)
     - 8 / 0 (WC)
     - 23 / 0 (WC)
     - 0
     - 0
     - 2026-12-24, ``6e4d7b0``
   * - ``ib_ingress``
     - 8,751
     - 0
     - 1,190
     - 42.7%
     - 40 / 0 (WC)
     - 29 / 0 (BC)
     - 32 / 0 (WC)
     - 29 / 0 (BC)
     - 0
     - 0
     - 2027-01-04, ``9c26260``
   * - ``ib_egress``
     - 11,045
     - 4
     - 2,338
     - 43.0%
     - 51 / 0 (WC)
     - 21 / 0 (BC)
     - 50 / 0 (WC)
     - 8 / 0 (BC)
     - 0
     - 0
     - 2026-12-23, ``0aa5a50``
   * - ``ib_scn``
     - 8,666
     - 2
     - 1,732
     - 41.8%
     - 14 / 0 (WC)
     - 20 / 0 (BC)
     - 25 / 0 (WC)
     - 9 / 0 (BC)
     - 0
     - 0
     - 2026-12-23, ``2c45fe1``
   * - ``ib_dmp``
     - 11,436
     - 0
     - 1,496
     - 45.2%
     - 182 / 0 (WC)
     - 20 / 0 (WC)
     - 175 / 0 (WC)
     - 21 / 0 (WC)
     - 0
     - 0
     - 2026-12-23, ``0aa5a50``
   * - ``ib_wst``
     - 30,482
     - 32
     - 11,622
     - 37.1%
     - 130 / 0 (WC)
     - 20 / 0 (BC)
     - 165 / 0 (WC)
     - 15 / 0 (BC)
     - 0
     - 0
     - 2026-12-23, ``c4e2747``
   * - ``ib_stg``
     - 57,070
     - 12
     - 10,594
     - 41.0%
     - 220 / 0 (WC)
     - 20 / 0 (BC)
     - 207 / 0 (WC)
     - 32 / 0 (BC)
     - 0
     - 0
     - 2026-12-24, ``6244bd0``
   * - ``ib_trn``
     - 60,736
     - 26
     - 14,157
     - 41.6%
     - -32 / -483 (WC)
     - 20 / 0 (BC)
     - -33 / -319 (WC)
     - 34 / 0 (BC)
     - 0
     - 0
     - 2026-12-24, ``c2558f4``

   * - ``ib_ctn``
     - 18,652
     - 20
     - 7,220
     - 37.5%
     - 194 / 0 (WC)
     - 20 / 0 (BC)
     - 197 / 0 (WC)
     - 22 / 0 (BC)
     - 0
     - 0
     - 2026-12-23, ``2c45fe1``

``ib_ctrl`` with the late commit acks and the EPS check closes with 8 ps of
setup at WC. The job take into ``ctrl_trn_take``, the datapath hold and the
job clear leave from flops, and the worst path is the flop of ``ctrl_mode``
that drives the block-wide output, against the 200 ps that the block-wide
budget gives a driver. The run took 25 minutes beside other layouts and a CI
run. ``ib_axw`` closes in 11 minutes with 102 ps of setup, down from
505 ps under the earlier constraints, because its worst path now runs from
``ctrl_axw_clear`` at the block-wide budget into the credit counter
(``credit_q``). Its worst hold paths are the reset removal of
``plan_addr_q`` and the inputs of the register file. ``ib_egress`` closes in
34 minutes with the router at 6.3 GB. Its setup slack fell from 563 to
50 ps, because ``ctrl_mode`` now arrives at the block-wide 1,450 ps, and
its worst path runs from ``ctrl_mode`` into the flag RAM of lane 0, which
is built from flops. Its worst hold paths are the inputs of the lane macros.
``ib_dmp`` closes in 30 minutes with the router at 4.3 GB. Its setup slack
fell from 311 to 175 ps, and its worst path now runs from the read pointer
of the scan queue to ``job_axw_data``, an output under the 733 ps driver
budget.

``ib_ingress``, whose lane limit and search depth follow N alone, closes in
18 minutes with 32 ps of setup and 29 ps of hold, the router at 3.8 GB. Its
worst path runs from ``ctrl_dp_hold`` at the block-wide budget through the
column release into the output data register. ``ib_scn`` closes in 24
minutes with 25 ps, from ``ctrl_job_clear`` at the block-wide budget into
``pending_q``. Its hold slack is 9 ps at BC.

``ib_wst`` has 32 register-file macros. With the default floorplan (43%
utilization) its first run under the present budgets routed with no DRC but
failed setup by 88 ps and hold by 65 ps on one path, because the router took
the clock to one macro the long way (387 ps of wire and 920 ps of slew at
``rclk``). With the channels of ``ib_ctn`` (``syn/pnr.mk``) it closes with
165 ps of setup and 15 ps of hold. Its detailed routing was killed once by
the host's memory limit while a CI run shared the host, and was resumed from
global routing (``make pnr-resume UNIT=ib_wst``). It took 20 minutes, with the
router at 13.6 GB.

``ib_stg`` closes under the present budgets with 207 ps of setup, down from
326 ps under the earlier constraints. Its worst path runs from the solver's
request (``slv_stg_req``) into the address of a delay table macro. The run
took 1 hour 37 minutes beside other layouts, and the detailed router peaked
at 18.2 GB. ``ib_trn`` does not close under the present budgets. Its first run
(``6244bd0``) stopped in clock tree synthesis, because the detailed placement
found no site for three clock buffers near its 26 macros. With a placement
density of 0.50 (``syn/pnr.mk``) the second run routes with no DRC and 34 ps
of hold but misses setup by 33 ps (TNS -319 ps) at WC. The failing paths run
from the generation tag of ``cal_ctn_blk``, at the unit budget of 983 ps,
through the mode select and the compare of the frame count with the update
period into ``since_q``, about 1,100 ps of logic. Under the earlier
constraints, with 833 ps on that input, it closed with 29 ps. The run took 1
hour 4 minutes, with the detailed router at 19.7 GB.

``ib_ctn`` closes under the present budgets with 197 ps of setup, down from
574 ps under the earlier constraints. Every signal pin of a register-file
macro sits on the macro's left edge, 210 pins in 34 um of M4, and the ring of
``ib_ctn`` is 20 such macros read through a 4:1 row multiplexer. With the
default floorplan the pins of neighbouring macros shared a 4 um channel and
the router did not converge, so each macro gets a channel of 5 um on either
side (``MACRO_PLACE_HALO = 5 2``), the core is sized for 35% utilization and
placed at a density of 0.50 (``syn/pnr.mk``). A larger core with wider
channels made the router grow to 11 GB at a fifth of its first pass, because
its memory grows with the die area. The run took 45 minutes on a loaded host,
with detailed routing at 35 minutes and 8.7 GB at its peak. The cell count is
twice that of synthesis because of the tap cells and timing repair buffers.

Units not laid out
------------------

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells (synthesis)
     - Reason
   * - ``ib_sgr`` (without PEs)
     - 37,863
     - Over about 60,000 cells, so it is laid out by parts.
   * - ``ib_sgr_pe`` (one of 16)
     - 107,837
     - Over about 60,000 cells, so it is laid out by parts.
   * - ``ib_fft`` (one of 4)
     - 72,771
     - Over about 60,000 cells, so it is laid out by parts.
   * - ``ib_cal``
     - 92,451
     - Over about 60,000 cells, so it is laid out by parts.
   * - ``ib_tst``
     - 93,228
     - Over about 60,000 cells, so it is laid out by parts.
   * - ``ib_sfb_engine`` (one of 8)
     - 153,287
     - Over about 60,000 cells, so it is laid out by parts.
   * - ``ib_sfb`` (without engines)
     - 201,879
     - Over about 60,000 cells, so it is laid out by parts.
   * - ``ib_afb``
     - 448,043
     - Over about 60,000 cells, so it is laid out by parts.
   * - ``ib_bwe``
     - 459,116
     - Over about 60,000 cells, so it is laid out by parts.
   * - ``ib_slv``
     - 52,267
     - The run at ``e0ca038`` was stopped after global routing, with no
       overflow and setup met by 0.05 ps at WC, on ``ctrl_dp_clear`` at the
       block-wide budget into ``slv_sgr_row``. The RTL now registers the
       offer, row and weight to the array from the next state, and keeps the
       clear out of the weight queue room and the fetch compares. Detailed
       routing (about 18 GB) was not started, because the session's CI run
       shared the host.
   * - ``ib_top``
     - about 5 million
     - The whole block, far over one run.

A run of about 60,000 cells takes 18 GB of the build host's 24 GB, which
other work shares, so a larger unit is laid out only at a reduced size or
after its area comes down.

Parts of the large units
------------------------

A unit over about 60,000 cells is laid out through the submodules that make
it up. We cut each such unit at its module boundaries, count every part with
``make synth-parts-<unit>`` and lay out each part of up to about 60,000
cells on its own, with the same ``syn/config.mk`` and ``syn/ib_top.sdc`` as a
unit.

``make synth-parts-<unit>`` runs the Yosys step of the flow with
``SYNTH_HIERARCHICAL=1`` into ``build/syn/parts/<unit>`` and prints the tree
of the unit. The first line is the unit's total and every other line the
cells of one instance without its submodules. Yosys keeps every submodule
above 1,000 gate equivalents and merges the smaller ones into their parent.
Where the unit has a black box (the PEs of ``ib_sgr``, the engines of
``ib_sfb``, the FFT of ``ib_sfb_engine``, the lanes of ``ib_afb`` and the
sum of ``ib_bwe``), every submodule is kept, because the size threshold
cannot be evaluated for a black box. No logic is merged across a kept
boundary, so the parts add up to more than the flat count of
``make synth-<unit>``: 115,208 against 107,837 cells for the PE and 97,758
against 72,771 for the FFT. The gap of the FFT has not been traced. Stage 1
alone comes to 15,760 cells in the flat synthesis of its layout run, close
to its count here.

A part is run with ``make pnr UNIT=<module>``. A submodule without
parameters is laid out as it stands (``make pnr UNIT=ib_sgr_pe_update``).
A parameterized submodule gets the parameters of its instance from a small
wrapper in ``syn/parts``, which ``syn/config.mk`` reads in place of
``rtl/<unit>.sv`` when a file of that name exists. The flow takes no
parameters for the top module, and a wrapper leaves the RTL and its tests
untouched. ``ib_part_fft_stage0`` and ``ib_part_fft_stage1`` are stages 0 and
1 of the forward FFT.

Part boundaries
~~~~~~~~~~~~~~~

A part boundary gets the unit budgets of ``doc/synthesis.rst``: 733 ps from
the last flop to an output, 250 ps for the route and 1,100 ps from an input
to the first flop. The datapath clear and ``rst_n`` of a part get the
block-wide budgets, like those of a unit. A net that crosses the boundary
with no register, or that reaches its first flop only through deep logic,
gets delays of its own in the ``PART BOUNDARIES`` section of
``syn/ib_top.sdc``, selected by ``IB_UNIT``, with the reason beside each
number. The parts of one unit are placed side by side, so such a net is
given one route segment of 100 um and its receiving repeater, 75 ps at WC.
The two sides of every such net and this allowance add up to one period. So
far this covers:

.. list-table::
   :header-rows: 1

   * - Part
     - Ports
     - Driver
     - Receiver
     - Input max
     - Output max
   * - ``ib_part_fft_stage0``, ``ib_part_fft_stage1``
     - ``in_*``, ``out_*``
     - 470 ps
     - 1,538 ps
     - 545 ps
     - 1,613 ps
   * - ``ib_sgr_pe_update``, ``ib_sgr_pe_scalar``
     - ``kx_*``
     - 300 ps
     - 1,708 ps
     - 375 ps
     - 1,783 ps
   * - ``ib_sgr_pe_update``
     - ``start*``
     - 1,175 ps
     - 833 ps
     - 1,250 ps
     - none
   * - ``ib_sgr_rcp``
     - ``in_*``
     - 1,100 ps
     - 908 ps
     - 1,175 ps
     - none
   * - ``ib_sgr_pe_y``
     - ``start_*``, ``mul_product``, ``part_re``, ``part_im``
     - 300 ps
     - rest of the period
     - 375 ps
     - none
   * - ``ib_sgr_pe_y``
     - ``mul_a``, ``mul_b``, ``part_m`` (through the part)
     - 375 ps plus 150 ps in the part
     - 1,483 ps
     - none
     - 1,558 ps
   * - ``ib_sgr_pe_y``
     - ``mul_valid`` (through the part from ``start``)
     - 983 ps plus 150 ps in the part
     - 875 ps
     - none
     - 950 ps

The reasons are:

- The FFT stages. Every stage output is a flop or a few gates past one,
  while the next stage sends its inputs through the commutator swap into
  the butterfly add, and stage 0 also into the twiddle table. The outputs
  are therefore given an early arrival and the inputs most of the period.
- The u update of a PE. kx comes from flops of the scalar path and feeds
  only the partial products, so it arrives early. The visit start, length,
  address and target are formed by the PE from its row table and arrive
  late, because the update only registers them. The scalar path carries the
  other side of the kx nets. The PE level, which drives the start nets, is
  laid out only with its parts, so their driving side is not timed by a part
  run.
- The reciprocal of lambda in ``ib_sgr``, whose operand passes the hold
  select of ``ib_sgr`` (about 117 ps) from a unit input at 983 ps, and so
  arrives later than the unit budget.
- The y part of a PE. Its operands come from flops of the PE level and its
  products from flops of the scalar path. It passes the operands and the
  product's mantissa straight on to the multipliers of the scalar path, and
  start on to their register enables, so those paths cross the part with no
  register. They get 150 ps in the part, because the repeater at the input
  also drives the part's own loads of the same net. The scalar path, which
  holds the other side of these nets, has not been laid out.

The boundaries of the other parts have not been worked through yet. A part
run with none of its ports listed uses the unit budgets, which is correct
only where its ports are registered or nearly so on both sides.

Parts
~~~~~

Cells are from ``make synth-parts-<unit>`` and include the submodules of a
part, except for ``ib_cal``, which has no submodule but its RAMs, and whose
count is from ``make synth-ib_cal``. A level with its own logic is laid out
only together with its parts, because the flow here has no abstract view of
a laid-out part to stand in for it. A level of instances and wiring alone
needs no layout.

.. list-table::
   :header-rows: 1

   * - Unit
     - Part
     - Cells
     - Layout
   * - ``ib_sgr_pe`` (one of 16)
     - PE level (``ib_sgr_pe``): visit scheduler, backward queue, state read
       sequencing, mode copies
     - 5,268
     - With its parts only
   * -
     - d working copy (``u_read.u_wc_d``, ``ib_ram_1r1w`` in flops)
     - 5,666
     - Not run this session
   * -
     - u and z working copies (two ``ib_ram_1r1w_macro``, one macro each)
     - 4
     - With the PE level
   * -
     - Forward queue (``ib_sgr_queue``)
     - 3,965
     - Laid out at its default depth of 16 (``ib_sgr_queue``)
   * -
     - Scalar path (``ib_sgr_pe_scalar``), with four float multipliers
       (``ib_sgr_pfmul``, 2,313 each) and two reciprocals (``ib_sgr_rcp``,
       6,722 and 6,641)
     - 50,309
     - The multiplier and the reciprocal laid out alone (``ib_sgr_pfmul``,
       ``ib_sgr_rcp``), the scalar path's own logic not run
   * -
     - x stream (``ib_sgr_pe_stream``), with y of the backward solve
       (``ib_sgr_pe_y``, 6,294)
     - 27,474
     - Not run this session
   * -
     - u update (``ib_sgr_pe_update``)
     - 22,522
     - Laid out (``ib_sgr_pe_update``)
   * - ``ib_sgr`` (without PEs)
     - Array level (``ib_sgr``)
     - 711
     - With its parts only
   * -
     - Chain level (``ib_sgr_chain``), two
     - 2,458 and 2,456
     - With its parts only
   * -
     - Row admission (``ib_sgr_adm``), one per chain
     - 9,803 and 9,685
     - Not run this session
   * -
     - Reciprocal of lambda (``ib_sgr_rcp``)
     - 7,004
     - Laid out (``ib_sgr_rcp``)
   * - ``ib_fft`` (one of 4)
     - FFT level (``ib_fft``): input count and register, reorder write, tag
       queue, reorder read
     - 1,950
     - With its parts only
   * -
     - Reorder buffer (``ib_ram_1r1w_macro``, two ``fakeregfile_128x64``)
     - 3
     - With the FFT level
   * -
     - Stage 0 (``ib_fft_stage``, with its twiddle table ``ib_fft_twiddle``)
     - 12,925
     - Laid out (``ib_part_fft_stage0``)
   * -
     - Stage 1
     - 15,743
     - Laid out (``ib_part_fft_stage1``)
   * -
     - Stages 2 to 6
     - 14,463, 13,694, 13,280, 12,745 and 12,955
     - Not run this session
   * - ``ib_cal``
     - Calibration (``ib_cal``) with its 16 ``fakeram7_256x32``
     - 92,451
     - Not laid out, over about 60,000 cells (below)
   * - ``ib_tst``
     - Store level (``ib_tst``): sweep flags, bank address and read muxes
     - 11,329
     - With its parts only
   * -
     - PE banks, 32 ``ib_ram_1r1w_macro`` with 96 ``fakeregfile_128x64``
     - 5,824
     - With the store level
   * -
     - Exponent and trace table with admission (``ib_tst_adm``), one per chain
     - 32,963 and 32,827
     - Not run this session
   * -
     - Table reads (``ib_tst_tbl``)
     - 5,127
     - Not run this session
   * - ``ib_afb``
     - Filter bank level (``ib_afb``)
     - 4
     - Instances and wiring only
   * -
     - Prototype table level (``ib_afb_coef``): host port and branch crossbar
     - 13,195
     - With its parts only
   * -
     - Prototype RAMs (``ib_ram_1r1w`` in flops), 32
     - 5,408 to 5,605 each, 179,163 in all
     - Not run this session
   * -
     - Block scheduler (``ib_afb_ctrl``), with its queue (``ib_fifo``, 6,801)
     - 10,171
     - Not run this session
   * -
     - History writer (``ib_afb_wr``)
     - 4,898
     - Not run this session
   * -
     - Lanes (``ib_afb_lane``), four, each with 16 ``ib_ram_1r1w_macro`` (32
       ``fakeregfile_128x64``, 2,432 cells)
     - 64,592 each
     - Not run this session, and at the limit of about 60,000 cells
   * - ``ib_bwe``
     - Engine level (``ib_bwe``): input FIFO, sample ring, frame queue, issue,
       weight read, sample select
     - 94,084
     - Not laid out, over about 60,000 cells (below)
   * -
     - Input RAM (``ib_ram_1r1w_macro``)
     - 2,628
     - With the engine level
   * -
     - Mode geometry (``ib_bwe_mode``), two
     - 4,576 each
     - Not run this session
   * -
     - Beam output queue (``ib_bwe_out``), with its frame FIFO (217)
     - 33,164
     - Not run this session
   * -
     - Frame FIFO (``ib_fifo``)
     - 285
     - With the engine level
   * -
     - Products and segmented sum (``ib_bwe_sum``)
     - 334,279
     - Not laid out, over about 60,000 cells (below)
   * - ``ib_sfb_engine`` (one of 8)
     - Engine level (``ib_sfb_engine``): input ring, transposed polyphase sum
     - 84,048
     - Not laid out, over about 60,000 cells (below)
   * -
     - Ring and set RAMs (three ``ib_ram_1r1w_macro`` with two
       ``fakeregfile_128x64`` and 18 ``fakeregfile_64x64``)
     - 23
     - With the engine level
   * -
     - Inverse FFT (``ib_fft`` with ``INVERSE``)
     - as ``ib_fft``
     - Parts as for ``ib_fft``, not run this session
   * - ``ib_sfb`` (without engines)
     - Bank level (``ib_sfb``): controller, host port, feed
     - 14,084
     - With its parts only
   * -
     - Prototype RAMs (``ib_ram_1r1w`` in flops), 32
     - 5,318 to 5,605 each, 178,786 in all
     - Not run this session
   * -
     - Flush skid (``ib_fifo``)
     - 6,638
     - Not run this session
   * -
     - Frame FIFO (``ib_fifo``)
     - 287
     - With the bank level
   * -
     - Output queue (``ib_sfb_outq``), with its skid (3,916) and RAM (2,427)
     - 6,612
     - Not run this session

Parts over about 60,000 cells
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Four parts are still too large for one run, and none of them has been split
yet:

- ``ib_cal`` is one module around its 16 coefficient RAMs. The reduced build
  (``IB_REDUCED``) keeps the four lanes and the eight complex multiplies, so
  it shrinks only the RAMs. The natural seam is the multiply of one lane,
  stages 2 to 5, which would leave the coefficient addressing, the table
  port and stage 1 in ``ib_cal``. The mutant table (``dv/mutants.tsv``) and
  the conservation proofs name lines and files of ``ib_cal.sv``, so the split
  has to carry them along.
- ``ib_bwe_sum`` forms the three products of each of the 32 MACs and the
  segmented scan in one module. The products of a group of MACs and the
  scan are the seams.
- The own logic of ``ib_bwe`` (94,084 cells) has not been studied for a
  seam.
- The own logic of ``ib_sfb_engine`` (84,048 cells) holds the input ring
  and the transposed polyphase sum. Whether the reduced build brings it
  under the limit was not tried.

The lanes of ``ib_afb`` (64,592 cells each in the hierarchical count) are at
the limit and would be run alone on an otherwise idle host.

Results of the parts
~~~~~~~~~~~~~~~~~~~~

The figures are read as for the units above, with ``make pnr UNIT=<part>``
on a clean copy of the tree at the commit given, with the present unit and
part budgets.

.. list-table::
   :header-rows: 1

   * - Part
     - Cells
     - Macros
     - Area (um2)
     - Utilization
     - Setup after CTS
     - Hold after CTS
     - Setup routed
     - Hold routed
     - DRC
     - Antenna
     - Tree
   * - ``ib_part_fft_stage1``
     - 16,743
     - 0
     - 2,665
     - 41.9%
     - 51 / 0 (WC)
     - 21 / 0 (BC)
     - 54 / 0 (WC)
     - 26 / 0 (BC)
     - 0
     - 0
     - 2026-12-24, ``6248cde``
   * - ``ib_sgr_pe_update``
     - 27,098
     - 0
     - 3,944
     - 41.6%
     - 7 / 0 (WC)
     - 20 / 0 (BC)
     - 37 / 0 (WC)
     - 22 / 0 (BC)
     - 0
     - 0
     - 2026-12-23, ``7bcbdb1``
   * - ``ib_part_fft_stage0``
     - 13,232
     - 0
     - 1,595
     - 40.5%
     - 241 / 0 (WC)
     - 29 / 0 (BC)
     - 237 / 0 (WC)
     - 29 / 0 (BC)
     - 0
     - 0
     - 2026-12-23, ``2c45fe1``
   * - ``ib_sgr_rcp``
     - 7,102
     - 0
     - 869
     - 40.5%
     - 301 / 0 (WC)
     - 22 / 0 (BC)
     - 298 / 0 (WC)
     - 24 / 0 (BC)
     - 0
     - 0
     - 2026-12-23, ``da5f6e1``
   * - ``ib_sgr_pfmul``
     - 2,611
     - 0
     - 299
     - 42.3%
     - 44 / 0 (WC)
     - 32 / 0 (BC)
     - 43 / 0 (WC)
     - 32 / 0 (BC)
     - 0
     - 0
     - 2026-12-23, ``da5f6e1``
   * - ``ib_sgr_queue``
     - 4,655
     - 0
     - 706
     - 41.6%
     - 196 / 0 (WC)
     - 30 / 0 (BC)
     - 202 / 0 (WC)
     - 27 / 0 (BC)
     - 0
     - 0
     - 2026-12-23, ``d1a0279``
   * - ``ib_sgr_pe_y``
     - 7,008
     - 0
     - 771
     - 41.1%
     - 46 / 0 (WC)
     - 27 / 0 (BC)
     - 46 / 0 (WC)
     - 29 / 0 (BC)
     - 0
     - 0
     - 2026-12-24, ``529fb69``

Stage 1 of the FFT took 29 minutes on a host shared with other builds, and
the detailed router peaked at 5.6 GB on a core of 6,366 um2. Its worst
routed path runs from the read pointer of the size FIFO to ``out_k_log2``,
within the early output budget of the stage. The u update at the 27-bit stream and 29-bit u took 48 minutes on a
loaded host with two cores, with the router at about 7.7 GB. Its worst routed path
runs from ``kx_im`` into a partial product. With the earlier unit input
delay of 833 ps that path would have missed by about 380 ps, which is why kx
has a budget of its own. Stage 0 took 20 minutes, with the router at 4.7 GB on a core of
3,937 um2. Its inputs reach the twiddle table with over 300 ps to spare,
and its worst routed path is ``out_first``, again within the early output
budget. The reciprocal took 10 minutes on three cores of a loaded host, and
the float multiplier 4 minutes. The forward queue closes at its default depth. ``ib_sgr_pe_y`` closes in
24 minutes with 46 ps of setup under the part budgets of its own (Part
boundaries). Its worst path is still the operand passed from ``start_q`` to
``mul_a``. Under the unit budgets, which time that path as a full input and a
full output budget, it failed by 354 ps (``d1a0279``), and with a through
budget of 100 ps it failed by 4 ps (``851f7a7``), because the repeater at
the input also drives the part's own loads of the operand (92 fF and 104 ps).
On these small cores the router
needs about 1 MB per um2, against about 0.6 MB per um2 on the large units.

Gate-level runs
---------------

``make gate`` runs synthesized netlists with the cell models of the platform
(``*RVT*.v`` and ``empty.v`` in ``platforms/asap7/verilog/stdcell`` of the
flow). Every target runs ``make synth-<unit>`` first and takes the Yosys
netlist of the unit (``build/syn/<unit>/results/asap7/<unit>/base/1_2_yosys.v``).
These netlists are not placed and the models carry no delays, so the runs
check the mapping and the reset, not timing. Netlists, models and logs stay
in ``build/``. A whole netlist of ``ib_top`` is far too large to simulate
here. The runs cover every unit of the layout table, ``ib_ctn``, whose
layout has not closed, and ``ib_slv``, which is the next to be laid out.

- ``make gate-top`` builds the top-level testbench with the netlist of
  ``ib_ctrl`` in place of its RTL and runs ``top_axi_err``,
  ``top_refresh_regs`` and ``top_train_regs`` (set by ``GATE_TEST``).
  ``top_axi_err`` starts scans and state dumps whose bursts the AXI4 memory
  answers with SLVERR and DECERR, checks the interrupt pin, the job status
  and the error status, and compares every output sample and every written
  word with the model bit for bit, as it does on the RTL. The other two check
  reset values, byte strobes, read-only and clear-on-write registers,
  interrupt enables, the table port and a soft reset. The
  RTL of ``ib_ctrl``, its checker and the top-level cover points, which read
  its internals, are left out of this build (``IB_GATE_CTRL``).
- ``make gate-reset-<unit>`` starts the netlist of one unit of
  ``GATE_UNITS`` from X in Icarus, with the testbench
  ``dv/gate/tb_gate_<name>.sv`` (the unit name without ``ib_``). Every flop,
  every input and ``rst_n`` start at X. Reset is asserted for two clocks
  with the inputs still X, and then the inputs take the values that the
  other units show while they are in reset. From then on every control
  output must be 0 or 1 at every falling edge of the clock, through eight
  clocks of reset, the idle clocks after it and the traffic given in the
  table. Control outputs are the valids, readies, enables, starts, dones,
  status flags, interrupts, the ack and error of table answers, and the
  addresses into RAM macros.

The testbenches follow a few common rules:

- Inputs change at the falling edge. Handshakes are noted a quarter clock
  later, so a testbench never samples a flop output in the edge that moves
  it.
- Data, addresses, tags and beats that a valid or a table read qualifies
  are X at an input while that qualifier is low. This holds whatever the
  driving unit keeps there, so the stimulus is at least as pessimistic as
  the real neighbour. The older testbenches of ``ib_ctrl`` and
  ``ib_ingress`` drive such inputs with zero instead.
- Every testbench stands in for the units its own unit handshakes with,
  such as the writer and AXI4 memory, the state store, the training array,
  the steering generator or the engine. These models keep the latencies of
  the units they replace. Their values are arbitrary but known, and no
  value is compared with the design except table reads of entries that the
  testbench wrote itself.
- A datapath clear empties calibration in the same clock, so the
  calibration source of ``ib_ctn`` and ``ib_trn`` stops with it. A source
  that went on with the rest of a cut frame made ``ib_ctn`` release a frame
  from the base pointer of the frame before the clear, and its pairs were X
  with ``ctn_bwe_valid`` high (``doc/known_issues.rst``).

The RAM macros are black boxes in the netlists. Icarus takes our own models
of them from ``syn/model``, the models of the macro tiling check
(``doc/synthesis.rst``), and their words and outputs start at X. Icarus does
not read the struct literal with member names that defines ``PF_ONE`` in
``rtl/ib_sgr_pkg.sv``. The make rule therefore writes a copy of the package
to ``build/gate/ib_sgr_pkg.sv`` with that literal as a concatenation in
field order, and it fails if a literal with member names is left.

Verilator updates the sequential primitives of the cell models in the active
region, so at zero delay the new value of a flop passes through the next flop
in the same clock. We saw this on a chain of three library flops, and in the
first top-level run, where every table write ended with PSLVERR. The
top-level run therefore takes the one flop of the ``ib_ctrl`` netlist,
``DFFASRHQNx1_ASAP7_75t_R``, from ``dv/gate/asap7_dff_nba.v``, which updates
like an RTL flop, and every other cell from the library. Icarus orders the
primitives correctly, so the runs from X use the library models unchanged.

``make gate-top`` and every ``make gate-reset-<unit>`` passed on 2026-12-24,
one target at a time: ``ib_trn``, ``ib_wst``, ``ib_slv``, ``ib_axw``,
``ib_egress``, ``ib_scn``, ``ib_dmp``, ``ib_ctn`` and ``ib_stg`` at
``6244bd0``, ``ib_ctrl`` and ``make gate-top`` at ``f65eae9``, which holds
the RTL of the late commit acks and the EPS check. ``make
gate-reset-ib_ingress`` passed again on 2027-01-04 at ``9c26260``. Cells are
standard cells without the macros. Flops with an
asynchronous reset are ``DFFASRHQNx1`` and the others ``DFFHQx4``. Each
result gives the simulated time and the wall time of a separate ``vvp``
run on the shared build host, where ``ib_slv`` is the slowest at 30 s. The
wall times are from the runs of 2026-12-22 and were not measured again.

.. list-table::
   :header-rows: 1

   * - Target
     - Netlist
     - Stimulus after reset
     - Result
   * - ``make gate-top``
     - ``ib_ctrl``, 7,612 cells, 1,334 flops with asynchronous reset or set
     - ``top_axi_err``: four failed and two clean jobs, 78 bursts with four
       error responses, interrupt pin checks
     - Passes, bit-exact with the model as on the RTL (138 us simulated).
       ``top_refresh_regs`` (with the EPS writes on both sides of its
       minimum) and ``top_train_regs`` pass.
   * - ``make gate-reset-ib_ctrl``
     - ``ib_ctrl``, 7,612 cells, 1,334 flops with asynchronous reset
     - 200 idle clocks, an APB read of every offset from 0x000 to 0x0FC,
       reset values of ID, VERSION, LAMBDA, EPS and S_FLOOR, 200 idle clocks
     - Passes. All 43 outputs, ``apb_prdata`` included, are known at every
       clock from the first clock of reset with known inputs (1.17 us
       simulated, 5 s in Icarus).
   * - ``make gate-reset-ib_ingress``
     - ``ib_ingress``, 7,909 cells, 232 flops with asynchronous reset and
       1,195 without, most of them in the alignment FIFOs
     - 100 idle clocks, then ``ctrl_dp_hold`` low and six frames at N = 4,
       K = 16 and P = 1 on all four lanes, with the frame sync on the first
       snapshot of each
     - Passes. ``rx_tready`` and every ``ing_ctrl_*`` and ``ing_afb_valid``
       output are known at every clock, ingress locks and releases all 48
       columns (0.55 us, 1 s).
   * - ``make gate-reset-ib_axw``
     - ``ib_axw``, 2,052 cells, 118 flops with asynchronous reset and 292
       without, 3 ``fakeregfile_32x46``
     - A job of 24 beats at beat address 0x00C in three bursts, a job of
       20 beats whose first burst is answered with SLVERR followed by the
       error clear, a job of 48 beats cleared after 20 beats, and a job of
       5 beats. AWREADY is low one clock in three, WREADY one in four, and
       each response follows WLAST by three clocks.
     - Passes. Three jobs end, one with error, with 7 bursts and 65 beats
       in all. ``axw_ctrl_error`` rises with the SLVERR and falls with its
       clear (0.95 us, 1 s).
   * - ``make gate-reset-ib_egress``
     - ``ib_egress``, 8,862 cells, 114 and 1,576 flops, 4
       ``fakeregfile_64x64``
     - 48 samples at M = 6 with a frame start every 8 samples and a ready
       pattern on every lane, then 80 samples with lane 3 stalled past its
       64 entries, and a datapath clear
     - Passes. Every lane sends the first 48 samples, lane 0 sends all 128,
       the 16 frame starts are reported, and lane 3 reports drops in 15
       clocks (1.05 us, 2 s).
   * - ``make gate-reset-ib_scn``
     - ``ib_scn``, 7,773 cells, 145 and 1,239 flops, 2
       ``fakeregfile_128x64``
     - A scan per bin, a summed scan and a scan whose writer job fails, each
       at K = 16 over four directions with results one a clock against 32
       credits, then a job clear 20 clocks into a fourth scan
     - Passes. Three scans end, one with error, with 4 writer jobs of 37
       beats in all, and 210 credits come back (1.35 us, 2 s).
   * - ``make gate-reset-ib_dmp``
     - ``ib_dmp``, 9,403 cells, 152 and 1,633 flops, no macro
     - A host read of the state table, a scan job of 6 beats, a weight dump
       (N = 4, K = 16, M = 2, from engine reads) and a state dump started
       together, the state dump's job answered with an error, and a second
       state dump cut by a job clear
     - Passes. 4 writer jobs of 239 beats in all, 806 table reads, one dump
       error (5.90 us, 10 s).
   * - ``make gate-reset-ib_wst``
     - ``ib_wst``, 16,596 cells, 83 and 1,492 flops, 32
       ``fakeregfile_128x64``
     - An engine frame every 24 clocks with a read of all four words, two
       solver rounds of 128 weights at N = 4, K = 16 and M = 2 committed
       by frames, a host read, a refused host write, a host write and
       commit of beam 1, a PREPARE with the beams in both banks (gather and
       mode change), a solver round cut by an abort, and a datapath clear
     - Passes. 30 frames, 120 words read and 1,920 weights of valid beams
       checked (1.94 us, 5 s).
   * - ``make gate-reset-ib_stg``
     - ``ib_stg``, 54,873 cells, 42 and 7,059 flops, 12
       ``fakeregfile_128x64``
     - Host writes of one beam-set row and one scan row, reads of both and
       of a row past the end, a refresh take at f_c/Fs = 0.25, 32 requests
       on the beam-set row, and 32 on the scan row while a host read of a
       scan row waits and is refused
     - Passes. 64 steering values out, the reads return the entries written,
       and both refusals answer with an error (0.81 us, 8 s).
   * - ``make gate-reset-ib_trn``
     - ``ib_trn``, 52,946 cells, 340 and 2,790 flops, 20
       ``fakeregfile_128x64`` and 6 ``fakeregfile_64x64``
     - A frame without training, five training frames at N = 4, K = 16 and
       R = 1 with an update period of 2, an array that takes every row and
       reads its four elements, four frames back to back under the solver's
       hold, a mark, a frame of the other generation, and a clear in the
       middle of a frame
     - Passes. 12 frames, 128 rows taken, 512 elements read, 4 boundaries
       and 2 skipped frames (2.38 us, 5 s).
   * - ``make gate-reset-ib_ctn``
     - ``ib_ctn``, 8,680 cells, 29 and 1,414 flops, 20
       ``fakeregfile_128x64``
     - Six frames at N = 7 and K = 16 (two columns, three lanes in the
       second), a clear in the middle of a frame, and two frames after it
     - Passes. 138 beats out, with every frame complete before the clear
       and after it (1.24 us, 1 s).
   * - ``make gate-reset-ib_slv``
     - ``ib_slv``, 54,442 cells, 508 and 8,357 flops, 4
       ``fakeregfile_128x64``
     - A refresh of beams 0 and 1 at N = 4 and K = 16, a scan of four
       directions, a hold for a state dump, a refresh cut by an abort, and
       a datapath clear. The array takes a row two clocks after its offer,
       reads its four elements, returns four results of a backward row 20
       clocks after the take and retires every row 30 clocks after it.
     - Passes. One refresh and one scan end, with 328 rows taken, 1,312
       elements read, 128 weight writes and 64 scan results (3.92 us,
       30 s).

Outputs checked under a qualifier
---------------------------------

Some outputs are data that a valid or a read qualifies, and they come from
flops, FIFOs or RAMs without reset. They stay X after reset until the first
transfer, so they are checked only while their qualifier holds, as listed
below. Every other output of these units, and every output of ``ib_ctrl``, is
checked at every clock.

.. list-table::
   :header-rows: 1

   * - Unit
     - Outputs
     - Checked while
   * - ``ib_ingress``
     - ``ing_afb_col``, ``ing_afb_data``
     - ``ing_afb_valid``
   * - ``ib_axw``
     - ``axi_awaddr``, ``axi_awlen``
     - ``axi_awvalid``
   * - ``ib_axw``
     - ``axi_wdata``, ``axi_wstrb``, ``axi_wlast``
     - ``axi_wvalid``
   * - ``ib_egress``
     - ``tx_tdata``, ``tx_tkeep`` and ``tx_tuser`` of a lane
     - ``tx_tvalid`` of that lane
   * - ``ib_scn``
     - ``scn_dmp_req``, ``scn_dmp_data``
     - ``scn_dmp_req_valid``, ``scn_dmp_data_valid``
   * - ``ib_dmp``
     - ``dmp_ctrl_tbl_rsp.data``
     - ``dmp_ctrl_tbl_rsp.ack``
   * - ``ib_dmp``
     - ``dmp_tst_tbl_req`` apart from ``rd`` and ``wr``
     - ``rd`` or ``wr``
   * - ``ib_dmp``
     - ``job_axw_req``, ``job_axw_data``
     - ``job_axw_req_valid``, ``job_axw_data_valid``
   * - ``ib_wst``
     - ``wst_bwe_rd_data`` of a slot
     - Two clocks after ``bwe_wst_rd_en``, if the slot's beam was valid at
       the read
   * - ``ib_stg``
     - ``stg_ctrl_tbl_rsp.data``
     - ``stg_ctrl_tbl_rsp.ack``
   * - ``ib_stg``
     - ``stg_slv_a``
     - ``stg_slv_valid``
   * - ``ib_trn``
     - ``trn_sgr_offer.gen`` of a chain
     - ``trn_sgr_offer.avail`` of that chain is not zero
   * - ``ib_trn``
     - ``trn_sgr_rd_data`` of a chain
     - Two clocks after ``sgr_trn_rd_en`` of that chain
   * - ``ib_ctn``
     - ``ctn_bwe_beat``, ``ctn_bwe_data``
     - ``ctn_bwe_valid``
   * - ``ib_slv``
     - ``slv_sgr_row``, ``slv_sgr_weight`` of a chain
     - ``slv_sgr_avail`` of that chain is not zero
   * - ``ib_slv``
     - ``slv_sgr_rd_data`` of a chain
     - Two clocks after ``sgr_slv_rd_en`` of that chain
   * - ``ib_slv``
     - ``slv_stg_req``
     - ``slv_stg_req_valid``
   * - ``ib_slv``
     - ``slv_wst_wr_beam``, ``slv_wst_wr_bin``, ``slv_wst_wr_elem``,
       ``slv_wst_wr_data``
     - ``slv_wst_wr_valid``
   * - ``ib_slv``
     - ``slv_wst_done_mask``
     - ``slv_wst_done``
   * - ``ib_slv``
     - ``slv_scn_res``
     - ``slv_scn_valid``

``trn_sgr_offer.gen`` also reaches the admission enable of the array at every
clock, but an admission needs the avail bit of its bin as well, so an X
generation with no avail bit admits nothing. We did not trace the other
outputs of the table into their receivers.
