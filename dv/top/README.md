# Top-level testbench

`tb_top` drives `ib_top` from the vector files that `dv/model/vectors.py` writes
(`host.txt`, `rx<l>.txt`, `tx<e>.txt`, `meta.txt`) and checks every output beat
against the model. A few tests need no vectors and are selected with `+test=`
(`smoke`, `train_regs`, `refresh_regs`). The host operations and scenario keys
of the main path and training are described in `dv/model/README.md`, and those
of the weight refresh below.

## Refresh operations

Frames are numbered as in the `F` lines of the input files, over the whole run.

| Operation | Meaning |
| --- | --- |
| `REFRESH f lim c` | Poll IRQ_STATUS until REFRESH_DONE is set, for at most c clocks, then read REFRESH_CYCLES. Both it and the clocks since the first input beat of boundary frame f must be at most lim, and REFRESH_CYCLES must not exceed the testbench count |
| `RCOUNT b r s` | REFRESH_CNT plus REFRESH_SKIP_CNT must equal b boundaries, with at least r refreshes and s skips |
| `RWATCH lim min [f]` | Whenever traffic runs from then on, read REFRESH_CNT in a loop and REFRESH_CYCLES after each new refresh, which must be 1 to lim. At least min refreshes must complete by the end. With f, the first refresh is also timed from the first input beat of boundary frame f |
| `POWER id beam first count` | Mean I^2 + Q^2 of one beam's output over beats first to first + count - 1 of its lane, in LSB^2 |
| `DB a b want tol label` | 10 log10 of power a over power b (b = -1 takes a alone) must lie within tol dB of want |
| `FIG label value low high` | A figure the model computed from its own weights must lie in the range |

The clock count of `REFRESH` starts when the boundary frame enters, before the
block sees the boundary, so it bounds REFRESH_CYCLES from above. `POWER` must
follow `END`, because it reads output beats that have arrived. The measured
results are printed on lines starting `REFRESH TIME`, `REFRESH WATCH`,
`REFRESH COUNT`, `SWITCH`, `DB` and `FIGURE`.

## Commit frame of a refresh

Where the host program pauses after the boundary frame and waits for
REFRESH_DONE, the commit rides the next frame and `tx<e>.txt` is exact. Under
traffic the frame depends on how long the refresh takes, so the vector writer
lists the candidates in `switch.txt`:

```
SWITCH r first count
REGION lane first_beat beats
FREE lane first_beat beats
```

`SWITCH` opens refresh r, whose commit may ride frames first to first + count
- 1. Each `REGION` line that follows gives the beats of one lane in which the
candidates differ, and `sw<r>_<j>_tx<lane>.txt` holds those beats (in the
`tx<e>.txt` format) for a commit at frame first + j. `tx<e>.txt` may hold any
one candidate there. `FREE` releases beats whose data the model cannot fix.

Outside the regions the scoreboard compares every beat as usual, and inside
them it compares tuser and tkeep only. After the run each beam (a 32-bit half of
a lane) must match one candidate over its whole region, which shows that it
switched once and between two whole frames. Every beam that the candidates set
apart must match the same candidate, because one commit flips all of them.
A beam that the refresh does not change must match the candidates where they
agree. `top_commit_switch` uses the same check on a host commit, with
candidates built by `commit_variants.py`.

## Refresh scenarios

The `top_refresh_*` scenarios in `dv/tests/cases/refresh_*.json` use these keys
besides those of `dv/model/README.md`:

| Key | Meaning |
| --- | --- |
| `refresh` | `update_period`, `eps`, `s_floor`, `fc_fs` (a real, written as round(x 2^24)) and the `override` and `freeze` masks are written before ENABLE. `beams` gives delay row b as an `angle` (half-wavelength line at f_c) or as `delays` in sample periods. At each `wait` frame the source pauses and the host waits for the refresh of the frame before (`REFRESH` with `limit`) and clears REFRESH_DONE. `period_at` changes UPDATE_PERIOD at a paused frame, `window` is the number of candidate commit frames under traffic, and `watch` (`limit`, `min`, `frame`) and `counts` give `RWATCH` and `RCOUNT` |
| `signal` kind `array` | Wideband `sources`, each with an `angle` or `delays`, a `power_db` over the element noise (`noise: true` adds the noise) and an optional `name`. The sum is scaled to `peak_rms`. Inside each of the `windows` (`frames` first to end, exclusive) only the named sources listed in `on` are present |
| `measure`, `compare` | `POWER` of a beam over output frames, and `DB` of `num` over `den` (or `num` alone) against the model's float64 figure |
| `figures` | `wha` (w^H a in dB, worst bin per beam, within 0.05 dB) and `weights_a_over_n` (largest distance of any weight from a/N, in LSB) |
| `mask_at` | FREEZE and OVERRIDE written at a paused frame, after JOB_STATUS shows the refresh running when `when` is `busy`, or after REFRESH_DONE and before the commit when it is `done` |
| `host_writes` | Weight writes at a paused frame, timed by `when` as above. The model decides which answer PSLVERR |
| `busy_table` | At these paused frames, a delay-table write and read while the refresh runs, both answering PSLVERR |
| `during_refresh` | On a segment: its mode change is written while JOB_STATUS shows a refresh running |
| `tables_at` | On a segment: paused frame of the previous mode at which its shadow tables are loaded, so that a change timed into a refresh aborts it at once |
| `settle_at` | In `refresh`: paused frames at which the host polls `STATUS.MODE_BUSY` low, so that a later boundary surely comes after the change has ended at egress |

A boundary is ignored from an accepted PREPARE or COMMIT until the change ends
at egress. The model ignores every boundary up to frame 15 of the new mode,
and it refuses a scenario whose boundary can come before the change has ended
by the bounds of the corner turn, beam weighting and synthesis bank, unless a
`settle_at` pause pins the end.

A refresh under traffic holds the array, so selected frames from its boundary
on wait, and from the third of them on they are skipped until the array is
free. The model places the segment's skips there. The count is timing, so the
last segment can take it from the block with `train_skips`, as long as no
later refresh solves a state that depends on it.

`+free_from_frame=f` releases the output data from the first block that a
commit at frame f can reach (block f - 15) to the end, for a test that measures
refresh time under traffic and leaves the outputs to the paused variant.

`+refresh_busy` with `+test=soft_reset` or `+test=reset` resets the block while
JOB_STATUS.REFRESH_BUSY reads 1 instead of a third of the way through the
output, and after a soft reset REFRESH_BUSY must read 0 once the clear is done.
