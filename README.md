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
  on tuser, lane alignment and rate pacing with backpressure.
- Polyphase analysis with 8 taps per branch and a loadable prototype, one
  run-time-sized two-parallel FFT per lane.
- Per element and bin calibration, corner turn to bin-major order.
- 32 complex MACs, legal when 2 x (N/P) x M <= 32, with double-buffered
  weights, frame-sync commit, per-beam freeze and host override.
- Eight synthesis banks, four 64-bit output lanes carrying beams e and e + 4.
- APB4 registers with a configuration checker, indirect table port and
  interrupts. The register header is `sw/ib_mvdr_regs.h`.

The adaptive core (SGR training array, state store, solver, steering, spectrum
scan and AXI4 writer) is specified but not built; see `doc/known_issues.rst`.

## Use

```
make lint test elab
```

`lint` runs Verilator -Wall and slang on `rtl/ib_top.f`, `test` builds and runs
every self-checking test listed in `dv/**/manifest.toml` and `elab` has Yosys
read the whole design and check it for latches, loops and bad drivers. The
Python tools run from a venv that `make` creates with NumPy, SciPy and pytest.

## Layout

| Folder | Contents |
|---|---|
| rtl/ | RTL, one module per file, `ib_top.f` and the checker list `ib_chk.f` |
| rtl/chk/ | Bound assertion checkers |
| dv/ | Test runner, unit and top-level testbenches, reference model |
| dv/tests/cases/ | Test inputs written by the project |
| doc/ | Specification, design review, known issues |
| syn/ | Elaboration and synthesis scripts |
| sw/ | C register header |

## Measured results

No figure has been measured yet.
