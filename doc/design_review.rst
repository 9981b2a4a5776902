Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each fault below was shown with a concrete failing
case, and the plan was fixed. A second reading of the fixed plan added R1 to
R6. The last column names the test or run that covers the case, or "planned"
where that test does not exist yet. Test names are those of ``make test``.

A second review round covered the architecture changes made after design work
had started: the beam-weighting engine's ring rule and input queue bound, the
beam-set shadow of the delay table, the weight store's held PREPARE and its
rules at the first frame and at a clear, the training hold from a state dump to
a latched refresh, and the rule for when the state store sweeps after a mode
change. We worked cases through the specification and recomputed the queue
bound with a small cycle model of the stated ring rule, which gives the
specification's 172 beats for its listed pair. That round added R7 to R14.
R15 was found later by a top-level run of a mode pair that the queue bound's
construction did not cover.

A third round reviewed the proposal of ``doc/wordlength.rst`` (Ranges of the
adaptive core): wider ranges for u, the solve stream, v and the weights, and
one weight exponent per beam and bin. The round worked cases through the
proposal on the weight side and on the adaptive core, and recomputed its
costs, partly with a float64 sketch of the recurrences. That
round added R16 to R29.

A fourth round reviewed a revision of that proposal, with the stream at 27
bits (9.18, and 7.20 for v), u at 9.18 and an exponent inside each 32-bit
weight word (two 14-bit mantissas and a 3-bit exponent) in place of the
shared exponent per beam and bin. The exponent in the word removes R16, R17
and R19 to R22, and the u range removes R23. R18 and R24 to R29 stand. The
round added R30 and R31, both against the revision. The RTL carries the
revision with both fixes: u at 9.20 and a 4-bit exponent with a bias of 17.
R18 is built (the EPS minimum), and R24, R25, R27 and R28 are still planned.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - DR1
     - Rows enter the array as x, so the stored factor is conj(Phi). Solving
       U^H z = a and U w = y gives conj(Phi)^-1 a. At N = 2 with R = I + 100
       bb^H, b = (1, j), w^H a = 0.02 + 0.99j and there is no null; on a line
       array the null lands at the mirror angle.
     - high
     - Forward solve U^T z = a with a unconjugated, backward solve conj(U) w
       = y, s = z^H D^-1 z.
     - ``top_refresh_sinr`` (look 10 degrees, interferers at 35 and -50
       degrees, SINR against float64 on the output), ``slv_n16`` and
       ``slv_exact_n16`` (weights against a float64 solve and the model),
       ``top_scan_bins_n16`` (sources at 10, 35 and -50 degrees, bit-exact with
       the model, whose spectrum ``test_spectrum_against_float64`` checks
       against float64 Capon)
   * - DR2
     - N = 2, K = 128, M = 8, P = 2, update period of one frame. Refresh r+1
       writes bins 0 and 1 into the pending bank of refresh r while its commit
       is still in flight, so one frame mixes two generations.
     - high
     - The pending bank is locked from ready until its flip passes the
       engine's read stage. A refresh starts only after the previous commit has
       taken effect.
     - ``wst_commit``, ``wst_solver_flow`` (lock), ``top_refresh_period1``
       (update period of one frame, no mixed frame); bounded proofs
       ``commit_lock_bmc32`` and ``commit_write_bmc24`` (``make formal``)
   * - DR3
     - A refresh samples override = 0, the host then overrides beam 1 and
       writes it while the solver still writes beam 1, and the commit mixes
       host and solver weights.
     - high
     - Shadow freeze and override masks, effective only when no commit or
       refresh is in flight; host writes are checked against the effective
       mask.
     - ``wst_commit``, ``wst_errors`` (override and PSLVERR), ``ctrl_all``
       (effective masks)
   * - DR4
     - E_k and s_floor were in input units while D is scaled by 2^-e_k. After
       a 50 dB jammer sets e_k = 10 the loading is 30 dB too high.
     - high
     - E_k kept in the scaled units of D and shifted with it; s_floor scaled
       by 2^-e_k.
     - ``top_train_jammer`` (trace shifted with D), ``top_refresh_jammer``
       (loading after a renormalization), ``slv_zero`` (floor scaled by
       2^-e_k)
   * - DR5
     - "d = 0 absorbs the row" also fires for x_j = 0, so a zero calibration
       coefficient on element 0 freezes training of the whole bin.
     - medium
     - Absorb only when d = 0 and x_j != 0; otherwise pass row and g on.
     - ``top_train_muted``
   * - DR6
     - The middle PE's single input queue took two forward visits and its own
       turn output. At N = 12 with depth 17 it deadlocks.
     - high
     - Separate forward and backward queues per PE, backward first, credit for
       a whole visit.
     - ``sgr_low_n``, ``sgr_mid_n``, ``sgr_high_n`` (every N from 2 to 16),
       ``sgr_rate``, ``top_train_jammer`` (N = 12), ``top_train_n2_k128``,
       ``top_train_n5_k16``, ``top_train_n13_k32``, ``top_train_n16_k64``,
       ``top_train_rate_k64``; bounded proofs ``sgr_hazard_bmc64`` and
       ``sgr_retire_bmc72`` (``make formal``)
   * - DR7
     - The flat weight layout depends on N, K and M. An old-mode refresh and
       new-mode host writes hit the same words, and old pending weights could
       commit into the new mode.
     - high
     - A mode change request discards pending weights and blocks solver
       writes, host writes use the new layout, each beam has a valid flag, and
       beams without new weights output zero.
     - ``wst_modes`` (valid flags), ``top_kchange``
   * - DR8
     - An all-zero bin has largest d = 0, below the low watermark, so every row
       shifted it up and e_k wrapped after about 128 rows.
     - high
     - Shift up only when the largest d is nonzero; e_k saturates.
     - ``top_train_zero_bin`` (134 rows of an all-zero bin and of a one-LSB
       bin)
   * - DR9
     - An update period shorter than a refresh queues refreshes, missing the
       20,000-cycle target.
     - medium
     - A boundary that finds a refresh running or uncommitted is skipped and
       counted.
     - ``ctrl_refresh`` (skip while running and while uncommitted),
       ``top_refresh_period1`` (48 skips of 64 boundaries counted)
   * - DR10
     - N = 2, P = 1, M = 8 is legal but needs eight output samples a clock;
       four synthesis engines and 32-bit lanes give four.
     - high
     - Eight synthesis engines; 64-bit egress lanes carry beams e and e + 4.
     - ``sfb_full_rate``, ``top_n2_k16_m8_p1``
   * - DR11
     - Each lane's filter needs 16 history reads a clock, each synthesis
       engine 16 state accesses, and the shared prototype 16 reads, against
       one-read RAMs.
     - high
     - History, synthesis state and prototypes split into 16 banks by tap and
       parity.
     - ``afb_rates``, ``afb_sizes``, ``sfb_full_rate``, ``make elab``
   * - DR12
     - With one training buffer, N = 16, K = 16, P = 4, R = 6 trains every
       other frame; the hazard window was misstated.
     - medium
     - Double-buffered training buffer; window restated as 24 x K/2 per chain.
     - ``top_train_rate_k16``, ``top_train_rate_k64`` (R P = 2 T_row, no
       skip)
   * - DR13
     - Lane n mod 4 with a per-lane FFT caps the input at N/ceil(N/4), 2.5 at
       N = 5.
     - medium
     - None needed: the per-lane FFT bounds each lane to one sample a clock.
       The ceilings are listed in the interface specification.
     - ``ctrl_legal``, ``top_legality`` (rule 6 at and past each ceiling)
   * - DR14
     - The busiest PE does about 297 operations per bin and a scan slice could
       delay a refresh by about 4,600 cycles.
     - medium
     - Budget restated for the busiest PE (about 9,500 cycles); scans yield to
       a refresh at the next item.
     - ``top_refresh_target`` and ``top_refresh_target_traffic`` (19,007
       clocks with a training frame in progress), ``top_scan_refresh`` (18,327
       clocks with a scan group running at the boundary), ``slv_scan_refresh``
   * - DR15
     - At P = 1 an output lane is busy every clock, so a FIFO only delays a
       loss.
     - medium
     - The specification states the stall allowance per duty and the drop
       counter.
     - ``egress_p1``, ``egress_p2``, ``top_egress_within``,
       ``top_egress_overflow``
   * - R1
     - Old mode N = 4, M = 2 with beam 0 in bank 0 and beam 1 in bank 1. After
       a request for N = 8, beam 0's new weights go to bank 1 at addresses 0 to
       7, over beam 1's live bin-0 weights.
     - high
     - PREPARE gathers every valid beam into one bank during one frame (the
       engine's merged words are written back) and moves them at the next
       frame. New-layout writes are accepted only after that.
     - ``wst_modes`` (gather)
   * - R2
     - A refresh marks four beams ready, the host freezes beam 0 before the
       frame sync, beam 0 never flips and keeps its bank locked, so every later
       refresh is skipped.
     - medium
     - Effective masks are held from the start of a refresh until all its
       flips have passed the engine, and while a host commit is in flight.
     - ``ctrl_all`` (mask hold for host commits), ``ctrl_refresh`` (freeze
       between done and commit), ``top_refresh_masks``
   * - R3
     - N = 16, K = 128, P = 4 to N = 4, K = 128, P = 1 at full rate. The old
       frame's backlog of 256 filter clocks never drains, and a new frame needs
       1,216 samples of history against 1,088 per slot.
     - high
     - Analysis history sized for the backlog under every sequence of legal
       modes at full rate (16 banks of 512 samples per lane). The planned 1,088
       words per slot also failed in steady state at N = 16, K = 128, P = 4.
     - ``afb_change``
   * - R4
     - A soft reset during a 16-beat AXI burst abandons 11 beats, and an egress
       lane drops tvalid without a handshake.
     - high
     - Soft reset holds every offered egress beat until taken before clearing.
       The AXI4 writer will complete accepted bursts and collect responses.
     - ``egress_p1``, ``egress_p2``, ``top_soft_reset``, ``axw_clear``,
       ``axw_reset``, ``ctrl_jobs_abort``, ``top_scan_srst`` and
       ``top_axi_reset`` (soft reset and reset with bursts in flight, the
       port checker ``ib_axi_port_chk`` and the memory model count every beat)
   * - R5
     - A soft reset in mid-snapshot leaves a free-running source at slot 2,
       which the cleared ingress takes as slot 0, permuting elements for good.
     - high
     - After any reset ingress discards beats on every active lane until each
       holds a frame-sync beat, then starts at slot 0 of that frame.
     - ``ingress_lanes``, ``top_soft_reset``, ``top_soft_reset_n5``
   * - R6
     - N = 16, K = 64, P = 4, R = 6 keeps both training buffers busy, so a
       scan that yielded to training never gets the array back.
     - medium
     - A scan that yielded gets its next bin after at most two training frames,
       with a refresh still first; this is part of the job-progress bound.
     - ``top_train_rate_k64`` (the training load alone), ``top_scan_train_max``
       (a scan at N = 16, K = 64, P = 4, R = 6, every group within two
       training frames), ``slv_scan_hold``; the scheduler's progress proof is
       listed in ``known_issues.rst``
   * - R7
     - The queue bound of 172 beats is not the worst pair under its own
       construction. With the ring rule as stated and the new mode's
       first frame 192 clocks late, right behind the old mode's last
       frame and followed back to back, N = 16, K = 32, M = 8, P = 8
       changing to N = 16, K = 32, M = 5, P = 5 fills the queue to 216
       beats, and the backlog stays because the new mode's words fill
       every clock.
     - medium
     - The front model now runs the new mode until it is on time again. Over
       every ordered pair the worst is this pair at 217 beats with the head
       beat, restated in the architecture. The 256-beat queue keeps 39 to
       spare, so the RTL stays. Two changes in a row are not bounded (see the
       architecture).
     - ``bwe_change_burst_worst`` (the pair on the RTL, queue peak checked
       against 217)
   * - R8
     - The ring rule writes a taken beat in the next clock and issues a word
       once the ring holds its samples. If a beat taken in clock t serves words
       only from t + 2, then at N = 15, K = 64, M = 1, P = 4 every pair costs a
       clock, and the queue grows by about 14 beats a frame and overflows after
       about 18 frames. If the word in t + 1 reads the ring, it gets the sample
       64 positions older.
     - low
     - State that a pair counts as held from the clock after its last beat is
       taken. A word issued in that clock, the clock of the ring write, reads
       its window a clock later from the ring, after the write has landed, so
       the holding register needs no read path.
     - ``bwe_rate_n11_k64``, ``bwe_rate_n11_k128``, ``bwe_rate_n13``,
       ``bwe_rate_n14``, ``bwe_rate_n15`` (one beat in the queue, and every
       output bit-exact, so words issued in the write clock read the new
       samples)
   * - R9
     - K = 16, N = 4, M = 2, P = 1. The host writes WCOMMIT for beam 0 and then
       PREPARE before the frame carrying the commit reaches the engine. The
       interface says PREPARE drops every ready flag (and a refresh's ready
       flags not yet flipped), so beam 0 keeps its old weights. The store now
       takes the PREPARE only after that frame, so beam 0 flips. WSTATUS.READY
       read in between and a WCOMMIT written in between are not specified.
     - medium
     - Specify in the interface that PREPARE reaches the store once every frame
       carrying an earlier commit has reached the engine, that those beams flip
       and set COMMIT_DONE, and that a WCOMMIT in that window is refused with
       PSLVERR instead of being dropped. The refusal covers every clock with
       LAYOUT_READY low, because the store also ignores a commit while it
       gathers.
     - ``ctrl_prepare_commit`` (a stamped frame flips and sets COMMIT_DONE
       after PREPARE, and WCOMMIT before the store's prepare and while the
       layout is not ready answers PSLVERR and commits nothing)
   * - R10
     - A frame carrying a commit reaches the engine in the clock of a soft
       reset's clear. The interface drops that commit, and also sets
       COMMIT_DONE whenever a frame carrying a commit reaches the engine, so
       the bit after the clear is not defined.
     - low
     - State that a commit dropped at the clear flips nothing and does not set
       COMMIT_DONE, and that control's count of commits in flight is cleared
       with it.
     - ``wst_clear_change`` (a frame with a commit in the clock of the clear
       flips nothing and gives no ``wst_ctrl_commit_seen``),
       ``top_srst_race_subset`` (a soft reset at every offset of a window around
       the first frame of a new mode, the beam subsets checked at the ports),
       ``ctrl_prepare_commit`` (a commit cut by a clear sets no COMMIT_DONE and
       does not hold back the next PREPARE)
   * - R11
     - U = 1, N = 2, K = 16, P = 1, R = 10. A refresh ends and its commit rides
       a frame, and the host requests a state dump. The first boundary in the
       dump's hold is skipped because that commit has not taken effect, but it
       records the buffers. A frame selected after it fills a buffer. The later
       boundary that latches the next refresh leaves the records alone, so that
       buffer trains after the refresh, where without the dump it would train
       first. The interface says the refresh solves on exactly the frames
       selected before its boundary.
     - medium
     - Fixed as proposed. Control gives the decimator ``ctrl_trn_take`` in the
       clock after the pulse, and only a boundary it takes records the buffers.
     - ``top_dump_skip_hold`` (a boundary skipped and a later one latched
       inside a dump's hold); ``trn_hold`` and ``trn_mark`` drive the take as
       the old rule did
   * - R12
     - A COMMIT of a mode with TRAIN = 0 aborts a refresh of N = 16, K = 64,
       P = 4, R = 6 while both training buffers hold rows. When the new mode's
       first frame reaches the decimator, buffer X is on offer and buffer Y is
       full but not on offer, because only the oldest full buffer is offered.
       Y's rows are neither on offer nor in flight, so the sweep rule lets the
       store sweep and take the new N and K after X. Whether Y's 64 rows are
       then trained into the new layout, dropped or waited for is not stated.
     - medium
     - A frame of another generation drops every old buffer at the decimator,
       selected or not (R13), so the second buffer's rows are dropped too.
     - ``trn_change_gen``
   * - R13
     - A (N = 16, K = 64, P = 4, R = 6, TRAIN = 1), then B (N = 2, K = 16,
       P = 1, TRAIN = 0), then C (N = 4, K = 16, TRAIN = 1). The COMMIT of B
       aborts a refresh while both buffers hold A rows. B selects no frame, so
       nothing drops them, and they train for about 1,450 clocks after the
       commit. B's first sample leaves egress about 900 to 1,300 clocks after
       the commit, so the COMMIT of C is legal while A rows remain. C takes A's
       generation bit, so those rows are read with C's N and K, C's first
       frame does not drop them, and the array sees no generation change
       before C's rows, so the store never sweeps for C.
     - high
     - Fixed by the first half of the proposal: old buffers drop their untaken
       rows, and a buffer being filled is dropped whole, when a frame of
       another generation reaches the decimator. Old rows therefore end with
       the first frame of B, long before C can be committed. MODE_BUSY is not
       extended.
     - ``trn_change_gen`` (changes to TRAIN = 0 and with TRAIN_EN clear);
       no top-level test of the three-mode sequence
   * - R14
     - N = 8, K = 16 changing to N = 6, K = 32, TRAIN = 1 in both, with
       TRAIN_EN cleared after the old mode's last selected frame. The new
       mode's first frame reaches the decimator while old rows are in flight,
       and a soft reset clears the array before they retire. The store ignores
       the cut rows, so by the sweep rule it never takes the new N and K. The
       change has ended at the clear, a scan START is accepted, and its first
       group waits for a sweep that never comes.
     - high
     - The store now takes its generation from the decimator, which names the
       generation of the first frame after the clear, so no old row has to
       retire. Until that frame arrives a job waits, so a scan started after a
       soft reset with no input waits for input.
     - ``trn_change_gen`` (soft reset case), ``top_rand_101``
   * - R15
     - N = 16, K = 128, M = 2, P = 4 changing to N = 16, K = 16, M = 5,
       P = 5 under full-rate traffic. The analysis bank, the FFT and the corner
       turn each spend 256 clocks on the last K = 128 frame, so the first
       K = 16 frames reach the engine about 440 clocks late. The new mode's
       words fill every clock, so the delay stays in the queue as about 350
       beats, and the 256-beat queue overflows (``a_in_room``). The bound of
       R7 took the new frame as 192 clocks late behind the old one. A chain
       that ends in a mode of one beat a clock holds the delay as more beats.
     - high
     - The queue holds 512 beats. The front model now times every frame
       through the four units from the unit latencies, and its bound over
       every sequence of legal modes is 496 beats (architecture, Unit notes).
     - ``top_change_big_small`` (the pair at the top level, 339 beats),
       ``bwe_change_chain_worst`` (the worst chain found on the engine, 475
       beats against the model's 476)
   * - R16
     - Valid beams sit in both banks and the host writes PREPARE. The store
       copies the next frame's words into bank 0 and moves beam 0 there, but
       the proposal copies no exponents, so beam 0 reads the new mantissas
       with an older exponent (w^H a = 1/8 in a bin whose exponent went from
       3 to 0) until the new mode starts.
     - high
     - The copy writes each run's exponent in the frame of its word, and
       LAYOUT_READY rises only after both are copied.
     - Not built: the exponent sits in each weight word, so there is no exponent table to copy
   * - R17
     - N = 2, K = 128, M = 8, P = 1. A 32-weight word holds 16 (beam, bin)
       runs and the engine reads a word a clock, so it needs 16 exponents a
       clock from each bank. One small macro gives one, the engine cannot
       stall, and samples are dropped.
     - high
     - Exponents are banked by run index mod 16, the two aligned groups of a
       word are read with it and carried WST_RD_LAT clocks with the data, and
       each run end gets a shift by 14 - e. The cost table takes the arrays,
       multiplexers and 32 shifters.
     - Not built: the engine reads each weight's exponent from its own word
   * - R18
     - N = 2, EPS = 0x0001, an interferer 0.019 samples from broadside. The
       weight peak grows as 1/sqrt(eps), about 90 here, so v saturates at +-64
       and w^H a misses by 1.24 dB. Every scene of the study ran at EPS =
       0x0010.
     - high
     - State the lowest EPS the widths hold, have the checker refuse lower
       values, and run the study at that EPS.
     - Built: a write that would leave EPS below 0x0010 returns PSLVERR, and
       the range study runs at 0x0010. ``ctrl_eps_min``,
       ``top_refresh_eps_min_n2``, ``top_refresh_regs``
   * - R19
     - A weight dump runs while a host commit flips an overridden beam between
       two captured words. Exponents appended after the last word come from
       the new bank, so runs captured before the flip dump old mantissas with
       new exponents, which were never in use.
     - medium
     - Each word's beats are followed by an exponent beat captured from the same
       engine read, with 0 for a beam that is not valid.
     - Not built: the dump writes whole weight words
   * - R20
     - A beam adaptive earlier is overridden, and the host writes its Q2.14
       weights as today and commits. Its pending bank still holds a solver
       exponent of 4, so the host weights act 16 times larger. Exponents also
       have no value after rst_n.
     - medium
     - Exponents reset to 0, a host write of element 0 of a (beam, bin) clears
       the run's pending exponent, and exponent writes follow the weight-write
       rules (override, lock, PREPARE to LAYOUT_READY, new-mode K and M).
     - Not built: a host word carries its own exponent, and the word 0 is a zero weight
   * - R21
     - The exponent table has no address layout. With the weights' fields and
       the add-one rule, 16 writes at N = 4 walk elements 4 to 15 of bin 0 and
       never reach bins 1 to 15.
     - medium
     - TBL_SEL 6 with BIN in TBL_ADDR[6:0] and BEAM in [9:7] (reduced build
       [4:0] and [6:5]), e in TBL_DATA[2:0].
     - Not built: there is no exponent table
   * - R22
     - A v part of 2 - 2^-20 fits e = 0 before rounding but rounds to 2^15,
       which the 16-bit mantissa cannot hold. A saturated v needs e = 6.
     - low
     - e is the smallest value for which every rounded part fits, 0 to 6, and the
       specification states the range and the rounding.
     - ``slv_weight_word`` (both sides of every exponent boundary), ``test_slv.py`` of ``make model-test``
   * - R23
     - N = 16, K = 64, LAMBDA = 0xF000, two interferers at 50 dB INR: the study
       reports a stored u of 178, beyond the +-128 of 8.20, so rows that meet
       the clamp break energy preservation within rounding.
     - medium
     - Take 9.20 for the stored and working-copy u, which fits the same 64-bit
       column, or make the clip a stated exception with its own test.
     - ``top_refresh_interferers_n16``, ``make study-range`` (every scene at 9.20)
   * - R24
     - N = 3, two rows, element 0 about 50 dB down. The stored u reaches 244
       and clips at +-128, the loading stream then loses its cancellation and
       reaches 650, and the weights miss the float64 weights of the loaded
       stored state by about 1,000 LSB. The study measured the other words
       with u open.
     - medium
     - Measure the other words with the stored u clamped at its range, add
       few-row scenes with a weak element, and widen the loading stream or
       state how such bins deviate.
     - planned
   * - R25
     - With u up to +-128 and X' up to +-2, x_j u_ji reaches 512 per part
       against the +-128 of the 8.18 training stream. A full-scale jammer from
       a new direction after a large-u state saturates the stream. The study's
       onset scenes stayed 9 dB below full scale.
     - medium
     - Run a full-scale onset after a large-u state, and size the training
       stream from the largest x times the largest u, or state its
       saturation with a test.
     - planned
   * - R26
     - The 27 x 28 stream multiplier needs a deeper partial-product tree than
       the two-stage 24 x 12 split of today. A third stage adds about 15
       clocks to a row at N = 16 and about 150 to a refresh, against 517
       clocks of margin on the 20,000-clock target.
     - medium
     - State the split and stage count, re-derive the PE delay constants, and
       rerun the row interval and refresh time measurements.
     - The quarter products fit the two stages that the product had, so no stage was added and the PE offsets stay (``make synth-ib_sgr_pe``, 82 ps); ``sgr_*``, ``top_refresh_target``
   * - R27
     - The study's few-row threshold of 2 LSB was set after one bin reached
       1.05 LSB, and its float64 reference is built from the stored state, so
       a clipped stored u never counts against it.
     - medium
     - Derive the bound from the rounding analysis before the run, find the
       cause of the 1.05 LSB, and add a reference built from the training
       rows.
     - planned
   * - R28
     - Every scene runs EPS 0x0010, FC_FS = 0 and looks within 30 degrees of
       broadside, and no scan direction is run. Scan delays of +-8 samples
       took the forward stream to 51 in the sketch, against 31 for the beams
       on the same state.
     - medium
     - Add scan rows over the delay table, lower LAMBDA, a nonzero FC_FS and
       the spectrum scan scene of the requirements, and state which register
       ranges the widths cover.
     - planned
   * - R29
     - Rounding by a run's exponent needs the run whole, so the solver output
       queue must hold wider parts and the solver port needs an e field. The
       cost table also leaves out the wider PE delay line, backward sum
       slots, v hold, exponent multiplexers and shifters.
     - low
     - Carry e with every weight write and cost each wider word.
     - The solver rounds each weight from its own two parts, so no run is held (``slv_weight_word``, ``slv_exact_*``)
   * - R30
     - N = 16, K = 64 and 128, FC_FS = 4, a half-wavelength line, two
       interferers at 50 dB INR, LAMBDA = 0xFF00, EPS = 0x0010. Every float64
       weight lies below 0.16, so each is written at exponent 0 with an LSB of
       2^-13, coarser than the 2^-14 of Q2.14. Over 12 seeds the residual
       interference is up to 1.68 dB worse than float64 with only the
       weights quantized, against the 1 dB target (0.55 dB with Q2.14).
     - high
     - Use bit 31 as a fourth exponent bit with a bias, so that the weight is
       the mantissa times 2^(EXP - 17) and small weights get an LSB down to
       2^-17. The engine's sums grow by about 8 bits.
     - ``make study-range`` (every scene passes with the bias of 17), ``top_weight_exp_n4_k16``, ``bwe_exp``
   * - R31
     - N = 4, one interferer at 50 dB INR, LAMBDA = 0xFFF8. After the
       interferer moves and the array trains on, each row changes u by less
       than half an LSB of 2^-18, so u stops short of its target. The
       residual interference ends about 32 dB worse than float64 (within 3 dB
       at 2^-20), about 1.5 dB of SINR. The stall starts above LAMBDA 0xFFD5
       at 2^-18 and above about 0xFFF5 at 2^-20.
     - medium
     - Keep the LSB of 2^-20 with 9 integer bits (29-bit u, 58 bits of a
       64-bit column) and a 27 x 29 stream product. State the highest LAMBDA
       the widths hold and add a test that moves an interferer under slow
       forgetting.
     - u keeps its LSB of 2^-20 at 9.20. ``make study-range --stall`` measures the highest LAMBDA (``doc/known_issues.rst``); no top-level test moves an interferer
