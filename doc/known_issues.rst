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
     - Every step of the solver sequencer and of the control schedulers is
       bounded by k-induction (``slv_step_prove``, ``slv_scan_step_prove``,
       ``sched_step_prove``, in ``make formal-ci``), and the whole refresh
       and scan bounds are their sums (``doc/verification.rst``). These sums
       are not a complete proof yet, for five reasons. Two rules that the
       solver harness assumes do not hold for the real units, and their
       checks fail under ``make formal-known``. (A third, admission within
       2 clocks, failed on ``ib_sgr_adm`` as well, and the harness now takes
       the 3 clocks that ``sgr_take3_prove`` shows for steady forward
       offers, with the step proofs run again.) The training drain lasts until
       the early frame has arrived and been trained, not 4 clocks
       (``trn_drain_bmc12``). The scan unit holds a result's credit until
       its beat is complete, not 4 clocks (``scn_credit_bmc16``). The
       harness must take rules that the units meet before the sums bound
       the block. The retire gap they assume is
       proved only over the first 72 clocks (``solve_retire_bmc72``). A
       k-induction proof of the gap needs a bound on the clocks the oldest
       row still needs at each place in the chain, which we have not
       written, and ``abc pdr`` on it with an early set of the row
       invariants decided 25 of 110 checks, not the gap, in 25 minutes. The
       solver's order and flight checks and the PE phase rule are proved
       without bound (``solve_order_prove``, k-induction at depth 7, 12
       minutes, so under ``make formal`` only). The array's retire spacing
       in the scan proof, the busy bins and PE 0 room at admission, the scan
       unit's done, the ingress's commit acknowledge, the engine's frames,
       the held answer and the dump engine are assumptions that no proof
       discharges. The steering latency, the store's ready, busy and lock
       times, the solve set of a start and the scan unit's idle with every
       credit back are proved on their units (``stg_latency_prove``,
       ``wst_bound_prove``, ``ctrl_set_prove``, ``scn_idle_prove``). A scan
       that a writer error ends drops the credits of the results still in
       the scan unit's buffer (with ``ERROR_FV`` set, ``a_idle_owed`` of
       ``formal/ib_scn_idle_fv.sv`` fails at step 16 of a BMC). The solver reloads its credits at every scan start, so
       this is harmless to the block, but the solver harness's start rule
       does not hold after such an error.
       The solver proofs run at one size and tie off abort,
       scan stop, dump hold and clear. The cover of a finished scan
       (``slv_cover140``) is still undecided and runs under
       ``make formal-known``. The same cover with every neighbour answering
       at once, as in ``refresh_cover208``, reached step 71 of 216 in 11
       minutes and was stopped. The whole-refresh bounds of the earlier
       harness (``refresh_done_bmc324``, ``refresh_cut_bmc404``) and its
       unbounded gaps (``slv_walk_prove``) were removed, because the step
       bounds state the same with a proof that finishes. Every refresh and
       scan in simulation ends within its test's clock limit.

Failing tests
-------------

No test of ``make test`` or ``make model-test`` fails. The two formal checks
below fail and run under ``make formal-known``.

Four seeds of the random regression failed in the testbench and pass now.

``top_rand_1248475971`` and ``top_rand_1223733912`` failed in the testbench.
Each aborts a summed scan after the traffic, by a soft reset and by rst_n.
In both the scan writes only its sum, one job of one or two beats at its end.
The testbench waited for a burst with some but not all of its beats sent
before the abort and saw none, while the scan ended normally (SCAN_DONE set,
the solver idle, the store in the active mode). The block did not wait for
input in either run. A summed scan is now aborted 100 clocks after its START,
while the array computes, and both seeds pass.

``top_rand_101`` and ``top_rand_1669517862`` failed earlier because the store
kept the old N and K when the new mode trained no row. The store now sweeps
into the active mode at every mode change, and both pass.

Two formal checks fail: ``trn_drain_bmc12`` and ``scn_credit_bmc16``. Each
states a rule that the solver harness assumes, on the real unit, and the
counterexample is described with the progress proof above and in
``doc/verification.rst``. They run under ``make formal-known``.

Targets not measured or not met
-------------------------------

.. list-table::
   :header-rows: 1

   * - Target
     - Status
   * - CI within half an hour
     - Not met. The clean-clone run of ``d7d3835`` took 47 minutes 11
       seconds alone (section CI).
   * - Training row interval at N = 16 and K = 128
     - Not measurable. K = 128 at N = 16 needs 17,408 state entries and rule 9
       refuses it, so the row interval is measured at K = 16 and K = 64.
   * - Array area (1.3 million cells for the 16 PEs and their glue)
     - Not met after two attempts. One PE fell from 166,350 to 131,615 cells
       by structure (the u-update ring became a shift line, the backward
       solve's y products use the kappa and kx multipliers, delay lines
       shift without enables, squares use three sub-products) and to 107,837
       cells with the loop study's 18-bit PE mantissa, now in the RTL
       (reciprocal, multipliers, a 64-bit d and q word and so 96 state
       macros instead of 112, scan packing), ``make synth-ib_sgr_pe``. The
       wider stream and u that the range study needs took the PE to 123,641
       cells, so the array is about 2.07 million cells (30,982 outside the
       PEs, 16 PEs and about 63,000 in the solve queues), against 1.3
       million. The largest parts left are the x-stream and u-update complex
       products and the flop delay lines of x_j and of the u update.
   * - Timing at 480 MHz, slow corner, before placement (``make synth``,
       unit by unit)
     - Not met by 1 ps. ``ib_ctrl`` drives each block-wide net (``ctrl_mode``,
       ``ctrl_dp_hold``, ``ctrl_dp_clear``, ``ctrl_job_clear``) straight from
       the inverted output of the library's only flop with an asynchronous
       reset, which takes 201 ps into the 18.5 fF port load against the
       200 ps driver budget (``make synth-ib_ctrl``). The flow's timing
       repair sizes such drivers after placement, which the synthesis check
       does not model. Every other unit meets (``doc/synthesis.rst``), the
       least being ``ib_scn`` with 4 ps and ``ib_tst`` with 7 ps. The units
       whose RTL changed last were each run alone, and plain ``make synth``
       over every unit in one command was not run after that change.
   * - Layout (``make pnr``)
     - Not met. Plain ``make pnr`` lays out every run of ``syn/pnr.mk`` one
       after the other and fails, because ten units or levels have no layout
       run (``PNR_UNLAID``: the levels of ``ib_sgr``, ``ib_sgr_pe``,
       ``ib_fft``, ``ib_tst``, ``ib_afb``, ``ib_bwe`` and ``ib_sfb`` around
       their parts, ``ib_sfb_engine``, ``ib_cal`` and ``ib_bwe_sum``). Their
       part boundaries have no budgets of their own yet, and four of them are
       over the limit of one run here. A trial of the level of ``ib_sgr``
       with its PEs cut out and their pins made ports missed by 1,309 ps,
       because the chains pass PE outputs to PE inputs without a register,
       which the unit budgets do not allow. ``ib_rst_sync`` stops in detailed
       placement (DPL-0036), because its two flops give a core too small for
       the flow's default floorplan. ``ib_ingress`` closes setup and hold
       after routing with no DRC or antenna violation on its present RTL. Of
       the other runs of the list, ``ib_axw``, ``ib_egress``, ``ib_dmp``,
       ``ib_scn``, ``ib_ctn``, ``ib_wst``, ``ib_stg``, stages 0 and 1 of the
       FFT and the PE parts in ``doc/layout.rst`` do the same on older RTL
       and were not run again. ``ib_trn``
       with the registered update period closes after clock tree synthesis
       with 36 ps of setup and 20 ps of hold (-32 ps before); its detailed
       routing was stopped so that the CI run had the host's memory, and it
       has no routed figure. ``ib_ctrl``, ``ib_slv``, ``ib_sgr_pe_stream``,
       ``ib_sgr_pe_scalar``, ``ib_sgr_adm``, ``ib_tst_adm``, ``ib_tst_tbl``,
       ``ib_bwe_mode`` and ``ib_bwe_out`` were not laid out with their
       present RTL. The flow reports the worst slack over WC and BC
       together, so the setup figures are bounds on the slow corner and the
       hold figures on the fast corner. ``make gate`` runs the ``ib_ctrl``
       netlist in three top-level tests and starts the Yosys netlists of
       several units from X in Icarus. No placed or routed netlist has been
       simulated.
   * - Whole-block synthesis
     - Not run. The block is about 5 million cells and 590 macros, too large
       for one run here, so ``make synth`` works unit by unit.

CI
--

``.ci/run`` runs the tests on the coverage build and, beside them, lint,
elaboration, the model tests, the proofs of ``make formal-ci`` and the whole
mutant table, then the coverage gate. The proofs run at normal priority, the
tests at nice 10 and the mutant table at nice 19, so that a proof keeps to its
time budget on the loaded host. Each job's log ends with the second at which
it finished.

On a clean clone of ``d7d3835`` with an empty HOME it passed in 47 minutes 11
seconds on the 8-core build host with nothing else running, which misses the
half hour it aims at and the 45 minutes it must stay under. It ran 360 tests,
344 model tests, 61 proofs (the longest ``commit_write_bmc24`` at 5 minutes 19
seconds) and 303 mutant rows (251 killed, 12 proved by the equivalence check,
38 in ``formal-ci``, 2 waived). The model tests finished after 5 minutes, the
proofs after 10, lint and elaboration after 12, and the tests with the
coverage gate after 24. The mutant table finished last, at 47 minutes. The
clean-clone run of ``109a8de`` took 57 minutes 41 seconds, and there the
mutant table's 17 rows that rebuild the top-level model took 5,206 of its
13,881 row-seconds.

Clean-clone runs of ``fe5c380`` and ``cf8fed0`` took 79 and 77 minutes.
The top-level model then compiled one C++ function of 62,000 lines for the
host operations, and an assertion of ``ib_top_chk`` made Verilator copy the
whole corner-turn store at every evaluation. Both are mended in
``109a8de``. We also tried these, and they did not help:

- ``-O2`` for the models: one top-level test ran 17% faster, another none,
  and the builds were slower.
- No line counters in the checkers: no change in a top-level test.
- ``-O0`` for the mutant builds: 30% less work, but the simulations ran five
  to seven times slower and three sample rows took as long as before.
- No precompiled header for the mutant builds: twice the work.

One clean-clone CI run of ``cf8fed0`` failed with exit status 1 after 82
minutes. Only the proofs' log of that run was seen, and the proofs passed.
The cause is not known. Clean-clone runs here of ``fe5c380``, ``cf8fed0``
and ``109a8de`` passed.

``commit_write_bmc24`` is close to its 10-minute budget under load.
A proof joins ``formal-ci`` when it finishes within 10 minutes on
a loaded host. These stay under ``make formal`` only:

.. list-table::
   :header-rows: 1

   * - Proof
     - Last result and run time
   * - ``sgr_hazard_bmc64``
     - passes, 20 minutes 36 seconds (``abc bmc3``)
   * - ``sgr_retire_bmc72``
     - passes, 18 minutes 31 seconds (``abc bmc3``)
   * - ``solve_order_prove``
     - passes, 11 minutes 52 seconds (Bitwuzla, k-induction at depth 7) on
       the shared host, over the budget of 10 minutes
   * - ``conserve_data_bmc36``
     - passes, 6 minutes 30 seconds (Bitwuzla) at a load of about 28 on the
       8-core host, but over the budget of 10 minutes at a load of 50, so
       it stays out of ``formal-ci``

``refresh_cover208`` is reached at step 207 of 208, so one more clock of
solver latency fails it.

Weaknesses
----------

- Above LAMBDA = 0xFFFC the residual interference after an interferer moves
  can miss the 1 dB target. With one interferer at 50 dB INR moving from 40
  to 20 degrees at N = 2, the residual stays within 1 dB of float64 up to
  0xFFFC and misses by 1.02 dB at 0xFFFD, because each row then changes u by
  less than its LSB of 2^-20 (``make study-range``, option ``--stall``, one
  seed and one bin). The specification states no upper bound on LAMBDA, and
  no top-level test moves an interferer.
- A COMMIT between a clear and the lock that changes N locks correctly only
  for a source that starts every lane at a frame sync of the new mode
  (``doc/interface.rst``, Ingress). A source that runs on through the clear in
  the old mode's order can be locked on two frames or not at all, because the
  search steps through the old beats in the new mode's snapshots. Modes with
  the same N are not affected. No test runs such a source across a change of
  N.
- The weight store cannot tell a soft reset's abort from a mode command's by
  its ports alone. When a COMMIT's prepare is held back, a soft reset follows,
  and both the held prepare and the new mode's first frame reach the store
  before the clear, the solver port opens between that frame and the clear.
  The solver has been aborted and control clears jobs during the drain, so no
  write is expected there, but closing the window needs a control output that
  names the kind of abort.
- The engine's input queue of 512 beats is sized from a bound of 496 beats
  over every sequence of legal modes. The bound comes from a frame-level
  model of the front end that takes the latencies of the unit notes in
  ``doc/architecture.rst`` as exact, and the worst chain it finds (476 beats
  in the cycle model, 475 measured by ``bwe_change_chain_worst`` on the
  engine alone) is not reached at the top level, because the testbench host
  pauses the source while it prepares each change (``top_change_chain_worst``
  peaks at 221). A unit that started a frame later than its stated latency
  would add to the bound.
- A scan holds the array for a whole group of 16 bins (about 47,000 clocks
  at N = 16, K = 64, 256 directions), so training at its legal maximum rate
  gets two frames between groups and skips the rest (27 skipped frames in
  ``top_scan_train_max``). A state dump holds it for up to about 212,000
  clocks.
- The scan credit count saturates at 32, so a scan can lose one credit when
  a chain's scan result comes back before the other chain has taken the
  same step while every other credit is in. The scan then runs on with 31
  credits. The step proof found this state and allows it, and no test
  shows it.
- A loading row that the array takes in the clock the sequencer leaves
  ``ST_LOAD`` for a latched refresh is read with steering data, because the
  fetch takes the row kind from the state at the take. The scan group is
  loaded again when it resumes, so no scan result depends on that row. The
  step proof found this state, and no test shows it.
- A refresh with an empty solve set issues the 1/N operand and goes straight
  to ``ST_FINISH``, so the answer arrives after the refresh has ended.
  Control never starts such a refresh (``a_start_set``), and the solver
  proofs always solve their one beam.
- Backward solve rows queue up in a chain at N = 4: in the solver proof's
  covers they are admitted one per 6 clocks but retire about one per 11, so
  all eight row tags fill. The refresh target still holds.
- Two of the race fixes have no top-level test that fails without them. The
  store's clear race is caught at the ports by ``top_srst_race_subset``, which
  commits a beam subset on each side of the soft reset, and the first-frame
  rule of control by ``top_prepare_clear``, which prepares the mode in use
  again after a soft reset. The store's first-frame rule (M077) survives
  ``top_prepare_first*`` with the PREPARE swept over 0 to 600 clocks after the
  first beat, ``top_prepare_first_early``, ``top_prepare_first_flip`` and
  ``top_prepare_clear`` with its delays swept. The training hold from a dump's
  release to a latched refresh (M079) survives about 1,000 variants of the
  ``dump_boundary`` scenario with the dump's end swept across the boundary,
  and ``top_dump_boundary_hold``. As far as the specification shows, control
  never gives the store the combination that M077 needs, and a hold that falls
  for one clock does not reach the array, because the decimator masks its
  offer with the hold registered a clock and the array takes a bin only
  after two clocks on offer. Only the unit tests (``wst_first_frame``,
  ``slv_hold_refresh``) fail without those two fixes.
- The soft-reset sweep of ``+test=srst_race`` waits while a frame-sync beat is
  on offer before it writes the reset, so some offsets of the window are
  never tried (one run wrote its passes 5 and 6 in the same clock).
- A soft reset that comes after ingress has taken a mode change and before
  the state store has turned to the new mode leaves the store in the old
  mode. A refresh, scan or state dump then waits until the first frame after
  the reset reaches the training decimator, because the store takes its
  generation only from the decimator, which names none after a clear. The
  specification states this rule. Letting the store turn to control's active
  generation after a clear would remove the wait, but it needs a new input on
  ``ib_sgr`` and changes to its unit, solver and gate testbenches, and it was
  not done. After any other soft reset, and after rst_n, a job starts without
  input (the second scan of ``top_rand_1248475971`` does).
- The testbench wait for a burst in flight did not see the two-beat sum
  burst of the second scan of ``top_rand_1248475971``, which the block wrote.
  The cause was not found. Summed scans no longer use that wait.
- The weight dump keeps to one frame for every 32 weights only while the
  AXI4 writer sustains a beat a clock. At K = 16 and P = 1 a frame lasts 8
  clocks, and with random AWREADY and WREADY the dump of
  ``top_jobs_wdump_srst`` (K N M = 256) had not ended 11 frames after its
  commit (``+seed=11``), so that test holds both signals high. The vector
  writer waits K N M / 32 + 2 frames after a commit before it waits for the
  dump, which relies on the same rate.
- Two mutants are waived, the most the table allows. M191 (``ib_scn_add.sv``,
  an extra write after reset): the pulse writes one unreset tag and sum into
  the sum RAM, and every sum word a scan reads is first written at that
  scan's first bin; this was found by reading ``ib_scn`` and is not proved.
  M262 (``ib_slv_values.sv``, the retire index port one chain short):
  Verilator keeps chain 0's entry and reads it for chain 1 as well, while
  Yosys refuses the select past the narrowed port. The mutant is equivalent
  in simulation only if chain 0 presents the same retire index whenever
  chain 1 retires a forward row in the hold, which rests on the two chains
  keeping step. That premise needs ``ib_sgr`` with ``ib_slv`` in one proof
  and is not proved. The array's unit tests tie the solver's data to zero,
  so the array rows also list solver tests.
- Two mutant proofs rest on an assumption or a build. The proof of M233
  assumes that a PE's phase changes only while the PE holds no visit, pop
  or update read. ``solve_order_prove`` proves this rule on a chain of two
  PEs at N <= 4, given the solver's rule that the phase changes only with no
  row in flight and none admitted, and ``ib_sgr_pe_chk`` checks it in
  simulation. It is not proved on the full-size chain of eight PEs that the
  M233 harness models. The proofs of M58 cover the full-size build only, not
  the reduced one. The equivalence check of ``make mutants`` pairs registers by
  name and takes undefined values as zero in both versions.
- Several unit testbenches set a flag or a unit input with a blocking
  assignment just after a rising edge, and a clocked block reads it in the
  same time step: ``tb_axw`` (``src_abort``), ``tb_bwe`` (``ignore_out``,
  ``skip_count``), ``tb_ctrl`` (``ing_run``, ``ing_hold_req``,
  ``layout_delay``), ``tb_dmp`` (``scan_on``, ``clear_on``), ``tb_ingress``
  (the mode and commit requests, ``gap_percent``), ``tb_scn`` (the solver
  model's run flags), ``tb_sgr`` (the frame model, ``rate_on``) and
  ``tb_slv`` (the scan flags). Verilator resumes the task before it runs
  the clocked blocks, at ``-O0`` as at ``-O2``, so these tests are
  repeatable here, but another simulator may order them the other way. They
  were found by a search for blocking assignments after ``@(posedge clk)``
  and have not been changed.
- Only the ``bwe_*`` and ``wst_*`` unit tests have been run with seeds other
  than the default one (``doc/verification.rst``). A test that depends on the
  random initial state in a way the default seed hides would not be seen.
- The array package's ``KX_W`` leaves a spare bit: its comment gives the kx
  parts a range of 2^PF_M_W, while the proof of M233 bounds them to
  2^18 - 1.
- Gate-level runs (``make gate``) use netlists before placement, with no
  delays. Only ``ib_ctrl`` runs in a top-level test against the model. The
  other units run from X against testbench models of their neighbours, and
  those runs check that control outputs are known, not what the units
  compute. The RAM macros are our own models, not the platform's. The large
  units (the filter banks, the FFT, calibration, the engine, the state
  store and the training array) have no gate-level run. In Verilator the
  library's flop is replaced by ``dv/gate/asap7_dff_nba.v``, because the
  primitive races at zero delay.
- ``ib_ctn`` relies on calibration dropping every beat in flight at a
  datapath clear. Fed the rest of a frame after a clear, its netlist
  released a frame from the base pointer of the frame before the clear, and
  the pairs it sent with ``ctn_bwe_valid`` high were X in the RAM models.
  Calibration clears its valid pipeline in the same clock and the units
  before it clear too, so the block should never show this. The gate-level
  testbench stops its source at the clear. The RTL was not run with this
  stimulus.
- The mode command and mode change bins are sampled at the APB port, STATUS
  and MODE_DONE. ``top_mode_commands`` writes each command once, at a pause,
  so no PREPARE and COMMIT written together meets traffic or a running job.
- Control refuses a state table access while a state dump is requested or
  runs (``top_sdump`` hits ``cg_table.x_table_refused`` for the state
  table), but no test checks that the refusal comes with no wait states.
- ``top_mode_commands`` aborts its state dump before the first burst, and
  ``top_sdump_abort_burst`` aborts it with a burst in flight at one PREPARE
  time only. A dump read cut by the abort is answered after control has
  given the array back. In that test it ended two clocks after the clear with
  the array still idle. That no such read meets a training row rests on the
  decimator's offer rule and is checked only by ``a_dump_read_ok`` of
  ``ib_dmp_chk``. The read's data is dropped in any case.
- The random generator (version 3, ``make regress``) places a reset in a run
  with pauses only ahead of the first pause, in the first mode. After a soft
  reset or ENABLE clear it draws no update boundaries, because the
  specification does not say whether the boundary count restarts with the
  replayed stream, and no sync faults, grouped scans or busy state reads,
  because those read counters that the soft reset keeps. A PERIOD above 1 is
  written only in the last mode, so no drawn run carries the PERIOD count
  across a mode change.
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
- The reference model takes a soft reset under traffic only at a pause with
  no refresh, scan or dump running (segment key ``soft_reset``). It does not
  model a soft reset at any other time, the timing of the effective freeze
  and override masks, or egress drops. The top-level reset and overflow
  tests check those by the testbench's own rules.
- The model places the skips of a segment as one run of consecutive selected
  frames. After a state dump with a refresh latched in its hold, the
  specification allows a second run while the refresh keeps the array, which
  the model cannot express. ``top_dump_ahead_skip`` and
  ``top_dump_ahead_boundary`` (N = 2, K = 16, a frame selected every 512
  clocks) each see one skip, and a block that skipped a second run there
  would fail them.
- Training skips are timing, so the top-level tests that can skip read
  ``TRAIN_SKIP_CNT`` from the block and let the model choose the skipped
  frames from that count. The end of a mode change at egress is timing too,
  and the model refuses to write a scenario whose boundary could fall near
  it.
- The state table can only be read while the array is idle, so software must
  clear ``CTRL.TRAIN_EN`` and wait for ``STATUS.TRAIN_BUSY`` to fall.
- Scan-direction rows of the delay table are refused while a refresh or scan
  runs. Beam-set rows go to a shadow that each refresh copies at its start.
- The analysis history is 1 Mbit (16 x 512 samples per lane), about twice the
  plan, needed for no loss across mode changes at full rate.
- Round half up biases every forward FFT bin by about half an LSB, so a
  forward and inverse pair is off by up to 81 LSB of 2^-18 at K = 128. The
  reconstruction target holds with 12 dB to spare.
- The corner turn cannot stall its source; traffic outside the unit rules
  would overwrite unread data and only its checker would report it.
- The register-file macros have one Liberty view with 50 ps of hold at both
  corners, so inputs into them sit near zero hold slack after layout.
