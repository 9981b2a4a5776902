Verification
============

We verify ``ib_top`` against ``interface.rst`` with self-checking Verilator
tests, bound assertion checkers and SymbiYosys proofs. The top-level testbench
(``dv/top/tb_top.sv``) replays stimulus and host programs written by the
Python model and compares every output beat, register read and memory image
with the model. Unit testbenches under ``dv/unit`` cover the units that are
hard to reach from the ports. Tests are listed in ``dv/**/manifest.toml``, the
checkers are in ``rtl/chk`` and the proofs in ``formal``.

``make test`` builds every test with line, branch and user coverage
(``dv/run.py --coverage``), so the suite that CI runs is the instrumented one.
Tests with the same sources share one model. ``dv/run.py`` starts the first
test of every model first, so that all builds start early, and the others in
order of their time-out, longest first. A test whose model is still being
built waits, and its worker takes a test that can start.
``make coverage`` then merges the coverage data of ``build/tests`` with
``verilator_coverage`` and writes line and branch coverage of the RTL and the
hit count of every cover bin to ``build/tests/coverage_report.txt``. It fails
when coverage is below 90% of lines or branches, when a test of the manifests
or a module of ``rtl/ib_top.f`` has no data, or when a bin that no test hits
has no reason. A known failing test that stops before it writes its data is
listed and does not fail the report. CI runs it once the tests are done, while
the mutant table may still run.

Verilator puts every coverage point of ``tb_top`` (about 25,000) into one
registration function, which gcc takes hours over, so ``dv/run.py`` splits
the generated code (``--output-split-cfuncs 500``) and the instrumented
build costs little more than the plain one. Mutant runs build without
coverage.

Initial state and races
-----------------------

Every model is built with ``--x-initial unique`` and ``--x-assign unique``
and runs with ``+verilator+rand+reset+2``, so every variable starts from a
random value. ``tb_top``, ``tb_axw`` and ``tb_egress`` set rst_n high at time
zero and lower it before the first rising edge, so every flop on rst_n sees a
falling edge whatever value rst_n started with. The other unit testbenches
hold rst_n low from time zero, so their units take reset at the first rising
edge, and their checkers are disabled while rst_n is low.

A unit reset in this way can still act on its random state at that first
edge. The write enables of the ``ib_wst`` weight RAMs come from flops that
are reset there, so a whole word of either bank can be written at the edge.
``tb_bwe`` therefore loads the weight store of ``bwe_store`` by back door at
the falling edge after it, and compares both banks with the loaded words when
rst_n rises. When the load was made at the first rising edge itself, that
write overwrote it at ``-O2`` for seeds 6, 9 and 15 of the seeds 1 to 20, and
at ``-O0`` for seeds 1, 12, 14 and 20 and the default seed.

``dv/run.py`` passes no ``+verilator+seed+N``, so every test runs with the
default seed. The 15 ``bwe_*`` and 12 ``wst_*`` unit tests were also run with
``+verilator+seed+1`` to ``+verilator+seed+20`` on their ``dv/run.py`` models
built at ``-O2`` and at ``-O0`` (``--vflag=-O0``), by adding the seed to the
simulation command of each ``run.log``. All 1,080 runs passed.

The flops behind a reset synchronizer (``ib_top`` and the one in ``tb_axw``)
get no falling edge when the synchronizer output starts low. In hardware the
level holds them in reset, but in simulation they keep their random values
until the first rising edge. ``tb_top`` and ``tb_axw`` therefore switch the
assertions off (``$assertoff``) until the falling edge after the second rising
edge of the power-on reset, so neither that edge nor a ``$past`` of it is
checked, and ``tb_axw`` skips its own port check at that edge. Every later
reset is checked from its first clock.

The tests are built with ``-O2``. ``top_smoke_n4_k16_o0`` builds the smoke
scenario with ``-O0`` as a model of its own. At ``-O0`` Verilator keeps every
port as a separate variable, which draws a different random initial state
and changes the order in which port copies settle, so a test that depends on
either fails there. Its build and run with coverage took 8 minutes 39 seconds
of wall time and 4 minutes 17 seconds of processor time on the 8-core host at
a load of about 30 (the ``dv/run.py --coverage`` command of ``make test``, on
this entry alone). Without coverage, the ``-O0`` and ``-O2`` models of
``tb_top`` built side by side took 458 and 461 seconds.

Verilator 5.052 at ``-O0`` also gives every process forked in a loop the
last value of the loop's automatic variable, and the same holds for a task
argument when the task is called in a loop. The lane sources, sinks and
scoreboards of ``tb_top`` therefore fork their own processes from a method of
their class, which ``-O0`` handles correctly.

Coverage model
--------------

The covergroups are in ``dv/top/ib_top_cov.sv``, which ``tb_top.sv`` includes
and which binds itself into ``ib_top``, every PE's scalar pipeline
(``ib_sgr_pe_scalar``) and the state store's admission stage
(``ib_tst_adm``). Verilator's ``get_coverage()`` returns 0 and ``binsof`` is
ignored, so ``dv/coverage.py`` reads the hit count of every bin from the
coverage data files, and crosses hold every pair of their coverpoints' bins.

Sampling points:

- From the ports of ``ib_top``: APB completions and PSLVERR (with TBL_SEL as
  the host wrote it), MODE_CMD writes and the modes written to ``MODE0`` and
  ``MODE1``, rx and tx stalls, the AXI4 handshakes, burst lengths,
  responses and outstanding count, and the irq pin.
- From registers inside ``ib_top``, because the testbench does not read them
  at every change: the active mode of both generations (``ACTIVE0/1``),
  ``STATUS``, ``JOB_STATUS``, ``MODE_STATUS.REASON`` at each refusal, the
  ``IRQ_STATUS`` set events, ``EFFECTIVE``, ``FREEZE``, ``OVERRIDE`` and
  ``SCAN_CTRL``.
- From events inside ``ib_top`` that no port or register shows: frame entry,
  the soft reset start, refresh, scan and dump starts, update boundaries and skips, the
  control refusal of a table access, the weight store's check of a host
  weight write, the egress drops, the d = 0 cases of every PE and the
  exponent updates at row admission.

A host START reaches the solver two clocks after its register pulse, so
``cg_jobs.cp_scan_start`` holds the pulse until the scan starts and counts a
scan as scheduled only when no host START is waiting.

A mode command counts as accepted when ``STATUS.PREPARED`` reads 1 in the
clock after the write completes and no refusal rule applies (a PREPARE alone
while prepared, any command while MODE_BUSY or SRST_BUSY is high). A command
is under traffic when an input beat was taken within 256 + 2P clocks of its
setup phase, P of the mode in use. The testbench always writes commands with
the source paused, so a COMMIT after a short pause (the tables loaded at an
earlier PREPARE) counts as under traffic and one after the tables are loaded
does not.

A TBL_DATA access with full strobes is sampled in its setup phase, with the
refusal that control computes then for the selected table and address.
Control raises its table start only for the accesses it forwards, so a
refused access is never seen at that start.

.. list-table:: Covergroups
   :header-rows: 1

   * - Covergroup
     - Sampled at
     - Contents
   * - ``cg_mode``
     - Every frame that enters
     - N, K, M, P, R and TRAIN of the frame's mode, crosses N x K, N x M,
       N x P, K x M, M x P, N x TRAIN, K x TRAIN, R x TRAIN
   * - ``cg_mode_cmd``
     - Clock after an accepted MODE_CMD write
     - Command bits, and before the write the prepared state, refresh, scan,
       dumps and training running and traffic
   * - ``cg_mode_change``
     - ``IRQ_STATUS.MODE_DONE`` event
     - K up and down, N, M and P up and down, R, TRAIN and table swap,
       jobs running at the command, traffic at the command
   * - ``cg_reject_cmd``, ``cg_reject_reg``
     - Refused mode command or job register write
     - Reason codes 1 to 13
   * - ``cg_apb_error``
     - Every PSLVERR
     - Cause by address and table, read or write
   * - ``cg_table``
     - Every TBL_DATA access
     - Table, refused by control, read or write
   * - ``cg_weight_write``
     - Every host weight write
     - Out of layout, not overridden, locked, layout copy, taken
   * - ``cg_refresh_beam``
     - Each clock of a refresh, one beam b < M a clock
     - Beam x (solved, frozen, overridden, both), shadow mask written
   * - ``cg_jobs``
     - Every clock
     - Every pair of refresh, scan, weight dump, state dump and training,
       starts that meet a running job, skips by cause, scan starts
   * - ``cg_scan``
     - Scan start
     - SUM_BINS x K, directions
   * - ``cg_soft_reset``
     - Soft reset start
     - Each job busy or idle, mode change state, burst open, traffic
   * - ``cg_axi``, ``cg_axi_burst``, ``cg_axi_resp``
     - Every clock, AW and B handshakes
     - AW, W and B stalls, data before address, 0 to 4 outstanding, burst
       lengths, OKAY, SLVERR and DECERR
   * - ``cg_streams``
     - Every clock
     - rx stalls, tx stall and drop per lane
   * - ``cg_irq``
     - Any IRQ_STATUS event
     - Every status bit, irq pin high
   * - ``cg_pe_d_zero``
     - Row visit at the weight write of every PE
     - d nonzero, d = 0 with x_j != 0 (absorbs), d = 0 with x_j = 0 (passes)
   * - ``cg_renorm``
     - Row admission
     - No shift, shift up, shift down, exponent at either end, trace
       saturated

Code coverage
-------------

The measured RTL is every file of ``rtl/ib_top.f``. The checkers, the
testbenches and the RAM simulation models (``ib_ram_1r1w``, ``ib_ram_1rw``)
are outside it. Exclusions of single lines or branches would be listed with their
reasons in ``dv/coverage_waivers.tsv``, which also gives the reason for every
cover bin that no test can hit. It holds no line or branch exclusion yet,
because none can be judged before a whole-suite run.

The latest whole-suite run on the coverage build (the CI suite of
``make test`` on ``517eecc``, 347 tests with data) gave 99.5% of lines (5,626
of 5,652) and 99.5% of branches (6,834 of 6,871) against the gate of 90%
(``make coverage``). Three files carry no line or branch point at all,
because they hold only instances and continuous assignments (``ib_afb``,
``ib_top`` and the generated ``ib_stg_table``), and are excluded for that
reason. The missed lines sit in ``ib_bwe_sum``, the control files,
the solver files, ``ib_trn`` and ``ib_wst``, and one missed branch in
``ib_tst_adm``, and all are listed in the report. The one in ``ib_bwe_sum`` is the in-range return of
``round_sat``, which every unsaturated output takes. Verilator books those
counts on the first lines of the function.

Test plan
---------

Each row names the tests, checkers and proofs that cover a feature and the
cover points that show it was hit. A cover point is written
``covergroup.coverpoint``.

Modes and data path
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Feature
     - Tests, assertions and proofs
     - Cover points
   * - Legal N, K, M, P and their crosses, bit-exact output
     - ``top_n16_k64_m4_p4``, ``top_n4_k128_m4_p1``, ``top_n2_k16_m8_p1``,
       ``top_n5_k32_m6_p2``, ``top_n8_k64_m8_p4``, ``top_n13_k32_m4_p4``,
       ``top_every_k``, ``top_smoke_n4_k16``, the ``top_train_*`` and
       ``top_refresh_*`` modes
     - ``cg_mode.*``
   * - Stream conservation and order
     - ``ib_top_chk``, ``conserve_order_bmc48``, ``conserve_data_bmc36``,
       ``conserve_cover48``
     - ``cg_mode.cp_n``
   * - Ingress lane skew, pacing and backpressure, the lane limit W S_l
       and the next-frame limit A_l while locked
     - ``top_n5_k32_m6_p2_gaps``, ``ingress_lanes``, ``ingress_lane_limit``
       (eight modes over every row of the W table, each lane stalled in
       turn), ``a_ready_locked``, ``a_ready_ahead`` and the other
       properties of ``ib_ingress_chk``
     - ``cg_streams.cp_rx_stall``
   * - Frame sync search, lock and sync errors
     - ``top_sync_errors``, ``top_reset``, ``top_soft_reset``, the
       ``top_realign_*`` tests (a source that is not reset, its lanes one beat
       apart across a frame sync, with independent lanes and with lanes that
       stall together), ``ingress_search_*`` (the same at unit level, and a
       lead of up to six beats, clipped to W, at N = 2, 4, 5, 7 and 16)
     - ``cg_irq.cp_sync_err``
   * - Realignment of a source that keeps running through a clear
     - ``top_realign_free_*`` (every lane offered as soon as its last beat is
       taken, at N = 6 K = 16, N = 2 K = 32 and N = 10 K = 32),
       ``top_realign_rate_*`` (some lanes offered in 80% of clocks, at N = 7
       K = 16, N = 5 K = 16 and N = 16 K = 16), each by soft reset, ENABLE
       and rst_n, with the lanes' skew at the clear checked against W and the
       output bit-exact from the relock frame on; ``ingress_aligned_*`` and
       ``ingress_gaps_*`` (the same at unit level, four clears a run)
     - None
   * - Realignment after a mode change taken before the clear
     - ``top_realign_mode_disable_n4``, ``top_realign_mode_srst_n4`` (N = 4
       from K = 32 to K = 16, lane 0 run into the new mode's first frame and
       the clear as soon as the held lanes have taken its sync beats),
       ``top_realign_mode_late_srst_n4`` (the COMMIT written after lane 0 has
       run in), ``top_realign_mode_disable_n4_n9`` and
       ``top_realign_mode_srst_n2_n16`` (N changes too), each with the beats
       taken ahead checked against A_l, the lanes at the clear against the
       new W and the output bit-exact from the relock frame on;
       ``ingress_mode_clear`` (ten mode pairs at unit level, each lane order,
       early and late request, held lanes resuming at full pace or with 75%
       gaps)
     - None
   * - A mode with the same N committed between a clear and the lock
     - ``top_realign_commit_*_k32_k16`` (N = 4 from K = 32 to K = 16, lanes
       1 to 3 held halfway through the last old frame and lane 0 run on to
       its limit) and ``top_realign_commit_*_k16_k64`` (K = 16 to K = 64,
       lanes 1 to 3 held before the sync beat of the last old frame), each
       by ENABLE, soft reset and rst_n, with the lanes at the clear checked
       against W and the output bit-exact from the first frame of the new
       mode on; ``ingress_commit_clear`` (six pairs at S = 1, 2 and 4 at unit
       level, each end lane leading, both stops, a clear and rst_n)
     - None
   * - Filter bank reconstruction below -60 dB
     - ``top_recon``, ``afb_*``, ``sfb_*``, ``fft_*``
     - ``cg_mode.x_n_k``
   * - Egress stall allowance at P = 1 and P = 2, drops and DROP_CNT
     - ``top_egress_within``, ``top_egress_overflow``,
       ``top_egress_overflow_m4`` (every lane drops), ``egress_p1``,
       ``egress_p2``, ``ib_egress_chk``
     - ``cg_streams.cp_tx_stall*``, ``cg_streams.cp_drop*``,
       ``cg_irq.cp_egress_drop``
   * - Saturation in the main path
     - ``fft_saturate``; no top-level test checks a saturated output
       against the model (``sat_n4_k32_m2.json`` is not in a manifest)
     - None
   * - RAMs built from ASAP7 macros (``IB_ASAP7_MACROS``), data under random
       traffic and the macro count of every shape
     - ``ram_macro``, ``mutant_m180_bmc12``
     - None

Mode change
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Feature
     - Tests, assertions and proofs
     - Cover points
   * - K up and down under traffic, commit at the same frame sync
     - ``top_kchange``, ``top_kchange_fast``, ``top_every_k``,
       ``ctn_mode_change``, ``afb_change``, ``fft_size_changes``
     - ``cg_mode_change.cp_k``, ``cg_mode_change.x_k_traffic``
   * - N, M and P changes
     - ``top_kchange_fast``, ``top_train_mode_change``,
       ``top_refresh_kchange``, ``top_scan_mode_change``, ``top_sweep_ci``
   * - Changes in a row among modes that fill every engine clock, with the
       engine input queue's peak printed
     - ``top_change_chain``, ``top_change_chain_long``,
       ``top_change_chain_short_pause``, ``top_change_chain_long_short_pause``,
       ``top_change_big_small``, ``top_change_chain_worst``,
       ``bwe_change_burst_worst``, ``bwe_change_chain_worst``
     - ``cg_mode_change.cp_m``, ``cp_k``; no bin for the queue's fill
     - ``cg_mode_change.cp_n``, ``cp_m``, ``cp_p``
   * - R and TRAIN changes, table swap
     - ``top_train_mode_change``, ``top_kchange``, ``top_mode_commands``
       (training mode to one without)
     - ``cg_mode_change.cp_r``, ``cp_train``, ``cp_swap``
   * - PREPARE, COMMIT, both together, TABLE_SWAP
     - ``top_kchange``, ``top_kchange_fast``, ``ctrl_mode``, ``top_legality``,
       ``top_mode_commands`` (COMMIT with no PREPARE before it, PREPARE and
       COMMIT in one write with and without a PREPARE before it, each with
       and without TABLE_SWAP)
     - ``cg_mode_cmd.x_cmd_prepared``
   * - Change during a refresh (abort, pending solver weights dropped)
     - ``top_refresh_kchange``, ``ctrl_jobs_abort``, ``wst_abort``,
       ``slv_abort``
     - ``cg_mode_change.cp_refresh``, ``cg_mode_cmd.cp_refresh``
   * - PREPARE under traffic while a refresh's commit rides a frame, then
       COMMIT of the same mode and the first refresh of the new mode
     - ``top_refresh_prepare_live``, ``top_refresh_prepare_live_reduced``,
       ``wst_prepare_held``, ``wst_prepare_held_clear``
     - ``cg_mode_cmd.cp_refresh``
   * - COMMIT without PREPARE shortly before a refresh ends, with selected
       frames waiting in both training buffers and the source resumed just
       after it
     - ``top_commit_near_end_n4_p12``, ``top_commit_near_end_n5_p14``,
       ``top_commit_near_end_n6_p14``, ``trn_take_at_drop``, ``ib_trn_chk``
     - ``cg_mode_cmd.cp_refresh``, ``cg_mode_cmd.cp_train``
   * - Change during a scan
     - ``top_scan_mode_change``, ``ctrl_jobs_abort``
     - ``cg_mode_change.cp_scan``, ``cg_mode_cmd.cp_scan``
   * - Change during a weight dump or a state dump
     - ``ctrl_jobs_abort`` (state dump), ``dmp_clear`` (both dumps
       cleared), ``top_mode_commands`` (a PREPARE aborts a state dump, its
       beats checked against the model), ``top_sdump_abort_burst`` (the
       same with a burst in flight), ``a_state_dump_held`` and
       ``a_state_dump_cut_ends`` of ``ib_top_chk``
     - ``cg_mode_cmd.cp_wdump``, ``cg_mode_cmd.cp_sdump``
   * - Change during training, state swept, old buffers held to release
     - ``top_train_mode_change``, ``trn_change_gen``, ``top_train_skip``
     - ``cg_mode_cmd.cp_train``
   * - MODE0/1 write while prepared, further PREPARE refused (code 11)
     - ``top_legality``, ``top_train_mode_change``, ``ctrl_shadow``
     - ``cg_apb_error.cp_cause`` (mode_prepared), ``cg_reject_cmd.cp_code``
       (in_flight)
   * - PREPARE just before or after the frame that a commit request rides
     - ``top_prepare_race_n4`` (a WCOMMIT and a PREPARE of the mode in use,
       the PREPARE swept clock by clock over two frame periods, then COMMIT
       and a later PREPARE, LAYOUT_READY within 16 frames, both outcomes of
       the commit checked against the model where the ports cannot tell
       them apart), ``top_prepare_race_refresh_n4`` (the same after
       REFRESH_DONE, then the next refresh's weights and dump),
       ``ctrl_commit_withdrawn``, ``ctrl_refresh_withdrawn`` (the late ack
       in each of the clocks after the request falls),
       ``ctrl_refresh_commit_abort``, ``a_commit_ack_req``,
       ``a_ack_before_prepare``, ``a_stamp_under`` and ``a_stamp_over`` of
       ``ib_ctrl_chk``
     - ``cg_mode_cmd.cp_refresh``
   * - LAYOUT_READY and weight writes between PREPARE and LAYOUT_READY
     - ``ctrl_mode``, ``ctrl_table``, ``wst_modes``, ``top_mode_commands`` (a
       PREPARE with valid beams in both banks at a pause, weight writes and
       WCOMMIT refused), ``top_weight_read_layout`` (a weight read in the
       same window returns 0 without PSLVERR)
     - ``cg_table.x_table_refused`` (weight, refused)

Weights and commit
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Feature
     - Tests, assertions and proofs
     - Cover points
   * - Host commit between two whole frames
     - ``top_commit``, ``top_commit_switch``, ``wst_commit``,
       ``ib_wst_commit_chk``, ``commit_bank_bmc32``, ``commit_flip_bmc32``,
       ``commit_lock_bmc32``, ``commit_write_bmc24``, ``commit_cover24``
     - ``cg_irq.cp_commit_done``
   * - Weight write refusals: not overridden, locked, outside the layout
     - ``top_legality``, ``top_refresh_host_write``, ``wst_errors``
     - ``cg_weight_write.*``, ``cg_apb_error.cp_cause`` (tbl_weight)
   * - Freeze and override per beam during a refresh, masks held
     - ``top_refresh_owners_m8`` (every beam of M = 8 in all four states),
       ``top_refresh_masks``, ``top_refresh_freeze_m8``, ``top_refresh_host_write``,
       ``ctrl_shadow``
     - ``cg_refresh_beam.x_beam_owner``, ``cg_refresh_beam.cp_shadow``

Refresh
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Feature
     - Tests, assertions and proofs
     - Cover points
   * - Refresh within 20,000 clocks at N = 16, K = 64, M = 4
     - ``top_refresh_target``, ``top_refresh_target_traffic``, ``slv_time``
     - ``cg_irq.cp_refresh_done``
   * - SINR, residual interference, w^H a
     - ``top_refresh_sinr``, ``top_refresh_residual_*``,
       ``top_refresh_wha``, ``top_refresh_look_interferer``,
       ``top_refresh_near_look_n2`` (an interferer 0.15 samples from the
       look, weights up to 15), ``top_refresh_eps_min_n2`` (interferers 0.02
       to 0.04 samples from the look, a write of EPS = 0x0001 refused and the
       weights at EPS = 0x0010 checked), ``top_refresh_interferers_n16`` (two
       interferers at 49.8 dB INR, N = 16)
     - ``cg_jobs.cp_boundary``
   * - Fewer rows than N, all-zero bin, jammer with renormalization
     - ``top_refresh_few_rows``, ``top_refresh_few_rows_n10``,
       ``top_refresh_few_rows_n16``, ``top_refresh_zero_bin``,
       ``top_refresh_jammer``
     - ``cg_renorm.cp_shift``
   * - Weight word: every exponent, mantissas at both ends with full-scale
       input, the solver's exponent choice
     - ``top_weight_exp_n4_k16``, ``top_weight_pairs_n8_k16``,
       ``top_weight_dump_n4_k16`` (host and solved words dumped),
       ``bwe_exp``, ``slv_weight_word``
     - None
   * - Solver weight queues full at N = 16 behind a slow weight store
     - ``slv_n16_k16``
     - None
   * - Boundary skipped: refresh running, commit pending, weight dump
       running
     - ``top_refresh_period1``, ``top_wdump``, ``top_jobs_wdump_srst``,
       ``ctrl_refresh``
     - ``cg_jobs.cp_skip_*``, ``cg_irq.cp_refresh_skip``
   * - Delay table access during a refresh or scan (PSLVERR)
     - ``top_refresh_host_write``, ``top_scan_bins_n16``, ``top_jobs_k128``
       (read and write during a scan)
     - ``cg_table.x_table_refused`` (delay, refused)
   * - Solver progress
     - ``solve_order_prove``, ``solve_retire_bmc72``, ``solve_cover64``, ``slv_gap_bmc48``,
       ``refresh_cover208``, ``slv_step_prove``, ``slv_scan_step_prove``,
       ``sched_step_prove``, ``slv_n2_k16``, and for the neighbours
       ``stg_latency_prove``, ``wst_bound_prove``, ``ctrl_set_prove``,
       ``sgr_take3_prove`` and ``scn_idle_prove``; ``slv_cover140`` is undecided, and ``trn_drain_bmc12`` and
       ``scn_credit_bmc16`` fail (``doc/known_issues.rst``)
     - None

Training
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Feature
     - Tests, assertions and proofs
     - Cover points
   * - Training at every N, K and R limits, row rate
     - ``top_train_n16_k64``, ``top_train_n2_k128``, ``top_train_n13_k32``,
       ``top_train_n5_k16``, ``top_train_r1``, ``top_train_r4096``,
       ``top_train_rate_k16``, ``top_train_rate_k64``, ``sgr_*``, ``tst_*``
     - ``cg_mode.x_n_train``, ``cg_mode.x_r_train``
   * - No row hazard in the bin interleave, chain progress
     - ``ib_sgr_chk``, ``ib_tst_chk``, ``sgr_hazard_bmc64``,
       ``sgr_retire_bmc72``, ``sgr_cover50``
     - None
   * - Training frame skipped when both buffers are full
     - ``top_refresh_target_traffic``, ``top_scan_train_max``,
       ``top_train_skip``, ``top_dump_ahead_skip`` (first skip at the third
       frame selected from a dump's request, with a refresh latched in the
       dump's hold), ``top_dump_ahead_boundary`` (the boundary frame is that
       skip), ``trn_release``, ``trn_hold``
     - ``cg_jobs.cp_train_skip``, ``cg_irq.cp_train_skip``
   * - Renormalization down and up, exponent limits
     - ``top_train_jammer``, ``top_refresh_jammer``, ``top_train_zero_bin``,
       ``tst_admission``
     - ``cg_renorm.*``; the exponent at EXP_MAX and the saturated trace
       cannot be reached from the ports
   * - d = 0 with x_j != 0 absorbs, d = 0 with x_j = 0 passes
     - ``top_train_muted``, ``sgr_corner``, ``top_train_zero_bin``
     - ``cg_pe_d_zero.cp_case``
   * - Stream part saturated at -2^26 as a visit head
     - ``sgr_stream_bottom``
     - None
   * - u step clamped at +-2^SGR_U_W, both signs (a small pivot meeting d = 0)
     - ``sgr_u_clamp``
     - None
   * - State table reads, busy read refused, TRAIN_BUSY, reads in modes with
       TRAIN = 0 (also over 8,704 entries)
     - ``top_train_busy_read``, ``tst_table``, ``a_tbl_untrained_*`` of
       ``ib_tst_chk``, ``top_train_off_wide`` (TRAIN = 0 with N = 16 and
       K = 128, every entry reads 0)
     - ``cg_apb_error.x_cause_dir`` (tbl_state)

Scan, dumps and AXI4 writer
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Feature
     - Tests, assertions and proofs
     - Cover points
   * - Scan per bin and summed, 1 to 256 directions, peaks
     - ``top_scan_bins_n16``, ``top_scan_sum_n16``, ``top_scan_thesis``,
       ``top_jobs_k128`` (summed at K = 128), ``scn_*``, ``slv_scan_*``
     - ``cg_scan.*``, ``cg_irq.cp_scan_done``
   * - Scan under training, refresh preempting a scan
     - ``top_scan_train_max``, ``top_scan_refresh``, ``slv_scan_refresh``,
       ``slv_scan_late_refresh``
     - ``cg_jobs.cp_train_scan``, ``cg_jobs.cp_refresh_scan``,
       ``cg_jobs.cp_refresh_start_scan``
   * - Steering values within the phase and magnitude bounds, every
       quarter-wave table entry in every quadrant
     - ``stg_accuracy``, ``stg_sweep``, ``stg_table``
     - None
   * - Scheduled scans (PERIOD)
     - ``top_rand_236`` (PERIOD 1 at three boundaries with their refreshes),
       ``ctrl_scan``, ``ctrl_scan_period`` (PERIOD 129 and 255, restart of
       the count at a PERIOD write and a soft reset, a boundary in the setup
       clock), ``a_period_count_*`` of ``ib_ctrl_chk``,
       ``top_scan_period_srst`` (PERIOD 2 and 3, a PERIOD write with a count
       in progress, a write that keeps PERIOD, a soft reset with a count in
       progress), ``top_scan_period_change`` (a mode change with a count in
       progress, a refused START that changes PERIOD),
       ``top_rand_1875433726`` (PERIOD 2 at the top level)
     - ``cg_jobs.cp_scan_start`` (scheduled)
   * - START refused (code 13), misaligned base (code 12)
     - ``top_scan_bins_n16``, ``top_sdump``, ``ctrl_scan``, ``ctrl_dump``
     - ``cg_reject_reg.cp_code``, ``cg_apb_error.cp_cause``
   * - Weight dump, state dump
     - ``top_wdump``, ``top_sdump``, ``dmp_*``
     - ``cg_jobs.cp_wdump_start``, ``cg_irq.cp_dump_done``
   * - State dump during a scan or a refresh, dumps together
     - ``top_sdump_scan`` (a state dump started while a scan runs, both
       images bit-exact), ``top_jobs_wdump_srst`` (a state dump and a host
       scan while the weight dump waits for its commit),
       ``top_dump_boundary_hold``, ``top_dump_skip_hold`` (a boundary skipped
       and a later one latched inside the dump's hold),
       ``top_dump_ahead_skip``, ``trn_take_in_hold`` (the take a clock after
       the boundary under a scan or dump hold), ``dmp_mixed``,
       ``ctrl_dump``; a state dump
       during a refresh has no top-level test of its own
     - ``cg_jobs.cp_scan_sdump``, ``cg_jobs.cp_refresh_sdump``,
       ``cg_jobs.cp_wdump_sdump``, ``cg_jobs.cp_scan_wdump``,
       ``cg_jobs.cp_sdump_start_scan``
   * - SLVERR and DECERR, sticky AXI_ERROR, failed job, SCAN_ERROR
     - ``top_axi_err``, ``top_jobs_k128`` (SLVERR with bursts outstanding),
       ``axw_errors``, ``scn_error``, ``axw_stray_response`` (a response
       with no burst outstanding)
     - ``cg_axi_resp.cp_resp``, ``cg_irq.cp_axi_error``,
       ``cg_irq.cp_scan_error``
   * - AW and W backpressure, four bursts outstanding, 4 KB rule
     - ``top_scan_*``, ``top_jobs_k128`` (state dumps with responses up to
       2,000 clocks late), ``axw_rate``, ``ib_axi_port_chk``, ``ib_axw_chk``
     - ``cg_axi.*``, ``cg_axi_burst.cp_len``
   * - B channel held by the master
     - None: bready is high from the clock after reset, so the slave never
       sees backpressure on B
     - ``cg_axi.cp_b_stall``

Registers, resets and interrupts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Feature
     - Tests, assertions and proofs
     - Cover points
   * - Every register field, reset values, pstrb, counters saturating and
       clear on write
     - ``ctrl_regs``, ``ctrl_irq_counters``, ``ctrl_all``, ``top_smoke``,
       ``top_train_regs``, ``top_refresh_regs`` (with EPS writes on both
       sides of its minimum, full and by byte), ``ctrl_eps_min``; counter
       saturation at 2^32 - 1 is checked at unit level only
     - None
   * - Configuration checker, codes 1 to 11
     - ``top_legality``, ``ctrl_legal``, ``ctrl_mode``
     - ``cg_reject_cmd.cp_code``
   * - PSLVERR: high address, unlisted address, pstrb, every table
     - ``top_legality``, ``top_mode_commands`` (tables 6 and 7), ``ctrl_regs``,
       ``ctrl_table``
     - ``cg_apb_error.*``, ``cg_table.*``
   * - Shadow table access while a change is in flight
     - ``ctrl_table``, ``top_kchange``, ``top_mode_commands`` (reads and
       writes)
     - ``cg_table.x_table_refused`` (afb, sfb, cal)
   * - Every interrupt and the irq pin
     - ``ctrl_irq_counters``, the top tests named in this plan
     - ``cg_irq.*``
   * - Soft reset in every job state, with traffic and a burst open
     - ``top_soft_reset``, ``top_train_soft_reset``,
       ``top_refresh_soft_reset``, ``top_scan_srst``, ``top_axi_reset``,
       ``top_jobs_wdump_srst`` (weight dump, state dump, committed mode
       change), ``top_rand_242`` (a refresh under traffic),
       ``top_scan_period_srst`` (at a pause, outputs and state after it
       checked against the model), ``top_rand_1248475971`` (a summed scan
       aborted while it computes, then a scan with no input),
       ``top_srst_take_n4`` and ``top_srst_take_n2`` (the clear every clock
       from 4 before to 39 after REFRESH_DONE and every 8th clock to 200),
       ``sgr_clear_at_take``, ``ctrl_soft_reset``,
       ``ctrl_jobs_abort``
     - ``cg_soft_reset.*``
   * - Clearing ENABLE
     - ``top_disable``, ``top_realign_disable_*``,
       ``top_realign_lockstep_disable_*``, ``top_realign_free_disable_*``,
       ``top_realign_rate_disable_*``
     - ``cg_soft_reset.cp_traffic``
   * - rst_n in mid-traffic, mid-refresh and mid-burst, access in the first
       clock after reset
     - ``top_reset``, ``top_reset_n5``, ``top_refresh_reset``,
       ``top_realign_reset_*``, ``top_realign_lockstep_reset_*``,
       ``top_realign_free_reset_*``, ``top_realign_rate_reset_*``,
       ``top_axi_reset``, ``top_jobs_wdump_srst`` (during a state dump),
       ``top_rand_1223733912`` (during a summed scan, after a reset in a
       refresh), ``bwe_reset``, ``ctrl_first_clock``,
       ``ib_axi_port_chk``
     - None

Array row proofs
----------------

``formal/ib_solve_fv.sv`` runs one chain of two PEs at N <= 4 with every bin
on offer and the solver's hold, phase and row kinds chosen freely. The
harness changes the hold and the phase only in a clock with no row in
flight and admission off, which is the solver's rule.

``solve_order_prove`` proves the order and flight checks of that harness and
the PE phase rule (``a_phase_idle``: a PE takes a new phase only while it
holds no visit in its scalar path, no pop and no u update read) by
k-induction at depth 7 with Bitwuzla. The induction rests on helper invariants
in the same file, switched on by ``INVARIANTS``:

- Every row in flight has exactly one owner. The owner is a visit in a
  queue, a picked visit whose announce has not reached the next queue, or
  the row's final visit up to its retire.
- Owners are ranked by visit and then by place in the queue or age. The
  count of rows ahead of the watched row equals the rows of higher rank, and
  the retiring row always has the highest rank.
- Each queue's pointers and visit count agree, and its room is its depth
  less the pops still due. Training visits never reserve the extra room
  kept for the solver.
- Every busy scalar stage, pop, issue stage and announce belongs to a row in
  flight, and a row's final visit runs at least HOP stages behind its other
  visits, so the row retires after their writes.
- Picks are at least one visit length apart, a visit still popping sits in
  the scalar stage of its pop index, and the u update reads only while its
  visit is in the last two scalar stages.

The retire gap of the same harness is still a bounded proof
(``solve_retire_bmc72``). ``ib_sgr_pe_chk`` checks the phase rule in every
simulation that contains the array.

Bins no test hits
-----------------

The clean-clone CI run on 109a8de hit 602 of the 767 cover bins. The bins below can never be
hit, and ``dv/coverage_waivers.tsv`` carries their reasons.

- ``cg_mode.x_n_p``: every pair with P < ceil(N/4), which rule 6 refuses
  (for example N = 5 with P = 1).
- ``cg_axi.cp_b_stall``: the master holds bready high from the clock after
  reset.
- ``cg_apb_error.x_cause_dir``: reads refused for a pstrb, prepared-mode,
  START, STATE or base cause, which only writes can have, and a refused
  weight read, because a weight read returns 0 without PSLVERR.
- ``cg_jobs.cp_refresh_wdump``: WDUMP_BUSY rises at the commit request,
  after the last weight write has ended REFRESH_BUSY, and every boundary is
  skipped until the weight dump has ended.
- ``cg_table.x_table_refused.none_x_taken``: TBL_SEL 6 and 7 name no table,
  and control refuses every access to them.
- ``cg_weight_write.cp_gather``: the layout copy runs between PREPARE and
  LAYOUT_READY, where control refuses every weight write, so the weight
  store never checks a host write during the copy.
- ``cg_renorm.cp_exp_max``: the most energetic row (16 elements of 20-bit X'
  at full scale, 2^43 in LSBs of 2^-36) with the slowest forgetting (L =
  0xFFFF) holds the trace below 2^59, so the block exponent settles at 23
  and never reaches EXP_MAX = 31.
- ``cg_renorm.cp_trace_sat``: after a shift up the trace and the row's share
  each stay below 2^36, so the 38-bit trace cannot saturate. Only a shift
  held at EXP_MAX saturates it.

The model's admission rule shows both (``test_exponent_ceiling``, ``make
model-test``). It settles at exponent 23 under 200,000 such rows, and no
shift up among 50,000 random rows and forgetting factors leaves a trace of
2^37 or more.

The other unhit bins are listed in the same file with the reason they
were missed. They are crosses of N, K, M and P that only ``make sweep``
reaches outside CI.

Progress bounds
---------------

A refresh or a scan is bounded step by step. Each harness counts the clocks
of the step in progress and asserts that the count stays below the step's
bound, and k-induction (``smtbmc`` with Boolector) proves every bound in
every reachable state. A step is one take of a walk state of ``ib_slv``
(loading, forward, backward, scan) or the whole stay in any other state,
and one state of ``ib_ctrl_job`` or ``ib_ctrl_scan``. The induction closes
with helper invariants that are proved in the same run: the harness
counters against the solver's rows in flight, the row kinds in the array's
tags, the weight queue and r queue occupancies, the steering, loading-value
and reciprocal pipelines on their fixed schedules, the scan walk and the scan
credits. Where a wait is long, a rank invariant ties the step's age to the
retire gap or to the writes taken.

The solver proofs use ``formal/ib_slv_step_fv.sv`` in the reduced build
with N = 2, K = 16 (one group of eight slots a chain) and one beam. Abort,
scan stop, dump hold and clear are tied off. The abstract array and the
neighbours obey these rules:

.. list-table::
   :header-rows: 1

   * - Neighbour
     - Rule in the harness
     - Discharged by
   * - Array, retire gap
     - ``gap_q`` of each chain, counted exactly as in ``formal/ib_solve_fv.sv``
       (clocks since the last retire while a row is taken or in flight), stays
       below 64, and a backward row returns its N results before it retires.
       ``ib_sgr`` hands the chain's retires to the solver, and its takes
       while the solver holds the array, so the two counts are the same
     - ``a_retire_gap`` of ``solve_retire_bmc72`` (N <= 4, two PEs a chain),
       a bounded proof over the first 72 clocks
   * - Array, admission
     - An offered row is taken within 3 clocks (``TAKE_GAP``) once the
       chain's pace of N + ``SOLVE_GAP`` clocks is over and a row tag is
       free, and its elements are read one a clock
     - ``sgr_take3_prove`` for a steady forward offer with room at PE 0.
       ``ib_sgr_adm`` registers the eligible bins and searches them a clock
       later, so an offer raised after the pace has ended is admitted in its
       third clock. The harness took 2 clocks until a check of that rule
       failed on ``ib_sgr_adm``. Busy bins, PE 0 room and the reads are not
       covered
   * - Array, retire spacing (scan proof only)
     - Retires of one chain are at least 4 clocks apart
     - Not discharged. ``a_r_room`` of ``ib_slv_chk`` checks in simulation
       that the r queues never overflow
   * - Weight store
     - Ready is low for less than 2 clocks
     - ``a_ready_gap`` of ``wst_bound_prove``
   * - Training decimator
     - The drain ends within 4 clocks of the hold
     - Refuted by ``trn_drain_bmc12``. A buffer allocated before the mark
       stays early until its frame has arrived and the array has taken
       every bin of it, so the drain follows the input frames and the
       training pace
   * - Steering generator
     - Every request is answered exactly ``STG_LAT`` (8) clocks later
     - ``a_answer`` of ``stg_latency_prove``
   * - Scan unit
     - Every result's credit comes back within 4 clocks, and control starts
       a scan only once every credit is back
     - Refuted by ``scn_credit_bmc16``. A result waits in the buffer until
       its beat of four words is complete, so its credit depends on the
       solver's next results and on the writer. The start rule is met by
       ``a_idle_owed`` of ``scn_idle_prove``, because control fires a scan
       only while ``scn_ctrl_busy`` is low and the unit shows busy until
       every result has its credit back. That proof ties off writer errors
       and aborts
   * - Control
     - Every refresh solves the one beam (``a_start_set`` of ``ib_ctrl_chk``
       refuses an empty solve set in simulation)
     - ``a_start_set`` and ``a_start_allowed`` of ``ctrl_set_prove``. A
       start of ``ib_ctrl_job`` carries a non-empty set of beams below M
       that were neither frozen nor overridden at the take, which at M = 1
       is beam 0

The bounds below are the longest a step may last, in clocks. ``TAKE_MAX``
is 64 + 2 + N + ``SOLVE_GAP`` + 2 = 72, and a chain of eight rows empties
within 8 x 64 = 512 clocks.

.. list-table::
   :header-rows: 1

   * - Step (``ib_slv`` state)
     - Bound
     - Steps a refresh
     - Steps a scan
   * - ``ST_IDLE``, from the start pulse
     - 1 for a refresh, 2 for a scan
     - 1
     - 1
   * - ``ST_DRAIN``
     - 8
     - 1
     - 1
   * - ``ST_SETUP``
     - 10
     - 1
     - 1
   * - ``ST_VALUES``
     - 35
     - 1
     - 1
   * - ``ST_LOAD``, one take
     - 73
     - 16
     - 16
   * - ``ST_FORWARD``, one take
     - 93
     - 8
     - 0
   * - ``ST_FORWARD_WAIT``
     - 535
     - 1
     - 0
   * - ``ST_BACK``, one take
     - 77
     - 8
     - 0
   * - ``ST_BACK_WAIT``
     - 514
     - 1
     - 0
   * - ``ST_FINISH``
     - 74
     - 1
     - 0
   * - ``ST_SCAN``, one take
     - 97
     - 0
     - 16
   * - ``ST_SCAN_WAIT``
     - 531
     - 0
     - 1

Every bound rests on the rules above, and two of them (the training drain
and the scan credit) do not hold for the real units (see below), so the sums
are not yet bounds of the block.
``slv_step_prove`` proves the refresh
steps with refreshes started freely, and ``slv_scan_step_prove`` proves
every step with scans of one or two directions and refreshes started freely,
so it also covers a refresh that preempts a scan. The sums are:

- A refresh gives ``slv_ctrl_done`` at most 1 + 8 + 10 + 35 + 16 x 73 +
  8 x 93 + 535 + 8 x 77 + 514 + 74 = 3,705 clocks after ``ctrl_slv_start``
  with the solver idle.
- A scan of two directions gives ``slv_ctrl_scan_done`` at most 2 + 8 + 10 +
  35 + 16 x 73 + 16 x 97 + 531 = 3,306 clocks after ``ctrl_slv_scan_start``
  when no refresh comes.
  A refresh latched during the scan waits for at most the scan step in
  progress and ``ST_SCAN_WAIT`` (97 + 531 clocks), and the group is loaded
  again after it (1 + 8 + 10 + 35 + 16 x 73 = 1,222 clocks), so every
  preempting refresh adds at most 628 + 3,705 + 1,222 = 5,555 clocks to the
  scan.

The refresh bound is far above what the block takes, because every retire
may use the whole gap of 64 clocks. ``slv_n2_k16`` runs the same size (N = 2,
K = 16, one beam) with the real array and gives its last weight 457 clocks
after the start, with the shortest take interval at 8 clocks and the largest
retire latency at 37 clocks.

The control schedulers are proved in ``formal/ib_sched_fv.sv``
(``sched_step_prove``), with ``ib_ctrl_job`` and ``ib_ctrl_scan`` wired as in
``ib_ctrl`` and every other input free. Aborts come at most one in three
clocks, and a host access to the delay table starts only while no refresh or
scan holds the table. The neighbours answer within these numbers of clocks:

.. list-table::
   :header-rows: 1

   * - Step
     - Waits for
     - Assumed answer
     - Bound
   * - ``JOB_ARM``
     - The delay table access in flight
     - 9
     - 10
   * - ``JOB_SOLVE``
     - ``slv_ctrl_done``
     - 4,096 from the start pulse, met by the 3,705 above at the proof's size
     - 4,098
   * - ``JOB_LOAD``
     - The store's solver busy falling
     - 64
     - 64
   * - ``JOB_COMMIT``
     - The commit acknowledge, once fewer than 3 commits are stamped
     - 64, and one seen commit every 64 clocks
     - 129
   * - ``JOB_RIDE``
     - The store seeing the stamped commits, at most 3
     - One every 64
     - 192
   * - ``JOB_FLIP``
     - The beams' locks falling
     - 64
     - 64
   * - ``SCAN_ARM``
     - The table access, the solver's scan busy and the scan unit
     - 9, 4,608 and 4,096
     - 4,609
   * - ``SCAN_RUN``
     - The scan unit's done
     - 4,096
     - 4,097
   * - ``SDUMP_ASK``
     - ``slv_ctrl_held``
     - 4,096
     - 4,097
   * - ``SDUMP_RUN`` and the weight dump
     - The dump's done
     - 4,096
     - 4,098
   * - ``SDUMP_FREE``
     - ``slv_ctrl_held`` falling a clock after the hold
     - 1
     - 3

A refresh job thus reaches its commit effect at most 1 + 10 + 4,098 + 64 +
129 + 192 + 64 = 4,558 clocks after its boundary. The answers are discharged
as follows:

- ``JOB_SOLVE`` is met by the solver proofs at their size, as far as their
  own rules hold.
- ``JOB_LOAD`` is met by ``a_busy_gap`` of ``wst_bound_prove``. The store's
  solver busy is low within 5 clocks of the solver's last write offer or
  done, and the solver gives its done only once its writes are idle.
- ``JOB_FLIP`` is met by ``a_lock_fall`` of ``wst_bound_prove``. The locks
  are low from the second clock after ``wst_ctrl_commit_seen`` of a frame
  that carries a commit while the store is quiet and has no layout change
  prepared, for every beam that was not frozen at that frame and that no
  later done or host commit names. A
  refresh job meets these conditions, because a mode command aborts it and
  ``ib_ctrl`` holds the effective freeze mask while it runs. That part is
  read from the RTL and not proved.
- ``JOB_COMMIT`` and ``JOB_RIDE`` wait for the ingress to stamp the commit
  on an input frame and for the engine to see that frame. They remain
  assumptions on the input traffic: a frame must reach the ingress, and a
  stamped frame the engine, at least every 64 clocks while a commit waits.
- The table access is bounded by ``a_tbl_bound`` of ``ib_ctrl_chk`` in
  simulation.
- The scan unit's done waits for every result of the scan and for the dump
  writer, so it is bounded by the solver's scan and the writer together.
  It remains an assumption, as do the held answer and the dump engine.

.. list-table::
   :header-rows: 1

   * - Proof (``make formal-ci``)
     - Depth
     - Run time on the 8-core host, with ``TAKE_GAP`` 3
   * - ``slv_step_prove``
     - k-induction, 10
     - 3 minutes 18 seconds (52 seconds of processor time) at a load of
       about 30
   * - ``slv_scan_step_prove``
     - k-induction, 10
     - 1 minute 18 seconds with bitwuzla in ``make formal-ci`` on an
       otherwise idle host. With boolector the same proof took from 3 to
       12 minutes of processor time from run to run, and once passed the
       10-minute budget of ``formal-ci``, so it runs on bitwuzla
   * - ``sched_step_prove``
     - k-induction, 4
     - 1 second

The neighbour rules are proved on the units themselves:

.. list-table::
   :header-rows: 1

   * - Proof (``make formal-ci``)
     - Depth
     - Run time at a load of about 7
   * - ``stg_latency_prove``
     - k-induction, 2
     - 1 second
   * - ``ctrl_set_prove``
     - k-induction, 3
     - 1 second
   * - ``wst_bound_prove``
     - k-induction, 20
     - 1 second
   * - ``sgr_take3_prove``
     - k-induction, 12
     - 1 second
   * - ``scn_idle_prove``
     - k-induction, 4
     - 38 seconds at a load of about 57

The neighbour harnesses run at the reduced size with every other input of
the unit free: ``formal/ib_stg_fv.sv``, ``formal/ib_ctrl_set_fv.sv``,
``formal/ib_wst_fv.sv``, ``formal/ib_sgr_take_fv.sv`` and
``formal/ib_scn_idle_fv.sv``. The scan proof runs scans of K = 16 and one or
two directions, each bin handed over at most once a scan. The take proof
ties the offer to forward rows of K = 16 at N = 2, gives PE 0 room and
retires no row, so it covers the first eight takes after a reset. Each passing proof was also run once on a scratch copy with
a planted fault and failed:

.. list-table::
   :header-rows: 1

   * - Proof
     - Planted fault
     - Failed assertion
   * - ``stg_latency_prove``
     - Valid pipeline one stage longer
     - ``a_answer`` at step 10 of a BMC
   * - ``ctrl_set_prove``
     - Take without the non-empty solve set check
     - ``a_busy_set`` at step 3 of a BMC
   * - ``wst_bound_prove``
     - Ready granted only below two entries
     - ``a_ready_gap`` at step 6 of a BMC
   * - ``wst_bound_prove``
     - Done flags never cleared
     - ``a_busy_gap`` at step 19 of a BMC
   * - ``wst_bound_prove``
     - ``WST_RD_LAT`` of 3
     - ``a_lock_fall`` at step 6 of a BMC
   * - ``wst_bound_prove``
     - No flip at a commit frame
     - ``a_watch_ready`` at step 4 of a BMC
   * - ``sgr_take3_prove``
     - Admission refused while the next bin is eligible
     - ``a_take_gap`` at step 5 of a BMC
   * - ``sgr_take3_prove``
     - Pace one clock longer
     - ``a_pace`` at step 6 of a BMC
   * - ``scn_idle_prove``
     - Busy without the credit in flight
     - ``a_idle_owed`` at step 5 of a BMC

Three rules of the solver harness fail on the real units. Each check states
the rule exactly as the harness assumes it and runs under
``make formal-known``:

.. list-table::
   :header-rows: 1

   * - Check
     - Counterexample
   * - ``trn_drain_bmc12``
     - A frame is picked, a scan hold rises with its mark while the frame
       still arrives, and ``trn_slv_early`` stays high for more than 4
       clocks
   * - ``scn_credit_bmc16``
     - One result comes after the start of a scan of one direction without
       sums, and its credit is still held 4 clocks later

The bounds that hold in every mode also run in simulation: ``a_setup_bound``
(``SETUP_MAX``, 9 clocks) and ``a_values_bound`` (``VALUES_MAX``, 33 clocks)
in ``ib_slv_chk``, and ``a_arm_bound`` (``ARM_MAX``, 10 clocks) in
``ib_ctrl_chk``. The other steps wait on the array or on neighbours whose
timing depends on the mode.

Mode sweep coverage
-------------------

``make sweep-coverage`` runs ``make test``, then the eleven runs of ``make
sweep`` on the same coverage build into ``build/tests``, and then
``dv/coverage.py --sweep``, which merges the sweep's data with the CI suite's.
Besides the usual report it lists every legal bin of ``cg_mode`` that the
merged data does not hit, and it fails if there is one. A bin counts as legal
unless its waiver reason starts with "Illegal mode".

We ran the eight sweep runs once, on the coverage build of commit bbc3711
(whose RTL is that of 38f7492), and all eight passed. The CI suite was not
run on the coverage build. The merge took the sweep and 29 top-level tests
of the CI suite run on the same build (the 17 ``top_rand_*`` tests and the
reset, soft reset, disable and overflow tests), so its line and branch
figures are not those of the suite.

.. list-table::
   :header-rows: 1

   * - Bins
     - Count
   * - Legal ``cg_mode`` bins
     - 432
   * - Not hit by the merge
     - 63
   * - Waived as "Mode combination not run by the CI suite"
     - 189
   * - Of those, hit by the merge
     - 134

Eight of the 63 are hit by CI tests that the merge left out (for example
``top_sweep_ci`` and ``top_train_r4096``). The other 55 are waived bins that
the eight runs cannot reach, because they never train, keep R at 1 and run P
at its smallest legal value, which is at most 8.

Three runs were therefore added to ``make sweep`` for these modes
(``top_sweep_period_a``, ``top_sweep_period_b`` and ``top_sweep_train``,
listed in ``dv/top/README.md``). Between them they enter every one of the 63
bins, the eight above included, so the claim does not rest on CI data. We
ran them once on the coverage build of commit 6f41356, whose RTL and
testbench are those of main at 0c8bb95, and merged their data with the 37
files of the first run. The merge was made with ``dv/coverage.py --sweep``
on a folder of links to those files, so its line and branch figures and its
list of missing CI data do not describe the suite.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
     - Wall time
   * - ``top_sweep_period_a``
     - Failed on 6f41356 (testbench of 0c8bb95) and passes on 2fc10cc, whose
       testbench waits at a pause until ingress holds no beat
     - 1,084 s, and 1,415 s on 2fc10cc
   * - ``top_sweep_period_b``
     - Passes
     - 1,029 s
   * - ``top_sweep_train``
     - Passes
     - 31 s

.. list-table::
   :header-rows: 1

   * - Merge
     - Legal ``cg_mode`` bins not hit
   * - First run alone
     - 63
   * - With the three new runs
     - 0
   * - With the two passing new runs only
     - 19

The 19 bins that only ``top_sweep_period_a`` enters are the N and P pairs
of N = 2 to 9 at P = 4096, N = 2 to 4 at P = 3, N = 5 at P = 4 and N = 2 and
6 to 8 at P from 5 to 16, with M = 4 at P from 5 to 16, M = 7 at P = 4096
and R = 4096 with training off. That run failed on 6f41356 by the testbench
fault of the random seeds 92485137 and 188875556, and we ran it again on
the coverage build of 2fc10cc, where it passes.

The merge of record takes the eight runs of bbc3711, ``top_sweep_period_b``
and ``top_sweep_train`` of 6f41356, ``top_sweep_period_a`` of 2fc10cc and the
whole CI suite of the clean-clone CI run on 9aa006a (275 tests), every run
passing. ``dv/coverage.py --sweep`` on that merge lists no legal ``cg_mode``
bin unhit (0 of 432). The runs come from four trees, so the merge's line and
branch figures (72.5% and 69.6%) only show that data of different RTL does
not line up, and ``make sweep-coverage`` has not yet been run whole on one
tree. The 142 waivers of mode combinations that the CI suite does not reach
now name this measurement. The other 45 were dropped, because the CI suite
hits them.

Random regression
-----------------

``make regress COUNT=n`` draws n seeds with the newest generator version and
runs them two at a time. Seeds divisible by 4 run on the reduced build. A
failing seed is replayed from its drawn scenario by a ``top_rand_<seed>``
entry, so that generator changes leave it alone.

The run of record drew 200 new seeds with generator version 3 on commit
b104aa8 (the RTL of main with the specification branch merged), one at a
time next to other work, and reran the seven seeds that had failed in the
runs before it.

.. list-table::
   :header-rows: 1

   * - Seeds
     - Passed
     - Failed
   * - 200 new (48 on the reduced build)
     - 198
     - 2
   * - 7 earlier failures
     - 4
     - 3

The failing seeds of that run are kept as known-issue replays, except where
the generator was at fault (see below), and are listed in
``known_issues.rst``. The runs before it, on the commits between 6b66d27
and c7ac5c8, found these faults, which were fixed before the run of record:

- The model kept the full-size delay table address and first scan row in
  the reduced build.
- The testbench's row base for ``SCANGROUPS`` started unset.
- A reset ahead of the first pause could come before the first output frame,
  so the testbench waited for output that the paused source never gave.
- The soft reset and ENABLE clear tests judged the held output beat before
  the sinks had dropped tready, so a beat taken in that clock left nothing
  held (``top_soft_reset`` and the other CI reset tests pass with the fix).

Seed 23915149 failed because the generator put state reads at the pause
after an update boundary, where they come before the wait for its refresh
and find the array held. Version 3 now leaves that frame out, and the seed,
drawn again, passes. Seeds 1248475971 and 1223733912 failed because the
testbench waited for a burst in flight before it aborted a summed scan, whose
only write is its sum at the end. A summed scan is now aborted 100 clocks
after its START, and both replays pass. Seed 92485137 is
``top_rand_92485137``. The seeds of the run that hit features new in
version 3 (PERIOD 2 with a scheduled scan, a grouped scan after a mode
change, a soft reset and an ENABLE clear ahead of the pauses of runs with
several modes, and the reduced build with refreshes under traffic) are in
CI as fixed ``top_rand_<seed>`` entries. Their coverage was not measured.

Mutants
-------

``dv/mutants.tsv`` holds the deliberate test bugs: one-line faults, each
with its file, line, kind, old and new text, the tests that must catch it
and its status. The first 30 rows were drawn with ``shuf`` across the units,
half in control logic, and a second campaign drew one row for every 100
lines of every RTL file. Rows are never redrawn. A row leaves the table only
if it does not build or its line is gone, and a fault whose line was
rewritten moves to the line that now does the same job.

``make mutants`` runs the whole table, and CI runs it too. Each row is
applied to a copy of the tree and its tests run in the listed order, the
killing test first, until one fails. A kill is a failed check, a failed
assertion or the testbench's cycle watchdog. A build error, a generator or
runner failure and a wall-clock time-out are no kill and fail the run. The
models are built with source names relative to the copy and with
``ccache``, and the unchanged model of every first test is built before the
rows start. Verilator is told not to join its output files into larger ones
(``--output-groups 0``), so a mutant's build compiles again only the files
that its change reaches.

An equivalent row names its proof, and every proof works on the real RTL:

- ``proved by the equivalence check of <module>`` is run by ``make mutants``
  itself. Yosys elaborates and flattens the module from the tree and from
  the mutant's copy (with the parameter sets named in the row), turns every
  register into an input for its output and an output for its next value,
  pairs the two versions by register name and builds a miter, which ABC
  (``iprove``) must show can never fire. This is combinational equivalence
  on paired registers, so a fault whose effect depends on which states the
  rest of the block can reach fails it.
- ``proved by formal/<name>.sby`` is a SymbiYosys proof in ``formal-ci``.
  Some compare the real module with the mutated copy, which
  ``formal/mutant_copy.py`` makes from the table row at run time. The others
  prove on the real module the premises of the row's argument, for example
  that no logic reads a register while its reset value can differ. An
  assumption about another unit is proved as an assertion on that unit.

``make mutants`` fails when an equivalent row names no proof or a proof
that ``formal-ci`` does not run, and when more than two rows are waived.
It prints the count of every status.

History of the table
~~~~~~~~~~~~~~~~~~~~

No row was redrawn and no fault was rewritten. These rows left the table
and came back, or changed status for a reason other than a new run:

.. list-table::
   :header-rows: 1

   * - Rows
     - What happened
   * - M06, M13, M19, M21, M25
     - Left when the beam-weighting engine was rewritten, when its share was
       drawn again as M45 to M48. They are back with their own faults on the
       lines that now do their jobs: the segment flag of the scan (M06), the
       lane condition of the input ring (M13), the sign extension of the
       finished sums to ACC_W bits (M19, whose function is gone), the
       compaction index (M21) and the output ring offset (M25). M19 is
       proved equivalent, the others are killed by ``bwe_clear``.
   * - M44
     - Left when the PE stream was rewritten. It is back on the element
       operand of the forward sum (``element_im``) and proved equivalent.
   * - M07, M262
     - M07 was waived on an argument and is now proved by the equivalence
       check. M262 was listed as a survivor and takes the freed waiver.
   * - M261, M273
     - Listed survivors, now proved. The argument for M261 was wrong in one
       point: control loads the last direction at the edge that raises the
       scan start, not a clock before it.
   * - M157
     - Marked equivalent because the tied-off branch is never built at
       eight beams, but the reduced build has four beams and builds it.
       ``top_reduced_n8_k32_m4_p2`` kills it.
   * - M187, M283
     - The runner applies these faults to a line near the drawn one with the
       same text, not to the line their old argument described. Their proofs
       now cover the line that is changed.
   * - M071, M312
     - The input queue grew from 256 to 512 beats, so M071's old text now
       reads 512 and its fault (128 beats) is unchanged. M312 puts the old
       depth back and is killed by ``bwe_change_chain_worst``.
   * - M173, M222
     - Left because they do not build.
   * - M204, M240, M285
     - Left with their lines: the array's change flag became one continuous
       assignment, which holds no constant for M204's fault, M240's line
       was a field of a struct type that no module used and that was
       deleted, and M285's flag went with the old training mark rule.
