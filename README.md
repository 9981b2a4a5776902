# Ibarra-MVDR

Ibarra-MVDR is a wideband adaptive MVDR array beamformer IP block in
SystemVerilog. It takes 2 to 16 antenna elements on four AXI4-Stream lanes,
splits the band into 16 to 128 sub-bands with a 2x-oversampled polyphase filter
bank, weights every sub-band for up to eight beams and returns each beam to the
time domain on four output lanes. Every size is a run-time mode of one build,
clocked near 480 MHz on ASAP7.

```
 4 x AXIS in -> ingress -> analysis FB (polyphase + FFT, x4) -> calibration -> corner turn
                                                                    |             |
 4 x AXIS out <- egress <- synthesis FB (x8) <- beam weighting (32 MACs) <--------+
                                                     ^              |
               APB4 -> control (scheduler) -> weight store    training decimator
                                                     ^              |
                           steering generator -> SGR training array (2 x 8 PEs) <-> state store
                                                 (training, loading, solves)

               spectrum scan, weight and state dumps -> AXI4 writer -> 128-bit AXI4
```

## Features

- Four 32-bit input lanes (16-bit I/Q), element n on lane n mod 4, frame sync
  on tuser, lane alignment, realignment at frame sync after any reset, and rate
  pacing with backpressure.
- Polyphase analysis with 8 taps per branch and a loadable prototype, one
  run-time-sized two-parallel FFT per lane. Sizes change from frame to frame
  at full rate without a gap.
- Per element and bin calibration, corner turn to bin-major order.
- 32 complex MACs, legal when 2 x (N/P) x M <= 32, with double-buffered
  weights (32-bit words of two 14-bit mantissas and a 4-bit exponent), frame-sync commit, per-beam freeze and host override, and hitless
  layout changes across modes.
- Eight synthesis banks, four 64-bit output lanes carrying beams e and e + 4,
  drop counting on sink overrun.
- Training core: a decimator that copies one analysis frame in R into a
  double-buffered training buffer, a squared Givens rotation array of two
  chains of eight complex PEs with forgetting factor, and a state store of D,
  U, a block exponent and a trace per bin, renormalized in place. Every bin
  of every mode trains while the beams flow, and software reads the state
  through the table port.
- Adaptive refresh: at every update boundary a job scheduler hands the array
  to the weight solver, which loads a working copy of each bin's factor
  relative to its trace (EPS of at least 2^-12, so every weight stays within
  its word), solves the MVDR weights of every beam that is neither
  frozen nor overridden on the same PEs, and commits them hitlessly at a frame
  sync. A steering generator forms exp(-j 2 pi f tau) for arbitrary geometry
  from a delay table of 8 beam sets and 256 scan directions. Beam-set delays
  go to a shadow that each refresh takes at its start, so the host can write
  them at any time.
- Capon spectrum scan over up to 256 directions of the delay table, per bin
  or summed across bins, from the loaded working copies on the same array
  (P = 2^e_k / s in IEEE-754 binary32). Scans start from the host or every
  given number of update periods, yield to a refresh at the next item and to
  training between groups of 16 bins.
- Weight dumps after every refresh (the weights the engine reads) and state
  dumps of D, U, block exponent and trace on request.
- An AXI4 write master for scan results and dumps (INCR bursts of up to 16
  beats that never cross 4 KB, four bursts outstanding, sticky error status
  and interrupt, and a soft reset that completes every offered burst).
- APB4 registers with a configuration checker, indirect table port and
  interrupts. The register header is `sw/ib_mvdr_regs.h`.

## Use

```
make lint test coverage elab mutants
make model-test
make formal-ci
```

These are the checks that CI runs. `.ci/run` runs `formal-ci`, `model-test`,
`lint`, `elab` and `mutants` beside `test`, and then `coverage`. `lint` runs
Verilator -Wall and slang on `rtl/ib_top.f` (and Verilator again with the
checkers of `rtl/ib_chk.f`), `test` builds every self-checking test listed in
`dv/**/manifest.toml` with line, branch and cover-bin coverage and runs it,
`coverage` merges that data and fails below 90% of lines or branches,
`model-test` runs the reference model's own checks against NumPy, `elab` has
Yosys read the whole design and check it for latches, loops and bad drivers,
`mutants` runs every deliberate fault of `dv/mutants.tsv` against its
tests or its equivalence check and prints the count of each status, and
`formal-ci` runs the SymbiYosys proofs that finish within 10 minutes. Outside CI, `make formal` runs every proof, `make
formal-known` the undecided and failing ones of `doc/known_issues.rst`, `make sweep` the mode sweep, `make queue-bound` the engine input queue's bound, `make regress COUNT=n` n new random
seeds, `make study`, `make study-sgr`, `make study-slv`, `make study-loop` and `make study-range`
the wordlength studies, `make synth` unit synthesis and `make pnr` the layout of every unit and
part, one after the other (`make pnr UNIT=<unit>` lays out one). A reduced-size build for layout is selected with
`+define+IB_REDUCED` (8 elements, 32 bins, 4 beams); the product build is the
full-size one. The Python tools run from a venv that `make` creates with
NumPy, SciPy and pytest.

## Layout

| Folder | Contents |
|---|---|
| rtl/ | RTL, one module per file; `ib_top.f`, checker list `ib_chk.f`, lint waivers `lint.vlt` |
| rtl/chk/ | Bound assertion checkers |
| dv/unit/, dv/top/ | Unit testbenches and the top-level testbench |
| dv/model/ | Bit-exact Python reference model, prototype design, vector writer, wordlength study |
| dv/tests/cases/ | Scenarios and prototypes written by the project |
| formal/ | SymbiYosys proofs |
| doc/ | Specification (`interface.rst`, `architecture.rst`), design review, verification plan, wordlength study, synthesis, layout, known issues |
| syn/ | Elaboration, synthesis, timing and layout scripts, flow config, SDC |
| sw/ | C register header |

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Reconstruction with unity weights, N = 4, K = 64 | error 60 dB below the signal | 77.7 dB SNR, peak error 8 LSB | `make test` (`top_recon`) |
| Dropped samples at full input rate | 0 | 0 in every top-level scenario that stays within the sink allowance, including N = 16 K = 64 M = 4 P = 4, N = 4 K = 128 M = 4 P = 1, N = 2 K = 16 M = 8 P = 1, N = 5 K = 32 M = 6 P = 2, N = 8 K = 64 M = 8 P = 4 and K changes under traffic | `make test` (`top_*`) |
| Mode sweep at full input rate, every legal N, K and M with P at its smallest legal value, changed under traffic | 0 dropped, bit-exact | 0 dropped and bit-exact over all 396 legal modes: 28 modes and 27 changes (the M = 1 modes with N = 11 and 13 to 15, each followed by K = 16) in CI, and 368 modes and 360 changes in the eight parts of the rest; three more parts for long periods, R above 1 and training pass, and with the CI suite every legal mode cover bin is hit (432 of 432) | `make test` (`top_sweep_ci`), `make sweep`, `make sweep-coverage` |
| Engine input queue over every sequence of legal modes at full rate | within its 512 beats | bound 496 beats from the frame-level front model; 475 beats on the RTL for the worst chain found (476 in the cycle model); 339 at the top level for the worst pair, N = 16 K = 128 M = 2 P = 4 to N = 16 K = 16 M = 5 P = 5 | `make queue-bound`, `make test` (`bwe_change_chain_worst`, `top_change_big_small`) |
| Output SINR loss of the fixed-point chain against float64, two interferers at 50 dB INR | within 0.5 dB | 0.10 dB | `make study` |
| Reconstruction of the bit-exact model at the specified widths, K = 16 to 128 | 60 dB | 77.8 dB to 72.4 dB | `make study` |
| Training row interval, N = 16 | one row per 12 clocks | 10.9 clocks per row at K = 16 and 11.0 at K = 64 in the array testbench; 8.7 and 10.6 clocks per row while draining at the top level, with no skipped frame at R P = 2 T_row (K = 128 is refused at N = 16 by rule 9) | `make test` (`sgr_rate`, `top_train_rate_k16`, `top_train_rate_k64`) |
| Trained state against the bit-exact model, N = 16 K = 64, N = 2 K = 128, N = 5 K = 16 and corner cases | bit-exact | bit-exact | `make test` (`top_train_*`, `sgr_*`) |
| SINR loss of weights solved in float64 from the trained fixed-point factor, two interferers at 50 dB INR | within 0.5 dB | 0.04 dB | `make study-sgr` |
| Mutants killed | 30, at most 2 waived; every mutant of the second campaign killed or proved equivalent | 303 rows over every RTL file, all run in CI: 251 killed, 50 proved equivalent on the real RTL (12 by the equivalence check, 38 by SymbiYosys proofs), 2 waived (M191, M262) | `make mutants`, `make formal-ci` (`mutant_*`) |
| Stream conservation, calibration through corner turn | proved | bounded proofs pass at depth 48 (order) and 36 (data, 6.5 minutes with Bitwuzla, over the CI budget on a loaded host) | `make formal-ci` (`conserve_order_bmc48`), `make formal` (`conserve_data_bmc36`) |
| No row hazard in the bin interleave; every admitted row retires within 48 clocks (N <= 4, two PEs a chain) | proved | bounded proofs pass at depth 64 (hazard, 21 minutes) and 72 (retire bound, 19 minutes) with `abc bmc3` | `make formal` (`sgr_hazard_bmc64`, `sgr_retire_bmc72`) |
| Weight refresh, N = 16 K = 64 M = 4, a training frame in progress at the boundary | last weight within 20,000 clocks of the update boundary | 19,067 clocks from the boundary frame's first input beat (`REFRESH_CYCLES` 18,785), also under traffic | `make test` (`top_refresh_target`, `top_refresh_target_traffic`) |
| Output SINR with adapted weights against float64 MVDR weights from the same snapshots, two interferers at 50 dB INR (the look signal and the interference plus noise each pass alone through the adapted weights, and their powers are taken on the beam's output samples) | within 0.5 dB | 5.14 dB against 5.20 dB (0.06 dB) on the output samples, N = 8 K = 32; 0.04 dB at N = 16 K = 32 with the interferers 35 to 60 degrees off the look at 49.8 dB INR; 0.13 dB at worst over the model's grid; 0.009 dB at worst over the 76 scenes of the range study | `make test` (`top_refresh_sinr`, `top_refresh_interferers_n16`), `make study-slv`, `make study-range` |
| Residual interference against float64, measured as the SINR row | within 1 dB | 0.06 dB at N/K = 16/16 on the output samples after the width change (2/128, 4/64 and 8/32 gave 0.00, 0.00 and 0.05 dB before it); 0.31 dB at worst over N in {2, 4, 8, 16} and every K in the model (N = 16, K = 128 is refused by rule 9); 0.011 dB at worst over the 76 scenes of the range study | `make test` (`top_refresh_residual_*`), `make study-slv`, `make study-range` |
| w^H a for every beam and bin of every refresh | 1 within 0.05 dB | 0.004 dB with an interferer 0.15 samples from the look direction at N = 2; 0.002 dB with interferers 0.02 to 0.04 samples from it at the smallest EPS (a smaller EPS is refused); 0.030 dB at worst over the 76 scenes of the range study, which include interferers inside the look direction and fewer rows than N | `make test` (`top_refresh_*`), `make study-range` |
| Solved weights against the bit-exact model | bit-exact | bit-exact at N = 5, 16 and an all-zero factor, and at the top level with fewer random training rows than N at N = 8 (3 rows) and N = 16 (5 rows) | `make test` (`slv_exact_*`, `top_refresh_random_rows_*`) |
| Steering generator against float64 | stated bounds 1.27e-5 rad and 1.39e-5 | 1.19e-5 rad phase and 1.32e-5 magnitude error at worst | `make test` (`stg_accuracy`) |
| Solver rows (loading, frozen, backward) progress on the array, N <= 4, two PEs a chain | proved | the order and flight checks and the PE phase rule are proved by k-induction at depth 7 with helper invariants; a retire at least every 64 clocks while rows are in flight passes as a bounded proof at depth 72 (`abc bmc3`) | `make formal-ci` (`solve_retire_bmc72`), `make formal` (`solve_order_prove`) |
| Solver sequencer progress (refresh, scan, refresh preempting a scan), N = 2, K = 16, one beam, abstract array | every scheduled job finishes within a stated bound | partly met: every step of the sequencer and of the control schedulers is proved within its bound by k-induction, and the sums bound a refresh at 3,705 clocks from start to done and a two-direction scan at 3,306 (457 clocks measured for a refresh at this size); they rest on the array's 64-clock retire gap, which is proved over 72 clocks only, and on neighbour rules, of which the steering latency, the store's ready, busy and lock times, the solve set and the scan unit's idle with every credit back are proved on their units, two fail there (`trn_drain_bmc12`, `scn_credit_bmc16`) and the rest are not discharged, and the cover of a finished scan (`slv_cover140`) is undecided | `make formal-ci` (`slv_step_prove`, `slv_scan_step_prove`, `sched_step_prove`, `stg_latency_prove`, `wst_bound_prove`, `ctrl_set_prove`, `sgr_take3_prove`, `scn_idle_prove`), `make test` (`slv_n2_k16`), `make formal-known` |
| Atomic weight commit: one bank per beam and frame, no write into a bank a frame may read, locks, flips only at commit frames | proved | bounded proofs pass at depth 24 to 32 at reduced size, with two slots a RAM | `make formal-ci` (`commit_write_bmc24`, `commit_lock_bmc32`, `commit_flip_bmc32`, `commit_bank_bmc32`, `commit_cover24`) |
| Capon peaks of the block's spectrum read from memory against the float64 spectrum of the same snapshots (four-element line array, sources at 60 and 120 degrees, 10 dB SNR, 120 snapshots, 181 directions) | within one grid step | 60 and 120 degrees against 60 and 120 (0 steps) | `make test` (`top_scan_thesis`) |
| Scan results against the bit-exact model, N = 16 K = 64, 256 directions, per bin and summed | bit-exact | bit-exact; 187,376 clocks per bin and 187,685 summed (`SCAN_CYCLES`) | `make test` (`top_scan_bins_n16`, `top_scan_sum_n16`) |
| Weight refresh with a scan running at the boundary, N = 16 K = 64 M = 4 | last weight within 20,000 clocks of the update boundary | 18,327 clocks from the boundary frame's first input beat (`REFRESH_CYCLES` 18,045), scan results bit-exact after it | `make test` (`top_scan_refresh`) |
| AXI4 writer throughput | one beat a clock | 1.000 beats a clock at up to 40 clocks of response latency | `make test` (`axw_rate`) |
| Timing at 480 MHz, slow corner, unit port budgets with route allowance, before placement | no negative slack | not met by 1 ps: `ib_ctrl` drives its block-wide nets from the inverted output of the only asynchronously reset flop, 201 ps against a 200 ps driver budget; every other unit meets, the least `ib_scn` 4 ps, `ib_tst` 7 ps, `ib_bwe` 44 ps; `ib_trn` 94 ps, `ib_sgr` 207 ps, `ib_slv` 129 ps, `ib_afb` 320 ps after their RTL fixes | `make synth-<unit>`, `make synth` |
| Training array area, 16 PEs and glue | 1.3 million cells | about 2.07 million (123,641 cells a PE with the 27-bit stream and 29-bit u); not met | `make synth-ib_sgr_pe`, `make synth-ib_sgr` |
| Layout at 480 MHz: setup at WC, hold at BC after routing, no DRC | met where laid out | not met. Under the present budgets: `ib_axw` 102 / 16 ps, `ib_egress` 50 / 8 ps, `ib_dmp` 175 / 21 ps (`0aa5a50`), `ib_ctn` 197 / 22 ps, `ib_scn` 25 / 9 ps, FFT stage 0 237 / 29 ps (`2c45fe1`), FFT stage 1 54 / 26 ps (`6248cde`), `ib_ingress` 32 / 29 ps (`9c26260`), `ib_ctrl` 8 / 23 ps (`6e4d7b0`), `ib_stg` 207 / 32 ps (`6244bd0`), `ib_wst` 165 / 15 ps (`c4e2747`), the PE u update 37 / 22 ps (`7bcbdb1`), its float multiplier 43 / 32 ps and the reciprocal 298 / 24 ps (`da5f6e1`), its forward queue 202 / 27 ps (`d1a0279`), its y part 46 / 29 ps (`529fb69`), 0 DRC and 0 antenna each. `ib_trn` with the registered update period meets after clock tree synthesis (36 / 20 ps) and was not routed; `ib_ctrl` and `ib_slv` were not laid out with their present RTL; `ib_rst_sync` stops in detailed placement; plain `make pnr` fails, because ten units and levels have no layout run and four of them are over the limit of one run (`doc/known_issues.rst`, `doc/layout.rst`) | `make pnr`, `make pnr UNIT=<unit or part>` |
| Synthesized netlist in a top-level test, and from X through reset | passes, every control output known | `ib_ctrl` netlist passes `top_axi_err`, `top_refresh_regs` and `top_train_regs`; the netlists of `ib_ctrl`, `ib_ingress`, `ib_axw`, `ib_egress`, `ib_scn`, `ib_dmp`, `ib_wst`, `ib_stg`, `ib_trn`, `ib_ctn` and `ib_slv` keep every control output known in Icarus from reset through traffic | `make gate-top`, `make gate-reset-<unit>` |
| Line and branch coverage of the RTL over the CI suite | 90% each | 99.5% lines, 99.5% branches; 602 of 767 cover bins hit, every unhit bin listed with its reason | `make coverage` |
| CI on a clean clone with an empty HOME, 8-core host | half an hour | not met, and over the 45 minutes it must stay under: 47 minutes 11 seconds on `d7d3835` alone (360 tests, 344 model tests, 61 proofs, 303 mutant rows), from 77 minutes on `cf8fed0`; one run of `cf8fed0` failed for a cause not known | `.ci/run` |

Synthesis and timing are reported in `doc/synthesis.rst`, layout in
`doc/layout.rst`, the test plan and coverage in `doc/verification.rst`, and
every open item in `doc/known_issues.rst`.

## Tools

Verilator 5.052, slang, Yosys with its slang frontend, SymbiYosys with
Bitwuzla, and the OpenROAD flow scripts with the ASAP7 platform for
`make synth`. NumPy, SciPy and pytest come from PyPI.
