# Ibarra-MVDR

Ibarra-MVDR is a wideband adaptive MVDR array beamformer IP block in
SystemVerilog. It takes 2 to 16 antenna elements on four AXI4-Stream lanes,
splits the band into 16 to 128 sub-bands with a 2x-oversampled polyphase filter
bank, weights every sub-band for up to eight beams and returns each beam to the
time domain on four output lanes. Every size is a run-time mode of one build,
clocked near 480 MHz on ASAP7.

```
 4 x AXIS in -> ingress -> analysis FB (polyphase + FFT, x4) -> calibration -> corner turn
                                                                                  |
 4 x AXIS out <- egress <- synthesis FB (x8) <- beam weighting (32 MACs) <--------+
                                                     ^
                            APB4 -> control -> weight store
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
  weights, frame-sync commit, per-beam freeze and host override, and hitless
  layout changes across modes.
- Eight synthesis banks, four 64-bit output lanes carrying beams e and e + 4,
  drop counting on sink overrun.
- APB4 registers with a configuration checker, indirect table port and
  interrupts. The register header is `sw/ib_mvdr_regs.h`.

The adaptive core (SGR training array, state store, solver, steering generator,
spectrum scan and AXI4 writer) is specified in `doc/architecture.rst` but not
built; `doc/known_issues.rst` lists it.

## Use

```
make lint test model-test elab mutants formal
```

This is the command CI runs. `lint` runs Verilator -Wall and slang on
`rtl/ib_top.f` (and Verilator again with the checkers of `rtl/ib_chk.f`),
`test` builds and runs every self-checking test listed in `dv/**/manifest.toml`,
`model-test` runs the reference model's own checks against NumPy, `elab` has
Yosys read the whole design and check it for latches, loops and bad drivers,
`mutants` runs the deliberate faults of `dv/mutants.tsv` against their tests and
`formal` runs the SymbiYosys conservation proofs. `make coverage`, `make study`
and `make synth` run outside CI. The Python tools run from a venv that `make`
creates with NumPy, SciPy and pytest.

## Layout

| Folder | Contents |
|---|---|
| rtl/ | RTL, one module per file; `ib_top.f`, checker list `ib_chk.f`, lint waivers `lint.vlt` |
| rtl/chk/ | Bound assertion checkers |
| dv/unit/, dv/top/ | Unit testbenches and the top-level testbench |
| dv/model/ | Bit-exact Python reference model, prototype design, vector writer, wordlength study |
| dv/tests/cases/ | Scenarios and prototypes written by the project |
| formal/ | SymbiYosys proofs |
| doc/ | Specification (`interface.rst`, `architecture.rst`), design review, wordlength study, synthesis, known issues |
| syn/ | Elaboration, synthesis and timing scripts, SDC |
| sw/ | C register header |

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Reconstruction with unity weights, N = 4, K = 64 | error 60 dB below the signal | 78.2 dB SNR, peak error 8 LSB | `make test` (`top_recon`) |
| Dropped samples at full input rate | 0 | 0 in every top-level scenario that stays within the sink allowance, including N = 16 K = 64 M = 4 P = 4, N = 4 K = 128 M = 4 P = 1, N = 2 K = 16 M = 8 P = 1, N = 5 K = 32 M = 6 P = 2, N = 8 K = 64 M = 8 P = 4 and K changes under traffic | `make test` (`top_*`) |
| Output SINR loss of the fixed-point chain against float64, two interferers at 50 dB INR | within 0.5 dB | 0.14 dB | `make study` |
| Reconstruction of the bit-exact model at the specified widths, K = 16 to 128 | 60 dB | 78.8 dB to 72.7 dB | `make study` |
| Mutants killed | 30, at most 2 waived | 28 killed, 2 waived as equivalent | `make mutants` |
| Stream conservation, calibration through corner turn | proved | bounded proofs pass at depth 48 (order) and 36 (data) | `make formal` |
| Line and branch coverage of the RTL over all tests | 90% each | 99.6% lines, 89.0% branches (missed) | `make coverage` |

The weight refresh time, SINR with adapted weights and the Capon scan targets
need the adaptive core and have not been measured. Synthesis and timing are
reported in `doc/synthesis.rst`.

## Tools

Verilator 5.052, slang, Yosys with its slang frontend, SymbiYosys with
Bitwuzla, and the OpenROAD flow scripts with the ASAP7 platform for
`make synth`. NumPy, SciPy and pytest come from PyPI.
