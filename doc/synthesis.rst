Synthesis
=========

Ibarra-MVDR is synthesized for ASAP7 with the OpenROAD flow scripts and timed
with OpenSTA at the slow corner (SS, RVT cells) against one clock of 2,083 ps
(480 MHz). Yosys reads the RTL through its slang frontend with
``IB_ASAP7_MACROS`` defined, so every RAM over 4,096 bits is built from the
platform's memory macros. The netlist is not placed, so the timing below has
gate delays and pin loads but no wires, and the clock is ideal.

Each netlist is timed twice in one OpenROAD session. The first report is the
Yosys netlist as written. Yosys does not buffer high-fanout nets, and a RAM
address that drives 256 macros then takes over 2 ns by itself, so the second
report follows ``repair_design``, which buffers and resizes for slew and load
as the floorplan step will. We judge the RTL on the second report.

We synthesize unit by unit. The whole block is several hundred thousand cells
and Yosys takes about 3 minutes per 90,000 cells on a build host, so one run of
``ib_top`` does not fit. The eight synthesis engines of ``ib_sfb`` alone are
too large as well, so ``ib_sfb`` is run with ``ib_sfb_engine`` as a black box
and one engine is run on its own.

Running
-------

``make synth`` runs the macro tiling check and then every unit, and prints the
table below. It fails if a unit could not be synthesized or if a setup slack
is negative. ``make synth-<unit>`` (for example ``make synth-ib_fft``) runs one
unit. Results go to ``build/syn/<unit>``: the netlist is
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
     - Slow-corner timing of one netlist, before and after ``repair_design``.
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
     - 833 ps
     - -10 ps
   * - APB, AXI4-Stream, AXI4, ``irq``
     - 625 ps
     - 30 ps
     - 625 ps
     - -10 ps

A unit may therefore spend 1,250 ps from an input to its first flop and
1,250 ps from its last flop to an output. The minimum input delay is the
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
simulation build and for arrays of 4,096 bits or less. Under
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

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - RAM macros
     - Setup slack
     - Hold slack

Failing paths
-------------

Not run
-------

- ``ib_top`` as one netlist, for the size reason given above.
- Placement, wires and the fast corner. Hold is checked at the slow corner
  only, with fast-corner input minimums.
