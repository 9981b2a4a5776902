Known issues
============

Every feature not yet built, missed or unmeasured target, failing test and
known weakness is listed here with its reason. No test in ``make test`` fails
today.

Features not built
------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - Training decimator, SGR training array, state store, diagonal loading,
       steering generator, weight solver
     - The adaptive core follows the main path. ``ib_wst`` already has the
       solver write port, tied off at the top.
   * - Spectrum scan, AXI4 writer, job scheduler and their registers
     - Not built. The AXI4 master ports exist and stay idle.

Targets not measured or not met
-------------------------------

.. list-table::
   :header-rows: 1

   * - Target
     - Status
   * - Full weight refresh within 20,000 cycles; SINR within 0.5 dB and
       residual interference within 1 dB with adapted weights; Capon peaks
       within one grid step
     - Not measured, because they need the adaptive core. The fixed-point
       chain alone loses 0.14 dB against float64 weights (``make study``).
   * - 90% line and branch coverage, with the test plan's cover points
     - Missed for branches. ``make coverage`` measures 99.6% of lines and 89.0%
       of branches over all tests, with no exclusion. Most missed branches are
       per-bit conditions in ``ib_fft_stage`` and ``ib_wst``. There is no test
       plan with cover points yet. The target is not a CI gate until it is
       met, because a failing gate would stop every landing.
   * - Timing at 480 MHz, slow corner, before placement (``make synth``,
       unit by unit)
     - Not met yet. ``ib_bwe`` is refused by the flow as written (two unpacked
       pipeline arrays become memories) and has a -240 ps feedthrough from
       ``wst_bwe_gen`` to ``bwe_wst_rd_sel``; ``ib_afb`` shows -709 ps on an
       unbuffered write address into 257 macro pins; ``ib_sfb_engine`` shows
       -268 ps on a port budget. No RTL fix has been tried yet. The fixes are
       listed in ``doc/synthesis.rst``.
   * - Whole-block synthesis, layout, fast corner
     - Not run. The block is about 4.5 million cells, too large for one run
       here, so ``make synth`` works unit by unit.

Weaknesses
----------

- The conservation proof is bounded (depth 48 for order, 36 for data), at K = 16
  and N <= 8, with one generation change, no soft reset and no table traffic.
  The data proof checks lanes 0 and 3; lanes 1 and 2 are taken to behave alike.
  Calibration arithmetic is cut from the proof and RAMs start at zero.
- The reference model does not model a soft reset under traffic, the timing of
  the effective freeze and override masks, or egress drops. The top-level reset
  and overflow tests check those by the testbench's own rules, and the reset
  tests use scenarios without mode changes in the run.
- The analysis history is 1 Mbit (16 x 512 words per lane), about twice the
  plan, and the synthesis banks hold 1.23 Mbit of partial sums and a 264 kbit
  output queue. Both were needed for no loss across mode changes at full rate.
  Merging lanes or beams into wider RAMs would cut the macro count.
- Each FFT is about 62,000 cells, half of them delay-line flops, and the block
  has twelve.
- Round half up biases every forward FFT bin by about half an LSB, so a forward
  and inverse pair is off by up to 81 LSB of 2^-18 at K = 128. The
  reconstruction target holds with 12 dB to spare.
- The corner turn cannot stall its source; traffic outside the unit rules would
  overwrite unread data and only its checker would report it.
- If MODE0 or MODE1 change between PREPARE and COMMIT, the new shadow is
  committed while weights written in between followed the prepared layout.
  This is not refused.
