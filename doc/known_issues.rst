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
       ones they leave unchanged. Entering at the pivot would cut the loading
       share of a refresh by about half (the architecture's estimate of 9,500
       clocks of array time). The refresh target is met without it, with 5%
       to spare.
   * - Progress proof of a whole refresh and of a scan
     - The solver's rows have a bounded proof at N <= 4 (``solve_retire_bmc72``:
       a retire at least every 64 clocks while rows are in flight, so every
       row within 512 clocks). The sequencer around them, with scans and a
       refresh that preempts a scan, has a bounded proof of its step and wait
       gaps over the first 48 clocks only (``slv_gap_bmc48``), which is
       shorter than one refresh. The whole-refresh bound
       (``refresh_done_bmc324``, done within 320 clocks at N = 2, K = 16, one
       beam) and the cover of a finished refresh and scan (``slv_cover140``)
       were still undecided after 21 and 7 minutes and are failures until a
       run completes. Unbounded runs with ``abc pdr`` on the solver before the
       scan did not converge within 20 minutes. On a model with its data cut,
       a refresh is covered (``refresh_cover208``), but the bound is still
       undecided with ``abc bmc3`` at 400 clocks (``refresh_cut_bmc404``), and
       neither ``abc pdr`` nor k-induction proved the step and wait gaps
       (``slv_walk_prove``). The induction fails on unreachable states of the
       harness counters, which still need invariants. These are two attempts
       at the proof. The undecided proofs run with ``make formal-known`` and
       fail there, and every refresh and scan in simulation ends within its
       test's clock limit (``slv_time``, ``slv_scan_time_*``,
       ``top_refresh_target``, ``top_scan_*``).

Failing tests
-------------

.. list-table::
   :header-rows: 1

   * - Test
     - Reason
   * - ``top_train_skip``
     - The scenario expects at least one skipped training frame after a fast
       change from N = 16, K = 64 to N = 2, K = 16, P = 1, but the array drains
       in time and nothing is skipped. A refresh under traffic now skips
       frames (``top_refresh_target_traffic`` counts 20), so the skip path is
       covered there and by ``trn_release`` and ``trn_hold``.
   * - ``test_fewer_random_rows_than_elements[3]`` (``make model-test``)
     - N = 8, K = 16, three random training rows. The loading rows carry u
       values of the rank-deficient factor in the stream, and in one bin two of
       them pass the stream range of +-8 X_LOAD (``SGR_X_W``) and saturate. The
       loaded copy is then 1.8e-3 in norm away from F + sI, and a condition
       number of 1.6e4 makes the weights miss the float64 solve by 6,372 LSB.
       The solves themselves agree with a float solve of the loaded copy to
       0.59 LSB. The scene-based fewer-rows cases and ``top_refresh_few_rows``
       pass.

Targets not measured or not met
-------------------------------

.. list-table::
   :header-rows: 1

   * - Target
     - Status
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
     - The main path meets timing at the unit port budgets, and the
       feedthroughs between ``ib_bwe`` and ``ib_wst``, from the solver's hold
       into ``ib_trn`` and ``ib_sgr``, and through the PEs are gone.
       ``ib_trn`` meets (46 ps, ``make synth-ib_trn``). Not met by ``ib_sgr``
       (-72 ps, ``make synth-ib_sgr``), where the admission's bin choice
       searches the offer in the clock it arrives, and by ``ib_sgr_pe``
       (-854 ps, ``make synth-ib_sgr_pe``), where arithmetic sits between the
       last register and an output or between an input and the first
       register. These are the figures of the second attempt (the first gave
       -704 and -1,179 ps), and the best ``ib_sgr`` run of that attempt gave
       -33 ps. The remaining paths need the admission's search split over two
       clocks and the x' subtract moved into the receiving queue. ``ib_slv``
       was not synthesized. See ``doc/synthesis.rst`` for every unit.
   * - Whole-block synthesis, layout, fast corner
     - Not run. The block is about 5.6 million cells and 620 macros, too
       large for one run here, so ``make synth`` works unit by unit.

CI
--

Every unit now runs at the top level, so CI should also run ``make formal``
and ``make coverage``. Neither is in ``.ci/run`` yet. The proofs take well
over an hour together (``solve_retire_bmc72`` alone took 51 minutes before
the PE split; after it, two reruns on a loaded host found no failure through
steps 68 and 70 of 72 but stopped at 48 and 75 minutes, so that proof has
not been completed on the split PE), and coverage has not been
measured since the training core was added. Both stay outside CI until they
fit its time and pass.

The CI run itself (lint, test, model-test, elab and mutants) took 27 minutes
18 seconds on a clean clone while a proof ran beside it, over the 20 minutes
it kept before the scan joined the top level. The new top-level scans account
for most of the growth (``top_scan_sum_n16`` alone simulates two scans of
about 187,000 clocks at N = 16, K = 64).

Weaknesses
----------

- When control releases a dump hold and a refresh is already latched, the
  solver lets the training hold fall for at least one clock before the
  refresh raises it again, so a frame selected after that refresh's boundary
  can start to train before the refresh takes the array. The refresh then
  solves on one frame more than the boundary rule gives. No test combines a
  state dump with a refresh boundary.
- A scan holds the array for a whole group of 16 bins (about 47,000 clocks
  at N = 16, K = 64, 256 directions), so training at its legal maximum rate
  gets two frames between groups and skips the rest (27 skipped frames in
  ``top_scan_train_max``). A state dump holds it for up to about 212,000
  clocks.

- Backward solve rows queue up in a chain at N = 4: in the solver proof's
  covers they are admitted one per 6 clocks but retire about one per 11, so
  all eight row tags fill. The refresh target still holds (``slv_time``,
  ``top_refresh_target``); PE 0's one-visit backward queue is the likely limit.
- One PE of the training array is about 167,000 cells, so the array is about
  2.7 million of the block's 5.6 million cells. It has not been taken apart
  for area since the solver modes were added, and a chip team would not take
  the block at this size.
- The conservation proof is bounded (depth 48 for order, 36 for data), at K = 16
  and N <= 8, with one generation change, no soft reset and no table traffic.
  The data proof checks lanes 0 and 3; lanes 1 and 2 are taken to behave alike.
  Calibration arithmetic is cut from the proof and RAMs start at zero.
- The commit proofs run at K = 16, N <= 3 and M <= 2 of the reduced build, with
  the RAM data cut and gather copies left out of the write checks. They found
  a commit that met a prepared mode change flipping at an old-mode frame,
  which is fixed.
- Two cases of the weight store were seen while building the commit proof
  and are not covered by any test: an engine frame pulse with a mode change in
  the same clock as the datapath clear is ignored by the store but not by the
  engine, and a PREPARE accepted before the engine's first frame is undone in
  the store by that frame's mode-change flag while control stays prepared.
- The reference model does not model a soft reset under traffic, the timing of
  the effective freeze and override masks, or egress drops. The top-level reset
  and overflow tests check those by the testbench's own rules, and the reset
  tests use scenarios without mode changes in the run.
- Training skips are timing, so the top-level tests that can skip read
  ``TRAIN_SKIP_CNT`` from the block and let the model choose the skipped frames
  from that count. Only the count comes from the block, never the state. The
  end of a mode change at egress is timing too, and the model refuses to
  write a scenario whose boundary could fall near it.
- The array and store widths carry more margin than the wordlength study
  needs: 4 bits on the stream, 8 on u, 14 on d and the trace, and 18 or more on
  the PE float mantissa (``doc/wordlength.rst``). A first try at narrower
  widths broke the unit testbenches, which assume the present widths, so the
  widths stay until both are made generic. Each instance carries 112 state
  macros, and narrower d words would halve the d banks.
- The weight banks use 32 of the 64 bits of each of their 64 macros, because
  every slot has a RAM of its own so that a single weight can be written
  without a mask. A masked write port on ``ib_ram_1r1w`` would let two slots
  share a macro and save 32 macros per block.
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
- Yosys reads each of the four copies of the steering generator's sine table
  as a 14,336-bit memory, which the flow's 4,096-bit memory limit refuses.
  The synthesis of ``ib_stg`` in ``doc/architecture.rst`` was run with
  ``SYNTH_MEMORY_MAX_BITS=16384`` on the command line, and ``ib_stg`` is not in
  the default unit list of ``make synth``. The table must be written so that
  it maps to logic before the block can be laid out.
- The delay table is not double-buffered, so it cannot be written while a
  refresh runs, and a host access waits while the solver reads it.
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
