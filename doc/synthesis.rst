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

We synthesize unit by unit. The whole block is about 4.4 million cells and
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
     - 4,663
     - none
     - 450
     - 450
     - 1,167
     - 22
   * - ``ib_ingress``
     - 6,432
     - none
     - 331
     - 331
     - 1,354
     - 37
   * - ``ib_afb``
     - 448,043
     - 128 ``fakeregfile_128x64``
     - 352
     - 352
     - 352
     - 42
   * - ``ib_fft`` (one of four)
     - 72,771
     - 2 ``fakeregfile_128x64``
     - 576
     - 576
     - 576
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
     - 457,373
     - 6 ``fakeregfile_64x64``
     - -240
     - -240
     - 85
     - -20
   * - ``ib_wst`` (see below)
     - 1,507,467
     - none
     - 490
     - 490
     - 1,216
     - 26
   * - ``ib_sfb`` without engines
     - 201,879
     - 28 ``fakeregfile_128x64``
     - 734
     - 734
     - 1,256
     - 57
   * - ``ib_sfb_engine`` (one of eight)
     - 153,287
     - 4 ``fakeregfile_128x64``, 18 ``fakeregfile_64x64``
     - 489
     - 489
     - 489
     - -20
   * - ``ib_egress``
     - 5,565
     - 8 ``fakeregfile_64x64``
     - 693
     - 693
     - 1,511
     - -20
   * - ``ib_trn``
     - 53,358
     - 20 ``fakeregfile_128x64``, 6 ``fakeregfile_64x64``
     - 237
     - 237
     - 485
     - -20
   * - ``ib_tst`` (see below)
     - 83,336
     - 112 ``fakeregfile_128x64``
     - 51
     - 51
     - 527
     - -20
   * - ``ib_sgr``
     - not finished
     - none
     - not run
     - not run
     - not run
     - not run

With four FFTs and eight engines the units add up to about 4.4 million cells
and 540 macros. That sum leaves out ``ib_sgr``, whose synthesis did not finish,
and takes ``ib_wst`` from its run before its banks moved to macros. The partial
sums of the engines take 144 macros, two sets of nine per engine, and the
state store takes 112. The RAM macros of the units run are:

.. list-table::
   :header-rows: 1

   * - Macro
     - Count
     - Used by
   * - ``fakeregfile_128x64``
     - 360
     - ``ib_afb`` (128), ``ib_tst`` (112), ``ib_ctn`` (32), engines (32),
       ``ib_sfb`` (28), ``ib_trn`` (20), FFTs (8)
   * - ``fakeregfile_64x64``
     - 164
     - engines (144), ``ib_egress`` (8), ``ib_bwe`` (6), ``ib_trn`` (6)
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

The minimum below is what the function needs at full rate across every legal
mode change.

.. list-table::
   :header-rows: 1

   * - Buffer
     - Built as
     - Bits
     - Minimum bits
   * - Input queue
     - 6 ``fakeregfile_64x64``
     - 64 x 337 = 21,568
     - 32 x 337 = 10,784
   * - Sample ring
     - Flops
     - 64 x 40 = 2,560
     - 60 x 40 = 2,400
   * - Output ring
     - Flops
     - 64 x 40 = 2,560
     - 47 x 40 = 1,880

The input queue minimum is the backlog of one frame sent at one beat a clock
(N = 4, M = 8, K = 128). A word needs up to 60 samples before the pair it waits
for is complete (N = 15, M = 1). The output ring holds at most one pair waiting
to leave, the 16 outputs of one word and a partial pair of 15, because issue
waits while the issued words are more than one pair ahead of the output
(``bwe_burst`` overran the ring of the old engine without this rule).

The input queue is the one buffer kept above 1.5 times its minimum. After a
mode change the corner turn can release queued frames back to back, and we
have not bounded that backlog below 64 beats. A queue of 32 beats would take
eight ``fakeregfile_32x46`` instead of six ``fakeregfile_64x64`` and save about
700 um^2 of the 2,370 um^2 that the macros and their halos cover.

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
   * - ``ib_bwe``, ``ib_egress``, ``ib_sfb_engine``
     - Input ports straight to macro write data (``addr_s7`` in the engine)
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
     - -240 ps
     - A combinational feedthrough, and the unit budgets leave a feedthrough
       no time. At the top level the path runs from ``gen_q`` in ``ib_wst``
       through this select and back into the RAM read enables of ``ib_wst`` in
       one clock, which should close but ties the two units together. Not
       fixed. A select registered with the read address comes from the flags
       of the clock before the read, but the flags change at the frame pulse,
       and at full load (N = 16, M = 4, P = 4) a frame's first read follows
       its pulse by one clock with no clock to spare. The fix needs
       ``ib_wst``: the engine sends the beam of each slot, registered with the
       address, and the store looks up its own generation. Read data timing
       and the frame rules stay as they are.
   * - ``ib_bwe``
     - ``u_sum.scan_im_q`` to ``u_sum.carry_im_q`` (and the real part)
     - +21 ps, now gone
     - The 42-bit running carry add closed only before wires were added.
       Removed in the RTL. A segment never spans a whole word, so a word's open
       tail is only added to the first output of the next word and there is no
       running sum. That add, and the one that joins the two halves of a word,
       is split into a 20-bit and a 21-bit half over two stages. The worst
       register path is now a 39-bit scan add at +85 ps, which ABC maps as a
       ripple chain because it meets the 2,083 ps target. Every scan level of
       the old engine had the same add.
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

- ``ib_sgr`` to the end. Its synthesis was still in technology mapping after
  about 40 minutes, so the array has no cell count or slack yet.
- ``ib_tst`` again after its table path was registered. Its row is from the
  run before that change, whose worst path started at the ``sgr_tst_gen`` input.
- ``ib_top`` as one netlist, for the size reason given above.
- A passing ``make synth``. It fails on the budget path of ``ib_bwe``
  described above.
- ``ib_sfb`` with its engines. The paths between ``ib_sfb`` and its engines
  are timed only through the port budgets of the engine run.
- Placement, wires and the fast corner. Hold is checked at the slow corner
  only, with fast-corner input minimums.
