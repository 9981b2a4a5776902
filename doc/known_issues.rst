Known issues
============

Every feature not yet built, missed or unmeasured target, failing test and
known weakness is listed here with its reason. The failing tests below are
marked ``known_issue`` in their manifests, so they run in ``make test`` but do
not fail it.

Features not built
------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - Diagonal loading, steering generator, weight solver, job scheduler and
       refresh commit
     - The training half of the adaptive core is built; the solving half
       follows it. ``ib_wst`` has the solver write port, tied off at the top.
   * - Spectrum scan, AXI4 writer and their registers
     - Not built. The AXI4 master ports exist and stay idle.

Failing tests
-------------

.. list-table::
   :header-rows: 1

   * - Test
     - Reason
   * - ``top_n13_k32_m4_p4``, ``top_train_n13_k32``
     - N = 13, K = 32, M = 4, P = 4 is legal, but the beam-weighting checker's
       ``a_in_room`` fires at 36.8 us: the engine's input queue overflows in
       this mode. It reproduces with training off, so it is a fault of the
       main path, not of the training core. Not fixed yet.
   * - ``top_train_skip``
     - The scenario expects at least one skipped training frame after a fast
       change from N = 16, K = 64 to N = 2, K = 16, P = 1, but the array drains
       in time and nothing is skipped. In legal modes a skip can only happen
       in such a transient, so no top-level scenario forces one yet. The skip
       path itself is covered by ``trn_release`` with a slow array.
   * - ``top_reduced_n8_k32_m4_p2``
     - The reduced-size build (``IB_REDUCED``) elaborates and lints, but
       ``ib_sfb`` still decodes prototype banks for K = 128, so the smoke test
       fails until that change is merged.

Targets not measured or not met
-------------------------------

.. list-table::
   :header-rows: 1

   * - Target
     - Status
   * - Full weight refresh within 20,000 cycles; SINR within 0.5 dB and
       residual interference within 1 dB with adapted weights; Capon peaks
       within one grid step
     - Not measured, because they need the solver and the scan. The trained
       factor loses 0.04 dB of SINR against float64 weights when the weights
       are solved from it in float64 (``make study-sgr``).
   * - Training row interval at N = 16 and K = 128
     - Not measurable. K = 128 at N = 16 needs 17,408 state entries and rule 9
       refuses it, so the row interval is measured at K = 16 and K = 64.
   * - 90% line and branch coverage, with the test plan's cover points
     - Not measured again since the training core was added. The last figure
       (99.6% of lines, 89.0% of branches) missed the branch target. There is
       no test plan with cover points yet. The target is not a CI gate until
       it is met, because a failing gate would stop every landing.
   * - Timing at 480 MHz, slow corner, before placement (``make synth``,
       unit by unit)
     - Not met for every unit. See ``doc/synthesis.rst`` for the figures of
       each unit and the paths still open.
   * - Whole-block synthesis, layout, fast corner
     - Not run. The block is several million cells, too large for one run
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
- Training skips are timing, so the top-level tests that can skip read
  ``TRAIN_SKIP_CNT`` from the block and let the model choose the skipped frames
  from that count. Only the count comes from the block, never the state.
- The array and store widths carry more margin than the wordlength study
  needs: 4 bits on the stream, 8 on u, 14 on d and the trace, and 18 or more on
  the PE float mantissa (``doc/wordlength.rst``). A first try at narrower
  widths broke the unit testbenches, which assume the present widths, so the
  widths stay until both are made generic. Each instance carries 112 state
  macros, and narrower d words would halve the d banks.
- With M = 1 and N = 11 (K = 64, 128) or N = 13 to 15, an engine word spans
  about two bins, so it waits for a pair that nearly fills the 64-sample ring
  and the engine input queue can lose a beat now and then. A cycle model of
  the engine's front end shows this; no test covers these modes yet. Doubling
  the sample ring to 128 samples clears every legal mode in that model.
- After a mode change the corner turn can send small frames back to back, and
  the engine's 64-beat input queue is sized for one frame. This has not been
  bounded.
- The state table can only be read while the array is idle, so software must
  clear ``CTRL.TRAIN_EN`` and wait for ``STATUS.TRAIN_BUSY`` to fall.
- Mutants M42 and M44 of the array are equivalent. Each is proved for every
  input value of its changed line by ``formal/mutant_eq_bmc1.sby``, which
  restates the line and its widths. An eqy run over ``ib_sgr_rcp`` did not
  finish in 10 minutes and none was tried over ``ib_sgr_pe``.
- In the reduced-size build the MODE0 fields and the table address fields are
  narrower, so an out-of-range N or M can wrap to a legal value, and the table
  address layout differs from the full-size register map. The reduced build
  is for layout only.
- The analysis history is 1 Mbit (16 x 512 samples per lane), about twice the
  plan, needed for no loss across mode changes at full rate.
- Round half up biases every forward FFT bin by about half an LSB, so a forward
  and inverse pair is off by up to 81 LSB of 2^-18 at K = 128. The
  reconstruction target holds with 12 dB to spare.
- The corner turn cannot stall its source; traffic outside the unit rules would
  overwrite unread data and only its checker would report it.
