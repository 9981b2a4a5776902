Known issues
============

Every feature not yet built, missed or unmeasured target, failing test and
known weakness is listed here with its reason. The failing tests below are
marked ``known_issue`` in their manifests (or ``xfail`` in the model tests), so
they run in ``make test`` and ``make model-test`` but do not fail them.

Features not built
------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - Loading rows entered at their pivot visit
     - Loading rows stream through every visit of the chain, including the
       ones they leave unchanged. The refresh target is met without it
       (19,067 clocks against 20,000 in ``top_refresh_target``), so the
       margin is now 5%.
   * - Progress proof of a whole refresh and of a scan
     - The solver's rows had a bounded proof at N <= 4 before the PE was split
       (``solve_retire_bmc72``). On the split and re-timed PE it is undecided:
       ``abc bmc3`` reached step 53 of 72, ``abc pdr`` proved 1 of about 12
       assertions in 9 minutes, and each step takes about 1.3 times longer
       than the one before. The data inputs are already tied off in that
       harness, so a cut model gains nothing, and k-induction needs helper
       invariants on the PE's tags and the harness counters. The sequencer has
       a bounded proof of its step and wait gaps over the first 48 clocks only
       (``slv_gap_bmc48``). The whole-refresh bound (``refresh_done_bmc324``),
       the cover of a finished refresh and scan (``slv_cover140``), the cut
       model's bound (``refresh_cut_bmc404``) and the unbounded gaps
       (``slv_walk_prove``) are undecided and run under ``make formal-known``.
       Every refresh and scan in simulation ends within its test's clock
       limit.

Failing tests
-------------

.. list-table::
   :header-rows: 1

   * - Test
     - Reason
   * - ``top_rand_101``
     - A scan in a mode that has not trained a row writes one group in the
       old layout and never ends. With ``TRAIN_EN`` clear across a change from
       N = 8, K = 16 to N = 6, K = 32, the store keeps the old N and K until
       the new mode's first row is offered (``ib_sgr``), while control sizes
       the scan job from the new active mode. The same run also shows tx0 off
       by 1 to 3 LSB near zero signal around beats 534 to 553, cause unknown.
       This is a hang, so it blocks a release.
   * - ``top_rand_1669517862``
     - A state dump and a scan in a mode that has not trained a row (N = 2,
       K = 16, M = 6 after N = 4, K = 16) show old, unswept data in the new
       layout, and the model expects the old state in the dump. The
       specification does not yet say when the store sweeps if the new mode
       trains nothing. The rule we intend is that the store sweeps and takes
       the new N and K once every row of the old mode has retired, whether or
       not the new mode trains.

Targets not measured or not met
-------------------------------

.. list-table::
   :header-rows: 1

   * - Target
     - Status
   * - Training row interval at N = 16 and K = 128
     - Not measurable. K = 128 at N = 16 needs 17,408 state entries and rule 9
       refuses it, so the row interval is measured at K = 16 and K = 64.
   * - Array area (1.3 million cells for the 16 PEs and their glue)
     - Not met. One PE fell from 166,350 to 131,615 cells
       (``make synth-ib_sgr_pe``) by structure alone: the u-update delay ring
       became a shift line, the backward solve's y products use the kappa and
       kx multipliers, the delay lines shift without enables and the squares
       use three sub-products. The array is about 2.2 million cells
       (38,144 outside the PEs, 16 PEs and about 56,500 in the solve queues).
       The loop study (``make study-loop``) chose an 18-bit PE mantissa, but the
       RTL keeps 24 bits, because the reciprocal unit's Newton steps, the split
       PE multipliers and the binary32 packing of the scan are built for 24
       bits and cannot change through the package alone. d and the trace went
       from 40 to 38 bits and the stored q exponent from 10 to 8. At an
       18-bit mantissa the d and q word would fit 64 bits and the state store
       would take 96 macros instead of 112. This is the first attempt at the
       budget.
   * - Timing at 480 MHz, slow corner, before placement (``make synth``,
       unit by unit)
     - Every unit synthesized this round meets: ``ib_sgr`` 386 ps (was -72),
       ``ib_sgr_pe`` 5 ps (was -854, the worst path is inside the gamma
       reciprocal), ``ib_slv`` 95 ps (first run -454), ``ib_stg`` 551 ps with
       its sine table as logic, ``ib_wst`` 511 ps. ``ib_bwe`` was not
       synthesized again after its front-end change, because the run did not
       finish on a loaded host, so the new path into its room check is
       untimed. ``ib_stg`` was not synthesized again after its beam-set
       shadow (two 3,072-bit flop arrays, 12 macros instead of 15). A full
       ``make synth`` over every unit was not run.
   * - Layout (``make pnr``)
     - ``ib_axw`` and ``ib_ctrl`` close setup and hold after routing with no
       DRC or antenna violation (``doc/layout.rst``). ``ib_ingress`` was in
       detailed routing at the end of the session. ``ib_ctn``, ``ib_egress``,
       ``ib_scn``, ``ib_dmp``, ``ib_wst``, ``ib_stg`` and ``ib_trn`` have not
       been laid out. ``ib_sgr_pe`` and ``ib_fft`` wait for the array's area.
       The flow reports the worst slack over WC and BC together, so the
       setup figures are bounds on the slow corner and the hold figures on the
       fast corner, not per-corner values. The gate-level test from X has not
       been run.
   * - Whole-block synthesis
     - Not run. The block is about 5 million cells and 590 macros, too large
       for one run here, so ``make synth`` works unit by unit.
   * - Mode sweep (``make sweep``)
     - ``top_sweep_ci`` (28 modes, 27 changes, in CI) and six of the eight
       parts of ``make sweep`` passed. Parts 7 and 8, about 92 of the 396
       legal modes, have not been run.
   * - Mutants of the second campaign (``make mutants-all``)
     - 220 faults were drawn over every RTL file, one per 100 lines or part of
       it. CI runs every tenth of them with the first campaign and the rows of
       this round's fixes. The other 198 have not been run, so the kill
       figure of the campaign is not known.

CI
--

``.ci/run`` runs lint, the tests on the coverage build, the coverage gate,
the model tests, elaboration, the CI share of the mutants and, beside them,
the proofs of ``make formal-ci``. On a clean clone with an empty HOME it
passed in 38 minutes 33 seconds on the 8-core build host, within the 45
minutes it must keep (212 tests passed with 2 known failing, 255 model tests,
99 mutants killed, 10 proofs). A proof joins ``formal-ci`` when it finishes
within 10 minutes on a loaded host. These stay under ``make formal`` only:

.. list-table::
   :header-rows: 1

   * - Proof
     - Last result and run time
   * - ``sgr_hazard_bmc64``
     - passes, 34 minutes
   * - ``sgr_retire_bmc72``
     - passes, 29 minutes
   * - ``commit_write_bmc24``
     - passes, 25 minutes
   * - ``commit_bank_bmc32``
     - passes, 10 minutes, at the edge of the budget
   * - ``conserve_data_bmc36``
     - not run to the end on this tree (stopped at step 34 of 36 after 8
       minutes, no failure)
   * - ``solve_retire_bmc72``
     - undecided (see above)

``refresh_cover208`` is reached at step 207 of 208, so one more clock of
solver latency fails it, and ``slv_gap_bmc48`` took 9 minutes 23 seconds
against the 10-minute budget.

Weaknesses
----------

- A refresh latched while a stopped scan drains (solver state ``ST_STOP``)
  drops the training hold for one clock before it takes the array. No test
  covers it.
- A scan holds the array for a whole group of 16 bins (about 47,000 clocks
  at N = 16, K = 64, 256 directions), so training at its legal maximum rate
  gets two frames between groups and skips the rest (27 skipped frames in
  ``top_scan_train_max``). A state dump holds it for up to about 212,000
  clocks.
- Backward solve rows queue up in a chain at N = 4: in the solver proof's
  covers they are admitted one per 6 clocks but retire about one per 11, so
  all eight row tags fill. The refresh target still holds.
- ``ib_sgr_pe`` meets timing with 5 ps to spare, on the unchanged remainder
  multiply of the gamma reciprocal.
- The engine's input queue is sized from a bound of 172 of its 256 beats
  (``bwe_change_burst`` measures 171), which assumes that the corner turn
  delays a new mode's first frame by at most 192 clocks. At modes where
  2 N M = 32 P the backlog stays until the mode ends.
- The weight-store races at a soft reset and at a PREPARE before the engine's
  first frame are fixed and their unit tests (``wst_clear_change``,
  ``wst_first_frame``, ``ctrl_first_new``) fail without the fix. The
  top-level tests of the same sequences (``top_srst_race``,
  ``top_prepare_first*``) and of a dump that ends with a boundary latched
  (``top_dump_boundary``) pass with and without the fixes, so they do not
  show those faults at the ports.
- A WCOMMIT written after a PREPARE but before control passes the prepare to
  the weight store (at most a few frames, while weight writes are refused) is
  dropped.
- The bins of ``cg_mode_change`` and ``cg_mode_cmd`` that count a mode
  change under traffic or a PREPARE followed by COMMIT are unhit although
  tests do both, so the sampling of those covergroups is wrong. The
  covergroups were first run this round and have not been checked bin by bin
  against the tests.
- The random regression does not yet draw a soft or hard reset in runs with
  pauses or several modes, a mode change during a refresh, weight dumps
  across a mode change, scans under training, periodic scans, busy state
  reads, refreshes under traffic in runs of several modes, or the reduced
  build.
- The conservation proof is bounded (depth 48 for order, 36 for data), at
  K = 16 and N <= 8, with one generation change, no soft reset and no table
  traffic. The data proof checks lanes 0 and 3; lanes 1 and 2 are taken to
  behave alike. Calibration arithmetic is cut from the proof and RAMs start
  at zero.
- The commit proofs run at K = 16, N <= 3 and M <= 2 of the reduced build,
  with the RAM data cut and gather copies left out of the write checks. They
  do not try a PREPARE before the engine's first frame. Since two slots share
  a RAM, the check that a slot's RAM reads one bank only is gone, because a
  shared RAM may read both banks for neighbouring slots.
- The reference model does not model a soft reset under traffic, the timing
  of the effective freeze and override masks, or egress drops. The top-level
  reset and overflow tests check those by the testbench's own rules.
- Training skips are timing, so the top-level tests that can skip read
  ``TRAIN_SKIP_CNT`` from the block and let the model choose the skipped
  frames from that count. The end of a mode change at egress is timing too,
  and the model refuses to write a scenario whose boundary could fall near
  it.
- The state table can only be read while the array is idle, so software must
  clear ``CTRL.TRAIN_EN`` and wait for ``STATUS.TRAIN_BUSY`` to fall.
- Scan-direction rows of the delay table are refused while a refresh or scan
  runs. Beam-set rows go to a shadow that each refresh copies at its start.
- Mutant M42 of the array is equivalent, proved for every input value of its
  changed line by ``formal/mutant_eq_bmc1.sby``. The line of M44, the other
  proved one, is gone after the PE re-timing, so M44 left the table, and
  ``mutant_eq_bmc1`` still restates its old line. The mutant of the macro
  write mask (``ib_ram_1r1w_macro``) is killed by ``make synth-ram-check``,
  which the mutant runner cannot apply, so it is not in the table.
- In the reduced build the table address layout differs from the full-size
  register map.
- The analysis history is 1 Mbit (16 x 512 samples per lane), about twice the
  plan, needed for no loss across mode changes at full rate.
- Round half up biases every forward FFT bin by about half an LSB, so a
  forward and inverse pair is off by up to 81 LSB of 2^-18 at K = 128. The
  reconstruction target holds with 12 dB to spare.
- The corner turn cannot stall its source; traffic outside the unit rules
  would overwrite unread data and only its checker would report it.
- The register-file macros have one Liberty view with 50 ps of hold at both
  corners, so inputs into them sit near zero hold slack after layout.
