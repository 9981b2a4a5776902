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

The log then lists the worst path from every input and to every output of the
last report. The two port budgets of a net between units and its route
allowance add up to one period, so the slack of a path between two units is
the sum of its output slack in the driving unit and its input slack in the
receiving one.

We synthesize unit by unit. The whole block is about 5.6 million cells and
Yosys takes about 3 minutes per 90,000 cells on a build host, so one run of
``ib_top`` does not fit. The eight synthesis engines of ``ib_sfb`` alone are
too large as well, so ``ib_sfb`` is run with ``ib_sfb_engine`` as a black box
and one engine is run on its own. ``ib_sgr`` is run the same way with its 16
PEs. Keeping the hierarchy instead does not help, because the slang frontend
gives every PE a module of its own and each would still be mapped.

Running
-------

``make synth`` runs the macro tiling check and then every unit, and prints the
table below. It fails if a unit could not be synthesized or if the logic setup
slack of a unit is negative. ``make synth-<unit>`` (for example
``make synth-ib_fft``) runs one unit. Results go to ``build/syn/<unit>``: the netlist is
``results/asap7/<unit>/base/1_2_yosys.v``, the Yosys report is
``reports/asap7/<unit>/base/synth_stat.txt`` and the timing report is
``sta.log``. The folder is emptied first, because the flow tracks only the
files it is given and would keep a netlist whose submodules have changed.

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
the nets between units as ports. Each such net is split into the driving
unit's budget from its last flop to its output, an allowance for the route
and repeaters between the two units, and the receiving unit's budget from
its input to its first flop. The three add up to one period. Ports that reach
the SoC fabric keep 70% of the period inside the block.

.. list-table::
   :header-rows: 1

   * - Ports
     - Driver
     - Route
     - Receiver
     - Input max
     - Input min
     - Output max
     - Output min
   * - Between units
     - 733 ps
     - 250 ps
     - 1,100 ps
     - 983 ps
     - 30 ps
     - 1,350 ps
     - -30 ps
   * - Reset, mode, hold and clear
     - 200 ps
     - 1,250 ps
     - 633 ps
     - 1,450 ps
     - 30 ps
     - 1,883 ps
     - -30 ps
   * - APB, AXI4-Stream, AXI4, ``irq``
     -
     -
     -
     - 625 ps
     - 30 ps
     - 625 ps
     - -10 ps

The second row covers ``rst_n`` of every unit, which the reset synchronizer
in ``ib_top`` drives, and the ``ctrl_mode``, ``ctrl_dp_hold``,
``ctrl_dp_clear`` and ``ctrl_job_clear`` registers of ``ib_ctrl``, under
whatever name the receiving unit gives them (``ctrl_axw_clear`` in
``ib_axw``, ``clear`` in the FFT and the PE). Each of these nets reaches
units all over the block through one buffer tree rather than a neighbour,
so it gets a larger allowance on both sides. Its driver is a flop with
nothing behind it.

Every input is driven by a ``BUFx6f_ASAP7_75t_R`` with an input transition
of 100 ps, and every output drives a load of 18.5 fF. The buffer stands for
the last repeater of the route, in front of the receiving pin, and the load
for the first segment of the route and the next repeater.

The minimum input delay is the clock-to-output time of a driving flop at
the fast corner (34 ps for ``DFFHQNx1``, taken as 30 ps). The minimum
output delay of a unit asks the same 30 ps of the driving unit, because two
units may abut and the route then adds no more than its last repeater. The
two sides of every net between units therefore agree on hold as well. At the
chip ports the output minimum is the hold time of the receiving flop in the
SoC.

Route allowance
~~~~~~~~~~~~~~~

The route is a wire with a ``BUFx6f_ASAP7_75t_R`` repeater every 100 um,
with the signal wire of the platform's ``setRC.tcl`` (32.3 ohm and 0.173 fF
per um). We timed chains of such segments in OpenSTA with the RVT libraries
and the wire as a distributed RC. One segment takes 84 ps at WC (29 ps of
wire and 55 ps of repeater) and 52 ps at BC, and it leaves a slew of 99 ps at
the next repeater. Its wire is 17.3 fF and the repeater input 1.1 fF.

- Between neighbouring units the worst route is taken as 300 um, a little
  over the side of the largest unit laid out whole (``ib_trn``, about
  190 um). Its three segments take 196 ps at WC from the driving pin to the
  input of the last repeater. OpenSTA adds only the part of a driving cell's
  delay that the load causes, so the repeater's own 45 ps at zero load is
  counted here as well, which gives 241 ps. We allow 250 ps.
- The block is about 4.7 million cells and 590 macros, about 0.8 mm2 of
  instances, and at 40% utilization about 1.4 mm on a side. With
  ``ib_ctrl`` and the reset synchronizer near its centre, the farthest unit
  pin is up to 1,400 um of route away. Fourteen segments, four of whose
  repeaters also drive a branch of the tree, take 1,186 ps, or 1,231 ps with
  the last repeater at zero load. We allow 1,250 ps.

Two units that meet their budgets meet on the path between them only while
the route stays within its allowance, so units that exchange data must be
placed within 300 um of route of each other. No top-level layout checks
this. Parts of one unit use a smaller allowance (``doc/layout.rst``).

Two exceptions are set, both because the reset nets are not buffered before
placement:

- ``rst_n`` is a false path.
- Paths to the asynchronous set and reset pins of the flops are false paths.

A layout run (``make pnr``) sets ``IB_TIME_RESET``, which drops both
exceptions so that recovery and removal are timed on the placed design (see
``doc/layout.rst``).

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

Every row was run with the present budgets. The ``ib_ingress`` row is from
``make synth-ib_ingress`` on ``9c26260``, the rows of ``ib_ctrl``,
``ib_trn``, ``ib_sgr``, ``ib_slv`` and ``ib_afb`` from their RTL of
``90e0842`` (the ``ib_trn`` row from ``make synth-ib_trn`` with the
registered update period), and the other rows from ``make synth-<unit>`` at
``0f3f4c8``, whose RTL of those units is unchanged. The ``ib_bwe`` internal
figure is from ``ib_bwe_sum`` alone. Plain ``make synth`` was not run over
every unit in one command after the change. It still fails, on ``ib_ctrl``
(-1 ps, below).

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - RAM macros
     - Repaired (ps)
     - Logic (ps)
     - Internal (ps)
     - Hold (ps)
   * - ``ib_rst_sync``
     - 5
     - none
     - 50
     - 50
     - 1,944
     - 74
   * - ``ib_ctrl``
     - 7,669
     - none
     - -1
     - -1
     - 1,003
     - 26
   * - ``ib_ingress``
     - 7,909
     - none
     - 140
     - 140
     - 1,175
     - 16
   * - ``ib_afb``
     - 447,889
     - 128 ``fakeregfile_128x64``
     - 320
     - 320
     - 335
     - 16
   * - ``ib_fft`` (one of four)
     - 72,634
     - 2 ``fakeregfile_128x64``
     - 213
     - 213
     - 516
     - 48
   * - ``ib_cal``
     - 92,591
     - 16 ``fakeram7_256x32``
     - 171
     - 171
     - 317
     - 40
   * - ``ib_ctn``
     - 8,700
     - 20 ``fakeregfile_128x64``
     - 262
     - 262
     - 1,468
     - 68
   * - ``ib_bwe``
     - 496,585
     - 24 ``fakeregfile_128x64``
     - 44
     - 44
     - 130
     - 1
   * - ``ib_wst``
     - 16,628
     - 32 ``fakeregfile_128x64``
     - 243
     - 243
     - 544
     - 38
   * - ``ib_sfb`` without engines
     - 201,120
     - 28 ``fakeregfile_128x64``
     - 143
     - 143
     - 1,249
     - 66
   * - ``ib_sfb_engine`` (one of eight)
     - 153,730
     - 4 ``fakeregfile_128x64``, 18 ``fakeregfile_64x64``
     - 233
     - 233
     - 555
     - -13
   * - ``ib_egress``
     - 8,866
     - 4 ``fakeregfile_64x64``
     - 220
     - 220
     - 1,565
     - -13
   * - ``ib_trn`` (see below)
     - 53,541
     - 20 ``fakeregfile_128x64``, 6 ``fakeregfile_64x64``
     - 94
     - 94
     - 441
     - -6
   * - ``ib_tst``
     - 91,512
     - 96 ``fakeregfile_128x64``
     - 7
     - 7
     - 578
     - -13
   * - ``ib_sgr`` without PEs (see below)
     - 30,844
     - none
     - 207
     - 207
     - 604
     - 16
   * - ``ib_sgr_pe`` (one of sixteen, see below)
     - 123,641
     - 2 ``fakeregfile_128x64``
     - 82
     - 82
     - 200
     - 11
   * - ``ib_slv`` (see below)
     - 54,504
     - 4 ``fakeregfile_128x64``
     - 129
     - 129
     - 898
     - 47
   * - ``ib_stg`` (see below)
     - 54,885
     - 12 ``fakeregfile_128x64``
     - 433
     - 433
     - 729
     - 16
   * - ``ib_axw``
     - 2,055
     - 3 ``fakeregfile_32x46``
     - 159
     - 159
     - 1,126
     - -13
   * - ``ib_scn``
     - 7,775
     - 2 ``fakeregfile_128x64``
     - 4
     - 4
     - 858
     - 19
   * - ``ib_dmp``
     - 9,403
     - none
     - 291
     - 291
     - 1,412
     - 15

``ib_slv``, ``ib_stg``, ``ib_axw``, ``ib_scn`` and ``ib_dmp`` are in the
default unit list, so ``make synth`` covers every unit. ``ib_stg`` runs with
the default memory limit, because its sine table is written as logic. The
scan-direction rows of its delay table are 512 words of eight 24-bit entries,
which fill their 12 macros exactly. The beam-set rows are kept twice in flops,
as the host's shadow and as the copy that a refresh takes at its start (3,072
bits each), which took the unit from 21,630 to 54,885 cells. The writer's buffer holds two
bursts of 16 beats, so one burst fills while the other drains. The scan
unit's running sums (256 x 32 bits) take two macros at half their width, and
its 32 results are held in 1,024 flops, the credit window the solver is
given. Its worst register-to-register path runs from the sums' macros
through the adder's alignment, and its worst port path runs from the two
clears (``ctrl_dp_clear``, ``ctrl_job_clear``) to the direction register
``tx_dir_q``. The dump unit
keeps its weight word (1,024 bits), the state beat, the copied job request
and the two-beat scan queue in flops, and no path runs from one of its inputs
to an output. The solver sequencer keeps its two weight queues of 256
entries in four macros and its loading values, reciprocals and steering
buffers in flops. These rows are not in the totals below.

With four FFTs and eight engines the units outside the training array add
up to about 2.9 million cells and 558 macros. The array adds 1.8 million cells
and 32 macros, nearly all of it in its 16 PEs, so the block comes to about 4.7
million cells and 590 macros. The partial sums of the engines take 144 macros,
two sets of nine per engine, and the state store takes 96. The RAM macros of
the units outside the array are:

.. list-table::
   :header-rows: 1

   * - Macro
     - Count
     - Used by
   * - ``fakeregfile_128x64``
     - 388
     - ``ib_afb`` (128), ``ib_tst`` (96), ``ib_wst`` (32), engines (32),
       ``ib_sfb`` (28), ``ib_bwe`` (24), ``ib_ctn`` (20), ``ib_trn`` (20),
       FFTs (8)
   * - ``fakeregfile_64x64``
     - 154
     - engines (144), ``ib_trn`` (6), ``ib_egress`` (4)
   * - ``fakeram7_256x32``
     - 16
     - ``ib_cal``

FFT buffers
~~~~~~~~~~~

Each of the twelve FFTs holds the buffers below. The minimum is what the
function needs at K = 128 with the size changing from block to block at full
rate.

.. list-table::
   :header-rows: 1

   * - Buffer
     - Built as
     - Bits
     - Minimum bits
   * - Reorder buffer
     - 2 ``fakeregfile_128x64``
     - 128 x 80 = 10,240
     - 64 x 80 = 5,120
   * - Commutator delays
     - Flops
     - 126 x 40 = 5,040, and 126 x 2 flag bits
     - 126 x 40 = 5,040 (K - 2 samples)
   * - Block tag queue
     - Flops
     - 24 x (``SIDE_W`` + 3)
     - 21 x (``SIDE_W`` + 3)
   * - Stage size queues
     - Flops
     - 15 x 3 = 45
     - 15 x 3 = 45

The reorder buffer is the only one above 1.5 times its minimum. Pairs come out
of the last stage in bit-reversed order and are written into a ring, so the
eighth pair of a K = 128 block lands 56 places past the block base while the
block before it is still being read. The ring therefore needs about 1.8 blocks,
and its address wraps at a power of two. The in-place scheme that gets by with
one block alternates the address order from block to block, which does not
hold once the size changes between blocks. Any depth from 65 to 128 pairs is
tiled from the same two macros.

The commutator delays stay shift registers. Below 4,096 bits ``ib_ram_1r1w``
builds a ring from flops with a write decoder and a read multiplexer, which is
larger than the shift register it would replace, and the longest delay (32
clocks of 80 data bits and two flags) holds 2,624 bits. Only the valid and
first flags travel beside the samples, because each stage queues the block
size once and counts the beat index from the first beat.

Synthesis bank buffers
~~~~~~~~~~~~~~~~~~~~~~

The input ring and the partial sums belong to each of the eight engines, and
the output queue and the prototype table are shared. The minimum is what the
function needs at full rate across every legal mode change.

.. list-table::
   :header-rows: 1

   * - Buffer
     - Built as
     - Bits
     - Minimum bits
   * - Input ring, per engine
     - 2 ``fakeregfile_128x64``
     - 128 x 80 = 10,240
     - 128 x 80 = 10,240
   * - Partial sums, per engine
     - 18 ``fakeregfile_64x64``
     - 2 x 64 x 570 = 72,960
     - 960 x 38 = 36,480
   * - Output queue
     - 28 ``fakeregfile_128x64``
     - 856 x 256 = 219,136
     - 840 x 256 = 215,040
   * - Prototype table
     - Flops
     - 2 x 1,024 x 16 = 32,768
     - 2 x 1,024 x 16 = 32,768

A frame enters the inverse FFT only once complete, so at P = 1 the ring holds
the K = 128 frame being read and the one being written. The output queue holds
the 840 samples that a K = 16 run at P = 1 puts out while the 960-sample tail
of a K = 128 run is flushed, plus 16 entries for the head skid and the pipeline
(a peak of 845 in ``sfb_full_rate``, ``make test``). The prototype keeps the two banks that
``TABLE_SWAP`` selects between.

The partial sums are the one buffer kept above 1.5 times its minimum. The
flush frees one sum a clock while a new run at P = 1 writes one, so about one
set of 15 x 64 sums is live at any time. The freed sums sit in the wrong banks,
though. The flush frees bank 14 first and bank 0 last while the new run fills
bank 0 first, and a new K = 16 run needs all 15 of its banks within 120 clocks
while a K = 128 tail frees one bank every 64 clocks, so up to 29 banks are in
use at once. Both also read in every clock. Reusing the freed sums would need
each bank in a RAM of its own with its own address map, which costs more area
than the nine macros of the second set. Each set packs the 15 banks of one
pair address into one 570-bit word.

Analysis filter bank buffers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The history and the held samples belong to each of the four lanes, and the
prototype table and the block queue are shared. The minimum is what the
function needs at K = 128 and N = 16.

.. list-table::
   :header-rows: 1

   * - Buffer
     - Built as
     - Bits
     - Minimum bits
   * - History, per lane
     - 32 ``fakeregfile_128x64``
     - 16 x 256 x 64 = 262,144
     - 4 x 1,024 x 32 = 131,072
   * - Held even samples, per lane
     - Flops
     - 4 x 32 = 128
     - 4 x 32 = 128
   * - Prototype table
     - Flops
     - 2 x 1,024 x 16 = 32,768
     - 2 x 1,024 x 16 = 32,768
   * - Block queue
     - Flops
     - 40 x 30 = 1,200
     - 32 x 30 = 960

The minimum history is the window of 8K samples of each of the four elements
on a lane. The history is the one buffer kept above 1.5 times its minimum.
After a change from N = 16, K = 128, P = 4 to a mode at full load the last
old frames' 256 clocks of work never drain, so every bank keeps the old frames
while the new mode appends behind them. The worst full-rate pair of modes
needs 448 samples per bank, 1.75 times the window. That is 224 words of 64
bits, which takes two 128-word macros, so the ring of 512 samples costs no
more macros than the need. A history word holds two consecutive samples of one
slot, which fills the 64-bit macros.

The prototype keeps the two banks that ``TABLE_SWAP`` selects between, and its
32 RAMs of 1,024 bits stay in flops. The block queue must hold the 256 clocks
of K = 128 work that never drain as K = 16 blocks of 8 beats (31 measured by
``afb_change``).

Beam-weighting buffers
~~~~~~~~~~~~~~~~~~~~~~

The engine fell from 635,226 to 457,373 cells. We split both versions by
module with one mapping outside the flow (Yosys with the default ABC script,
which counts 11 to 14% fewer cells than ``make synth``):

.. list-table::
   :header-rows: 1

   * - Part
     - Before
     - After
   * - Complex products of the 32 slots
     - 232,000
     - 192,000
   * - Segmented reduction and rounding
     - 112,000
     - 101,000
   * - Sample ring, its read multiplexers and the issue logic
     - 151,000 (120,000 in the 32 read multiplexers)
     - 79,000
   * - Output reorder
     - 40,000
     - 27,000
   * - Mode tables
     - 9,000
     - 6,000

The changes are:

- Each slot forms conj(w) x from three products, xr (wr - wi), wr (xi - xr)
  and wi (xr + xi), so the sums stay exact.
- The sample ring is built as 32 banks of two rows. The samples of a word lie
  within the 32 positions from its lowest one, so one rotation places them in
  a window and slot j picks from the first max(j, 15) + 1 entries of it.
- A segment of at most 16 products crosses at most one half-word boundary, so
  the scan runs inside each half in four levels. Only the first output of a
  half adds the open tail before it.
- The output ring is built as 16 banks of four rows, written and read through
  rotations.
- The mode tables take j mod N, j div N and the beam and bin of each slot from
  the one-hot decode of N and M.

The minimum below is what the function needs at full rate over every sequence
of legal modes (see the input queue bound in the architecture).

.. list-table::
   :header-rows: 1

   * - Buffer
     - Built as
     - Bits
     - Minimum bits
   * - Input queue
     - 24 ``fakeregfile_128x64``
     - 512 x 337 = 172,544
     - 496 x 337 = 167,152
   * - Ring write register
     - Flops
     - 337
     - 337
   * - Sample ring
     - Flops
     - 64 x 40 = 2,560
     - 60 x 40 = 2,400
   * - Output ring
     - Flops
     - 64 x 40 = 2,560
     - 47 x 40 = 1,880

The input queue minimum is the bound on the backlog that mode changes can
leave (``architecture.rst``, Unit notes). It was 217 beats when only single
changes from a steady mode were bounded, and the queue had 256 beats in 12
macros. A word needs up to 60 samples before the pair it waits
for is complete (N = 15, M = 1). The output ring holds at most one pair waiting
to leave, the 16 outputs of one word and a partial pair of 15, because issue
waits while the issued words are more than one pair ahead of the output
(``bwe_burst`` overran the ring of the old engine without this rule).

The queue depth is rounded up to a power of two. Any depth from 385 to 512
beats is tiled from the same four rows of six macros, so the rounding costs no
macro. The ring write register holds a taken beat for the clock in which the
word issued with it reads the ring, so that the ring room can count from the
word after the issue.

Calibration and corner-turn buffers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The minimum is what the function needs at N = 16 and K = 128, which is legal
with training off.

.. list-table::
   :header-rows: 1

   * - Buffer
     - Built as
     - Bits
     - Minimum bits
   * - Calibration coefficients
     - 16 ``fakeram7_256x32``
     - 16 x 256 x 32 = 131,072
     - 2 x 16 x 128 x 32 = 131,072
   * - Corner-turn ring
     - 20 ``fakeregfile_128x64``
     - 512 x 320 = 163,840
     - 448 x 320 = 143,360
   * - Corner-turn frame queue
     - Flops
     - 32 x 23 = 736
     - 25 x 23 = 575

Calibration keeps the two banks that ``TABLE_SWAP`` selects between, with one
coefficient per element and bin. The corner turn frees a frame's space after
its last read, and reading starts when the frame's last slot starts. At
N = 16, K = 128 and P = 4 the ring therefore holds the 256 beats of the frame
being read and the 192 beats of the next frame written before that read ends,
(2S - 1) K/2 beats in all. The frame queue holds the 25 small frames that can
wait behind a large one after a mode change.

The ring was built as eight RAMs of 512 x 40 bits, one per lane and pair half,
which left 24 bits of every macro word unused and took 32 macros. The eight
always share their addresses, so the ring is now one RAM of 320-bit words in
20 macros, 3,370 um^2 less without the halos. ``ctn_full_rate``, ``ctn_mode_change``, ``top_smoke`` and
``top_n16_k64_m4_p4`` pass with it (``make test``), the three conservation
proofs pass at their depths (``make formal``), and mutant M24 is still killed.

Weight store buffers
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Buffer
     - Built as
     - Bits
     - Minimum bits
   * - Weight banks
     - 32 ``fakeregfile_128x64``
     - 2 x 16 x 128 x 64 = 262,144
     - 2 x 4,096 x 32 = 262,144
   * - Solver write queue
     - Flops
     - 4 x 45 = 180
     - No bound without a ready

The banks hold exactly the two banks of 4,096 weights. Each bank is 16 RAMs of
128 x 64 bits, and RAM i holds slots 2i and 2i + 1 of every word. All slots of
a bank read the same word. A host or solver write drives the write mask of its
own half, and a gather writes both halves. The macros' bit mask takes the
write mask, so no write reads the RAM first. One slot a RAM took 64 macros,
each using 32 of its 64 bits, and the pairs save 32 macros, about 14,900 um^2
per block with the halos.

A solver write waits in the queue while a host write lands in the same pair
RAM. The solver can write in every clock, so each such host write during a
refresh leaves one more entry behind, and no depth bounds the queue until the
solver port has its ready (``wst_slv_wr_ready``).

Egress buffers
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Buffer
     - Built as
     - Bits
     - Minimum bits
   * - Lane FIFO, per lane
     - 1 ``fakeregfile_64x64`` and flops
     - 64 x 66 = 4,224
     - 64 x 66 = 4,224
   * - Read skid, per lane
     - Flops
     - 3 x 66 = 198
     - 2 x 66 = 132

The FIFO depth of 64 beats is part of the specified stall allowance
(``doc/interface.rst``). The skid covers the clock of RAM read latency, and its
third entry lets the fetch decision use registered counts. An entry holds the
I/Q samples of two beams and the ``sof`` and ``upper`` flags. The flags used to be
the 65th and 66th bits of the RAM word and took a second macro per lane. They
now sit in a RAM of 64 x 2 bits of their own, which stays in flops, so the
four lanes take 4 macros instead of 8. That saves 936 um^2 of macros without
their halos for 3,185 more cells of flops and read multiplexers, about
450 um^2 at the unit's average cell area. ``egress_p1``, ``egress_p2`` and the
top-level tests above pass with it, and mutant M05 is still killed.

Training buffers
~~~~~~~~~~~~~~~~

The training buffers and the state store are sized for the modes that may
train. Rule 9 limits K N (N + 1)/2 to 8,704, so the largest frame that trains
has N K = 1,408 (N = 11, K = 128), and the most u entries, K N (N - 1)/2 =
7,680, come at N = 16, K = 64.

.. list-table::
   :header-rows: 1

   * - Buffer
     - Built as
     - Bits
     - Minimum bits
   * - Training samples, per chain
     - 10 ``fakeregfile_128x64``
     - 192 x 320 = 61,440
     - 2 x 704 x 40 = 56,320
   * - Row energies, per chain
     - 2 ``fakeregfile_64x64``
     - 64 x 88 = 5,632
     - 2 x 64 x 44 = 5,632
   * - Energy accumulator
     - 2 ``fakeregfile_64x64``
     - 64 x 88 = 5,632
     - 64 x 88 = 5,632
   * - State d and q banks, 16
     - 16 ``fakeregfile_128x64``
     - 16 x 128 x 64 = 131,072
     - 1,408 x 38 = 53,504
   * - State u banks, 16
     - 80 ``fakeregfile_128x64``
     - 16 x 640 x 48 = 491,520
     - 7,680 x 48 = 368,640
   * - Exponents and traces
     - Flops
     - 128 x 46 = 5,888
     - 128 x 46 = 5,888
   * - Sweep flags
     - Flops
     - 128
     - 128

Each chain keeps two buffers of the bins of its parity. At N = 11 a frame
takes three slots of four lanes, so a buffer holds 768 samples per chain for
the 704 it needs. The accumulator keeps the partial energy of each of the 64
pairs of a K = 128 frame from one slot to the next. The u banks hold 640
entries per PE, because PE i keeps N - 1 entries per bin for rows i and
N - 1 - i, and 64 bins at N = 11 need 640. Their words use 48 of the 64 macro
bits.

The d and q banks are the one buffer kept above 1.5 times its minimum, at 2.4
times. Two reasons add up:

- Each word keeps q = 1/d (26 bits) beside the 38 bits of d, so a visit needs
  no reciprocal of the stored d. With the 18-bit mantissa the pair fills one
  64-bit macro word, so each bank is one macro. The 24-bit mantissa made the
  word 70 bits and took two.
- Every PE reads its own bank in the same clock, and PE i holds rows i and
  N - 1 - i of every bin of its chain. A bank therefore needs 128 entries for
  K = 128, although at N = 11 only PEs 0 to 5 of a chain hold rows, so the 16
  banks hold 2,048 entries for the 1,408 needed.

Training array area
~~~~~~~~~~~~~~~~~~~

The design budget of the array is 1.3 million cells for its 16 PEs and their
glue, about 80,000 per PE. Two rounds of work took one PE from 166,350 to
107,837 cells (``make synth-ib_sgr_pe``, flat): the structure first, to
131,615, and then the 18-bit PE float mantissa that the wordlength study
chose. The table gives the PE by part as it was before both, from
``make synth-ib_sgr_pe SYN_UNITS=ib_sgr_pe SYNTH_HIERARCHICAL=1``, which keeps
every submodule. That run is 173,513 cells against 166,350 for the flat run,
because no logic is merged across the module boundaries.

.. list-table::
   :header-rows: 1

   * - Part
     - Cells
     - Flops
     - Contents
   * - Forward queue
     - 3,964
     - 910
     - 16 elements and their visit tags (the unit default)
   * - Scheduler and backward queue
     - 2,829
     - 221
     - Visit choice, issue and pop stages, row table lookups
   * - State reads
     - 8,407
     - 1,640
     - Read sequencing, the d working copy (16 x 74 bits in flops) and the
       two u and z macros
   * - x stream
     - 21,658
     - 1,097
     - The complex product of the visit head and u (eight partial products)
       and the backward solve sum
   * - y of the backward solve
     - 17,611
     - 632
     - A float multiply (3,697), the complex product ``z (q r).m`` and the
       scaling
   * - Scalar path
     - 39,902
     - 4,255
     - Squares, lam(ds), kx products, the weight sum, and the delay lines
       that carry x_j, pf(p), gam, lam(ds), d' and the flags to their stages
   * - Float multipliers of the scalar path
     - 14,788
     - 440
     - Four of 3,697 cells each
   * - Reciprocal units
     - 24,692
     - 1,040
     - Two, for gam and q'
   * - u update
     - 23,092
     - 762
     - The complex product ``kx x'`` (eight partial products), scaling and
       saturation
   * - u update delay
     - 16,570
     - 3,168
     - A ring of 32 x 96 bits in flops
   * - Total
     - 173,513
     - 14,165
     -

We removed the structural waste below. None of it changes a result or a
schedule, and the unit tests stay bit-exact.

- The delay of x' and u before the u update was a ring in flops with a write
  enable and a 32-way read multiplexer on every bit, 13,400 cells beside its
  3,168 flops. Every element is read exactly DELAY + 1 clocks after it is
  written, so it is now a shift line of 27 x 96 flops that moves every clock.
- A backward solve visit needs neither kap nor kx, and y needs exactly a float
  multiply and a complex product of a stream word and a mantissa. y now uses
  the kap multiplier and the kx partial products of the scalar path, whose
  operands are switched by the phase, which changes only while the array is
  empty. That removes the y multiply and its four partial products.
- The delay lines of the scalar path and of the reciprocal units shifted only
  under the valid of the stage before, which costs a multiplexer per bit
  because the library has no enable flop. Every stage is read only under its
  own valid, so the lines now shift every clock. About 3,500 bits lose their
  multiplexer.
- Each square ``|x_j|^2`` was two 24 x 13 partial products per part. With a
  part written as ``h 2^12 + l`` it is now ``h^2``, ``h l`` and ``l^2``, three
  quarters of the partial products.

The flat ``make synth-ib_sgr_pe`` gave 131,615 cells after these changes,
against 166,350. A run with every change but the shift line, when the delay
was still a ring of 27 entries, gave 142,586. The hierarchical split was not
repeated after the changes, so the parts after are not measured.

We then carried the study's mantissa into the RTL. ``PF_M_W`` fell from 24
to 18 bits (``doc/wordlength.rst``), and every multiplier that takes a
mantissa shrinks with it:

- the four PE float multipliers, from 24 x 24 to 18 x 18 bits;
- the two reciprocal units, whose seed, Newton steps and remainder test now
  use the narrowest widths that stay exact over all 2^17 mantissas (the
  four products went from 15 x 18, 24 x 20, 17 x 18 and 25 x 24 bits to
  14 x 16, 18 x 15, 11 x 6 and 19 x 18);
- the kx products, a stream part times the 18-bit mantissa of kap, which
  also form the y products of the backward solve;
- the u update, whose kx operand falls from 26 to 20 bits.

The stream, u and d keep their widths. The delay lines that carry pf(p)
and gam and the d working copy lose 6 bits a word. The stored d and q
word falls from 70 to 64 bits, so the state store takes 96 macros instead of
112.

``make synth-ib_sgr_pe`` now gives 107,837 cells, 12,354 of them flops, with
140 ps of slack at 480 MHz. The worst path runs from the pop index of the
forward queue into the stream's partial products, where the reciprocal held
the worst path before with 5 ps. The complex products of the x stream and
the u update could each drop a fourth of their partial products with the
three-multiply form, at the cost of a pre-add in the clock of the head
multiplexer, and were left as they are.

The standalone PE run has the default queue depths (16 forward and one
backward entry). In the array the forward queue of PE i holds 16 - i + 6
entries (32 at PE 0) and the backward queue ``max(i + 1, 15 - i)``, so a
chain holds 250 entries against the 136 of eight standalone PEs. At about
248 cells an entry (the forward queue above) the difference is about 56,500
cells for the array. The six extra forward entries and the second row of PE
0 only pace the solve rows, and the backward depths beyond i + 1 only hold the
returning backward solve stream. These 114 entries a chain are the whole
difference. We kept them, because a backward visit reserves room for its
whole output and the solve pacing sets the refresh time.

The ranges of the adaptive core then grew (``doc/wordlength.rst``, Ranges of
the adaptive core): the stream from 24 to 27 bits and u from 24 to 29. The
x stream product is now 27 x 29 bits, formed as quarter products of about
14 x 15 bits in the first stage and summed in the second, so the pipeline
offsets stay. Splitting u alone into halves (27 x 15 bit products) saved about
3,000 cells but missed the clock by 75 ps on the pop index path. The PE grew
by 14.7% to 123,641 cells, 13,266 of them flops, and meets with 82 ps at its
ports and 200 ps inside (``make synth-ib_sgr_pe``).

The array is therefore about 2.07 million cells: 30,982 for ``ib_sgr``
without PEs, 16 PEs of 123,641 and about 63,000 (estimated) for the deeper queues at
the wider stream. That is about 0.8 million over the budget, and we need a
PE of about 76,000 cells to meet it. The largest parts are the complex
products of the x stream and the u update, the delay lines in flops (the x_j
line of the scalar path and the u update line) and the deeper solve queues. Each delay line is below the 4,096 bits at which the
RAM wrapper maps to a macro.

Findings
--------

The designers own the fixes below. No unit RTL was changed for synthesis
unless the row says so.

.. list-table::
   :header-rows: 1

   * - Unit
     - Path
     - Slack
     - Cause and fix
   * - ``ib_afb``
     - ``u_wr.wr_lane_addr_s2`` to the write address of every history macro,
       and the lane write data to 64 macros each (135 nets)
     - -709 ps, now 352 ps
     - One register drove 257 macro pins unbuffered. Fixed in the RTL: each
       lane registers its own copy of the write address and data, and a
       history word holds two samples, so a copy drives the 32 macros of one
       lane and no net is cut. These 284 nets (160 fF each) still break the
       slew and capacitance limits of the flop, which the placed repair fixes
       with a buffer. Each runs from a flop straight to macro pins and is far
       from critical.
   * - ``ib_sfb_engine``
     - ``coef_s3`` to ``prod_im_lo_s4``
     - Fixed, 511 ps
     - The 16 x 11 partial product takes 1,500 ps after the port, which the
       833 ps input budget does not leave. Inside ``ib_sfb`` the register
       drove about 340 multiplier inputs spread over the eight engines, which
       closes only if placement keeps that net short. Each engine now
       registers its own copy (``coef_s4``) and multiplies from it, so the
       register in ``ib_sfb`` drives eight flops. The synthesis latency grows
       by one clock.
   * - ``ib_bwe``, ``ib_wst``, ``ib_egress``, ``ib_sfb_engine``, ``ib_trn``,
       ``ib_tst``
     - Input ports straight to macro pins (``addr_s7`` in the engine)
     - -20 ps hold
     - The macro hold time is 50 ps and the input minimum is 30 ps. Hold
       repair after clock tree synthesis adds the delay. No RTL change.
   * - ``ib_bwe``
     - ``scan_re_q`` and ``scan_im_q`` in ``ib_bwe_sum``
     - not run, now runs
     - Each was an unpacked array of 6 x 32 words of 42 bits (8,064 bits), so
       Yosys inferred a memory and the flow refused it. Fixed in the RTL: each
       scan level is a packed array of its own width, and
       ``make synth-ib_bwe`` runs with the default memory limit.
   * - ``ib_bwe``
     - ``wst_bwe_gen`` through the bank select to ``bwe_wst_rd_sel``
     - -240 ps, now gone
     - A combinational feedthrough, which the unit budgets leave no time.
       Fixed in the RTL: the engine registers the beam of each slot with the
       address (``bwe_wst_rd_beam``), and ``ib_wst`` picks each slot's bank
       from its own ``gen_q`` in the clock of the read, so read data timing
       and the frame rules stay as they were. From the engine's beam register
       to the read enables of the store the path has 1,719 ps of slack, 730 ps
       at the engine's output plus 989 ps from the store's input, and
       ``gen_q`` to the read enables inside ``ib_wst`` has 1,645 ps. The worst
       net between the two units is now the read data, at 835 ps (734 ps plus
       101 ps).
   * - ``ib_bwe``
     - ``u_sum.scan_im_q`` to ``u_sum.carry_im_q`` (and the real part)
     - +21 ps, now gone
     - The 42-bit running carry add closed only before wires were added.
       Removed in the RTL. A segment never spans a whole word, so a word's open
       tail is only added to the first output of the next word and there is no
       running sum. That add, and the one that joins the two halves of a word,
       is split into a 20-bit and a 21-bit half over two stages. The worst
       register path is now a scan add at +132 ps, which ABC maps as a
       ripple chain because it meets the 2,083 ps target. Every scan level of
       the old engine had the same add.
   * - ``ib_bwe``
     - ``iss_last_gen_q`` through the queue pop to ``in_rd_ptr_q[9]``
     - +17 ps
     - The path runs from the issue state through the ring room and the pop
       into the increment of the queue's read pointer. The 512-beat queue
       added a bit to the pointers, and the slack fell from 81 ps with the
       256-beat queue. It meets, and the RTL is unchanged.
   * - ``ib_wst``
     - Weight banks
     - size, fixed
     - The 64 bank RAMs are 128 x 32, exactly 4,096 bits, so the wrappers kept
       them in flops (265,676 flops and 1.5 million cells, a third of the
       block). The wrappers now tile arrays of 4,096 bits or more from
       macros, so they are 64 ``fakeregfile_128x64`` and the store fell to
       21,019 cells. With two slots a RAM they are 32 macros and the store
       is 16,729 cells.
   * - ``ib_trn``
     - ``slv_trn_hold`` through the offer mask to ``trn_sgr_offer``
     - -262 ps, now gone
     - A combinational feedthrough from the solver's hold input to the offer
       that the array reads, which the unit budgets leave no time. Fixed in
       the RTL: the decimator masks late buffers with a registered copy of
       the hold (``architecture.rst``, Update boundaries, gives the reason it
       admits nothing late), and the solver is unchanged. Under the present
       budgets the worst path of ``make synth-ib_trn`` ran from
       ``ctrl_dp_clear``, at the block-wide 1,450 ps, into ``avail_q`` at
       -90 ps, because the row drop took the frame start with the clear in
       it. The clear has priority there, so the drop now uses the frame
       start without it. The update period then reached ``since_q`` through
       a 16-bit carry chain behind the unit input (-11 ps), and the period
       is now registered before the compare. The unit meets with 94 ps.
       Before ``repair_design`` the netlist is at -247 ps, because
       ``older_q`` drives its loads unbuffered.
   * - ``ib_tst``
     - ``sgr_tst_adm_req`` to ``energy_bits_s1_q`` in ``ib_tst_adm``
     - +138 ps
     - The bit length of the 44-bit row energy is found in the clock the
       admission request arrives, which uses all but 138 ps of the 1,250 ps
       input budget (50 ps in the earlier run, with the same logic). It meets,
       and the path between the units also has the output slack of the
       array's request register.
   * - ``ib_sgr``
     - ``slv_sgr_hold`` to ``sgr_slv_rd_en``, ``sgr_trn_take`` and
       ``sgr_trn_rd_en``
     - -704 ps, now gone
     - A combinational feedthrough from the solver's hold input into the
       takes and reads of the array. Fixed in the RTL: takes and reads are
       routed by a registered copy of the hold, which is the hold of the
       clock their row was admitted in. The outputs now have 476 ps. With
       only that change the worst path was the hold into the offer
       multiplexer ahead of the bin choice (-33 ps, through 230 ps of fanout
       buffers), so the registered copy now selects the offer as well and
       admission pauses for the clock of a hold change.
   * - ``ib_sgr``
     - ``trn_sgr_offer`` and ``slv_sgr_avail`` to ``candidate_q`` in
       ``ib_sgr_adm``
     - -72 ps, now 386 ps
     - The round-robin bin choice searched the 64 bins of an offer in the
       clock it arrived. Fixed in the RTL: the idle bins on offer are
       registered first and searched in the next clock, and the choice is
       still checked at the take. Takes of a chain are at least N + 2 clocks
       apart, so the choice sees every take before the next one. The worst
       path of ``make synth-ib_sgr`` was then the offer through that check to
       the row table at 386 ps, and the worst register path was inside the
       1/lambda reciprocal at 479 ps. With the 18-bit mantissa the worst
       path runs from the offer to the admission's busy flags at 382 ps, and
       the reciprocal's remainder test has 633 ps.
   * - ``ib_sgr_pe``
     - ``back_phase``, ``cfg`` and the room inputs through the visit choice to
       ``out_reserve_dest``, ``out_push_data`` and the other outputs
     - -1,179 ps, now gone
     - Combinational paths from the chain and the neighbouring PEs through the
       PE to its outputs. Fixed in the RTL without a change of schedule: the
       reservation leaves through a register and the producer adds its own
       pending reservation to the room it needs, the PE registers the
       solver's hold and phase and the final flag of its configuration, and
       the row of a d write is looked up a clock ahead. No PE output now
       depends on a PE input in the same clock.
   * - ``ib_sgr_pe``
     - Arithmetic between a register and a port
     - -854 ps, now met
     - Fixed in the RTL without a change of schedule:

       - ``out_push_data``: x' is formed in the stage 2 product sum instead
         of a subtract after the stage 3 registers. With ``E = x_i 2^b``,
         ``x_i - rnd(s, b) = (E - s + 2^b - 1) >> b``, which is one more
         operand and inverted partial products, so the sum stays one adder
         tree. The output leaves through the saturation only, and its
         select is the output line's own valid rather than the phase
         register.
       - ``w_wr_value``: the alignment, add and normalization of the weight
         sum share stage 7, so the weight leaves from a register and still
         reaches the row table at stage 8.
       - ``rows`` into the shift stage: the row fields are registered as
         they leave the row table and d is shifted a stage later. The shift
         joins the exponent offset of the second float product instead of
         the first, which gives the same sum of exponents, and lam(ds) is
         one stage shorter in its delay line.
       - ``cfg`` and ``prev_room`` to the u read address: both queues'
         first u addresses are formed ahead of the visit choice, which then
         only selects.
       - ``out_announce_dest`` and ``out_announce_tag`` leave from a
         register of their own.

       With these the first run met on every listed path, and the worst path
       was ``rows`` through the row's linv into the kap multiplier that y now
       shares (-428 ps). The y multiply had always taken linv from the row
       table in the clock of the head pop, and that path was hidden behind the
       worse ones. The PE now reads linv a clock ahead, beside the row tag of
       the visit. ``make synth-ib_sgr_pe`` then met with 5 ps on its worst
       path, the remainder test multiply inside the reciprocal of gam. With
       the 18-bit mantissa that multiply is 19 x 18 bits, and the PE meets
       with 140 ps, from the forward queue's pop index into the stream's
       partial products.
   * - ``ib_slv``
     - ``ctrl_slv_eps`` and ``tst_slv_trace`` to the first product of the
       loading value
     - -436 ps, now gone
     - The trace was normalized and multiplied in the clock the store
       answered. Fixed in the RTL: the normalized trace and eps are
       registered first, so the loading value takes one more clock.
   * - ``ib_slv``
     - ``read_q`` in ``ib_slv_fetch`` to ``slv_stg_req_valid``
     - -454 ps, now gone
     - The fetch room compared the least of two read counts, plus two, with
       the fetch count after the register. Fixed in the RTL: the limit is
       registered from the next read counts, so the request leaves through
       two compares.
   * - ``ib_slv``
     - ``u_out`` counts to ``slv_sgr_avail``
     - -336 ps, now gone
     - The weight queue room was three subtracts and a compare ahead of the
       offer decode. Fixed in the RTL: the room is registered from the next
       counts.
   * - ``ib_slv``
     - ``u_over_n`` through the floor compare to ``slv_sgr_rcp_value``
     - -307 ps, now gone
     - Fixed in the RTL: the reciprocal operand leaves through a register,
       and its answer is read a clock later. The first run of
       ``make synth-ib_slv`` had 59,500 cells and -454 ps. After the four
       fixes the worst path was the fetch count to ``slv_stg_req_valid`` at
       95 ps, and the worst register path the first product of the loading
       value at 757 ps. With the 18-bit mantissa the unit is 52,156 cells,
       and its worst path runs from the fetch's offer flags to
       ``slv_sgr_avail`` at 55 ps.
   * - ``ib_ctrl``
     - ``trn_ctrl_boundary``, ``dmp_ctrl_sdump_busy``,
       ``dmp_ctrl_wdump_busy``, ``slv_ctrl_busy``, ``slv_ctrl_scan_busy``
       and the APB inputs through the take of ``ib_ctrl_job`` to
       ``ctrl_trn_take``
     - -746 ps, now gone
     - A combinational feedthrough. ``ctrl_trn_take`` was the scheduler's
       ``take``, decided in the clock that the boundary and the busy flags
       arrive, and ``ib_trn`` acted on it in the same clock. Fixed in the RTL:
       the take leaves ``ib_ctrl`` from a register, and ``ib_trn`` marks the
       boundary a clock later. ``ctrl_dp_hold`` and ``ctrl_job_clear`` also
       leave from flops loaded from their next state. The block-wide nets
       then missed their 200 ps driver budget by up to 71 ps, because the
       only library flop with an asynchronous reset has a single-drive
       inverted output and the inverter behind it drove the port. Each such
       net now leaves straight from a flop that holds its inverse. That
       flop's own drive into the 18.5 fF port load takes 201 ps, so the unit
       still misses by 1 ps (``doc/known_issues.rst``).
   * - ``ib_slv``
     - ``ctrl_dp_clear`` through the drop into the weight queue room, and
       through the fetch count to ``slv_stg_req_valid``
     - -169 ps, now gone
     - Under the block-wide budget the clear left 633 ps in the unit. Fixed
       in the RTL: the room is formed for each case of drop and restart and
       the clears select it at the register, and the request leaves from two
       flags that hold the fetch compares. The offer, row and weight to the
       array leave from registers loaded from the next state. The unit meets
       with 12 ps, on ``job_q`` to ``slv_stg_req``.
   * - ``ib_scn``
     - ``ctrl_dp_clear`` and ``ctrl_job_clear`` to ``tx_dir_q``
     - +4 ps
     - Both clears are block-wide nets with 633 ps for the receiving unit,
       and they pass the direction logic before the register. It meets
       without wires.

Not run
-------

- ``ib_sgr`` as one netlist. The flat run did not finish in 50 minutes, and a
  run that keeps the PE modules cannot name them, because every instance gets
  a module of its own. The paths between the PEs and the rest of the array
  are timed only through the port budgets of the PE run.
- ``ib_top`` as one netlist, for the size reason given above.
- A passing ``make synth`` over the whole default list. The units were run
  one at a time with ``make synth-<unit>``, and not all on the same tree.
- ``ib_sfb`` with its engines. The paths between ``ib_sfb`` and its engines
  are timed only through the port budgets of the engine run.
- Placement, wires and the fast corner. Hold is checked at the slow corner
  only, with fast-corner input minimums.
