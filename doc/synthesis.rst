Synthesis
=========

Ibarra-MVDR is synthesized for ASAP7 with the OpenROAD flow scripts and timed
with OpenSTA at the slow corner (SS, RVT cells) against one clock of 2,083 ps
(480 MHz). Yosys reads the RTL through its slang frontend with
``IB_ASAP7_MACROS`` defined, so every RAM over 4,096 bits is built from the
platform's memory macros. The netlist is not placed, so the timing below has
gate delays and pin loads but no wires, and the clock is ideal.

Each netlist is timed three times in one OpenROAD session:

- The Yosys netlist as written.
- After ``repair_design``, which resizes cells for slew and load as the
  floorplan step will. Without placement it cannot build buffer trees, so a
  register that drives a RAM address into 256 macros stays slower than a
  clock period.
- With the nets that a register drives into more than 64 pins cut. What is
  left is the logic, and we judge the RTL on this report. The cut nets are
  listed in the log.

We synthesize unit by unit. The whole block is about 4.5 million cells and
Yosys takes about 3 minutes per 90,000 cells on a build host, so one run of
``ib_top`` does not fit. The eight synthesis engines of ``ib_sfb`` alone are
too large as well, so ``ib_sfb`` is run with ``ib_sfb_engine`` as a black box
and one engine is run on its own.

Running
-------

``make synth`` runs the macro tiling check and then every unit, and prints the
table below. It fails if a unit could not be synthesized or if the logic setup
slack of a unit is negative. ``make synth-<unit>`` (for example
``make synth-ib_fft``) runs one unit. Results go to ``build/syn/<unit>``: the netlist is
``results/asap7/<unit>/base/1_2_yosys.v``, the Yosys report is
``reports/asap7/<unit>/base/synth_stat.txt`` and the timing report is
``sta.log``.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``syn/config.mk``
     - Flow settings for the synthesis step. The unit is ``IB_UNIT``.
   * - ``syn/ib_top.sdc``
     - Clock, port delays and exceptions, used for ``ib_top`` and every unit.
   * - ``syn/sta.tcl``
     - Slow-corner timing of one netlist.
   * - ``syn/synth.mk``
     - Make targets, included by the main ``Makefile``.
   * - ``syn/summary.py``
     - Cell counts, macros and slack of every unit.
   * - ``syn/model/*.sv``
     - Simulation models of the memory macros.
   * - ``syn/tb/*.sv``
     - Random check of the macro-built RAM wrappers.

Constraints
-----------

Every input except ``clk`` and every output carries a delay. A unit run sees
the nets between units as ports, and the budgets of those ports add up to one
period, so two units that each meet their budgets also meet on the path
between them. Ports that reach the SoC fabric keep 70% of the period inside
the block.

.. list-table::
   :header-rows: 1

   * - Ports
     - Input max
     - Input min
     - Output max
     - Output min
   * - Between units
     - 833 ps
     - 30 ps
     - 1,250 ps
     - -10 ps
   * - APB, AXI4-Stream, AXI4, ``irq``
     - 625 ps
     - 30 ps
     - 625 ps
     - -10 ps

A unit may therefore spend 1,250 ps from an input to its first flop and
833 ps from its last flop to an output. The minimum input delay is the
clock-to-output time of a driving flop at the fast corner, and the minimum
output delay is the hold time of a receiving flop. The reasons are written
next to each number in the SDC.

Two exceptions are set, both because the reset nets are not buffered before
placement:

- ``rst_n`` is a false path.
- Paths to the asynchronous set and reset pins of the flops are false paths.
  Recovery and removal are timed after clock tree synthesis.

RAM macros
----------

``ib_ram_1r1w`` and ``ib_ram_1rw`` keep their behavioural model in every
simulation build and for arrays under 4,096 bits. Under
``IB_ASAP7_MACROS`` a larger array is tiled in depth and width from one macro
kind by ``ib_ram_1r1w_macro`` or ``ib_ram_1rw_macro``.

.. list-table::
   :header-rows: 1

   * - Wrapper
     - Macro kinds
     - Pins used
   * - ``ib_ram_1r1w``
     - ``fakeregfile_32x46``, ``fakeregfile_64x64``, ``fakeregfile_128x64``
     - Separate read and write ports on one clock, write mask tied high
   * - ``ib_ram_1rw``
     - ``fakeram7_128x64``, ``fakeram7_256x32``, ``fakeram7_256x256``,
       ``fakeram7_2048x39``
     - One port, no write mask

The kind with the smallest footprint, counted with the 2 um placement halo,
is chosen for each shape. The upper address bits select a row of macros, and
the row of the last read is held in a flop that steers the output
multiplexer. Unused high data bits of the last column are written as zero and
not read.

The platform gives Liberty and LEF views only, and the Verilog of the register
file describes a single-port part. We therefore wrote our own model of every
macro kind in ``syn/model``. The models, and so the wrappers, rely on three
properties that the real memories must have:

- The write mask is active high.
- A register-file read of the word written at the same edge returns the old
  word. The ``ib_ram_1r1w`` contract needs this, and a part that returns the
  new word or X needs a bypass in the wrapper.
- A macro output holds its value while the macro is not read, including
  during a write to a single-port macro.

``make synth-ram-check`` runs every RAM shape of the design, and one shape for
each remaining macro kind, under random traffic against a reference in the
testbench for 40,000 clocks. A quarter of the 1R1W reads hit the address being
written. The check passes.

Results
-------

Each setup column is the worst slack of one report. "Repaired" follows
``repair_design``. "Logic" also cuts the nets that a register drives into more
than 64 pins, which only a placed buffer tree can fix (see below), and is the
number ``make synth`` checks. "Internal" is the worst path from a register to a
register, free of the port budgets. Hold is taken from the last report. Cell
counts include the macros.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - RAM macros
     - Repaired (ps)
     - Logic (ps)
     - Internal (ps)
     - Hold (ps)
   * - ``ib_ctrl``
     - 3,854
     - none
     - 576
     - 576
     - 1,161
     - 22
   * - ``ib_ingress``
     - 6,432
     - none
     - 331
     - 331
     - 1,354
     - 37
   * - ``ib_afb``
     - 448,910
     - 256 ``fakeregfile_128x64``
     - -709
     - 302
     - -709
     - 42
   * - ``ib_fft`` (one of four)
     - 73,317
     - 2 ``fakeregfile_128x64``
     - 478
     - 478
     - 478
     - 48
   * - ``ib_cal``
     - 92,451
     - 16 ``fakeram7_256x32``
     - 373
     - 373
     - 373
     - 52
   * - ``ib_ctn``
     - 8,702
     - 32 ``fakeregfile_128x64``
     - 734
     - 734
     - 1,313
     - 64
   * - ``ib_bwe`` (see below)
     - 635,226
     - 6 ``fakeregfile_64x64``
     - -240
     - -240
     - 21
     - -20
   * - ``ib_wst`` (see below)
     - 1,507,467
     - none
     - 490
     - 490
     - 1,216
     - 26
   * - ``ib_sfb`` without engines
     - 202,557
     - 40 ``fakeregfile_128x64``
     - 688
     - 688
     - 1,188
     - 57
   * - ``ib_sfb_engine`` (one of eight)
     - 165,368
     - 4 ``fakeregfile_128x64``, 60 ``fakeregfile_64x64``
     - -268
     - -268
     - 407
     - -20
   * - ``ib_egress``
     - 5,565
     - 8 ``fakeregfile_64x64``
     - 693
     - 693
     - 1,511
     - -20

With four FFTs and eight engines the block holds about 4.5 million cells and
878 macros. The 240 partial sum banks of the engines (64 x 80, two macros
each) account for more than half of the macros. The RAM macros of the whole
block are:

.. list-table::
   :header-rows: 1

   * - Macro
     - Count
     - Used by
   * - ``fakeregfile_128x64``
     - 368
     - ``ib_afb`` (256), ``ib_sfb`` (40), ``ib_ctn`` (32), engines (32),
       FFTs (8)
   * - ``fakeregfile_64x64``
     - 494
     - engines (480), ``ib_egress`` (8), ``ib_bwe`` (6)
   * - ``fakeram7_256x32``
     - 16
     - ``ib_cal``

Findings
--------

The designers own the fixes below. No unit RTL was changed for synthesis.

.. list-table::
   :header-rows: 1

   * - Unit
     - Path
     - Slack
     - Cause and fix
   * - ``ib_afb``
     - ``u_wr.wr_lane_addr_s2`` to the write address of every history macro,
       and the lane write data to 64 macros each (135 nets)
     - -709 ps
     - One register drives 257 macro pins unbuffered. A placed buffer tree
       fixes it, and the logic passes with 302 ps once these nets are cut. To
       take it out of the floorplan's hands, register the write address and
       data once per lane (four copies) so each copy drives 64 pins.
   * - ``ib_sfb_engine``
     - ``coef_s3`` to ``prod_im_lo_s4``
     - -268 ps
     - The 16 x 11 partial product takes 1,500 ps after the port, which the
       833 ps input budget does not leave. ``coef_s3`` is a register in
       ``ib_sfb``, so inside ``ib_sfb`` the path starts at a clock-to-output
       time of about 100 ps plus the fan-out to eight engines, and an estimated
       +350 ps remains. The engine's own registers pass with 407 ps. No RTL
       change is needed, but the path must be checked once ``ib_sfb`` is run
       whole after placement.
   * - ``ib_bwe``, ``ib_egress``, ``ib_sfb_engine``
     - Input ports straight to macro write data
     - -20 ps hold
     - The macro hold time is 50 ps and the input minimum is 30 ps. Hold
       repair after clock tree synthesis adds the delay. No RTL change.
   * - ``ib_bwe``
     - ``scan_re_q`` and ``scan_im_q`` in ``ib_bwe_sum``
     - not run
     - Each is an unpacked array of 6 x 32 words of 42 bits (8,064 bits), so
       Yosys infers a memory and the flow refuses it. These are pipeline
       registers, not RAM. Declare them as packed arrays so they become plain
       registers.
   * - ``ib_bwe``
     - ``wst_bwe_gen`` through the bank select to ``bwe_wst_rd_sel``
     - -240 ps
     - A combinational feedthrough of 240 ps, and the unit budgets leave a
       feedthrough no time. At the top level the path runs from ``gen_q`` in
       ``ib_wst`` through this select and back into the RAM read enables of
       ``ib_wst`` in one clock, which should close but ties the two units
       together. Register the select in ``ib_bwe`` with the read address, or
       send the beam index and let ``ib_wst`` look up its own generation.
   * - ``ib_bwe``
     - ``u_sum.scan_im_q`` to ``u_sum.carry_im_q`` (and the real part)
     - +21 ps
     - The 42-bit running carry add closes only before wires are added and
       will fail after placement. Split the add over two stages (two 21-bit
       halves with the carry registered between them).
   * - ``ib_wst``
     - Weight banks
     - size
     - The 64 bank RAMs are 128 x 32, exactly 4,096 bits, so the wrappers kept
       them in flops (265,676 flops and 1.5 million cells, a third of the
       block). The wrappers now tile arrays of 4,096 bits or more from
       macros, so they become 64 ``fakeregfile_128x64``. The figures in the
       table are from before that change; ``make synth-ram-check`` passes
       with it, and ``ib_wst`` has not been synthesized again.

Not run
-------

- ``ib_top`` as one netlist, for the size reason given above.
- ``ib_bwe`` as written, because the flow refuses its scan arrays. Its
  figures come from a run with ``SYNTH_MEMORY_MAX_BITS=16384``. ``make synth``
  therefore fails on ``ib_bwe``, and also on the budget paths of ``ib_bwe``
  and ``ib_sfb_engine`` described above.
- ``ib_sfb`` with its engines. The paths between ``ib_sfb`` and its engines
  are timed only through the port budgets of the engine run.
- Placement, wires and the fast corner. Hold is checked at the slow corner
  only, with fast-corner input minimums.
