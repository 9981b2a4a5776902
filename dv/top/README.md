# Top-level testbench

`tb_top` drives `ib_top` from the vector files that `dv/model/vectors.py` writes
(`host.txt`, `rx<l>.txt`, `tx<e>.txt`, `meta.txt`) and checks every output beat
against the model. A few tests need no vectors and are selected with `+test=`
(`smoke`, `train_regs`, `refresh_regs`). The host operations and scenario keys
of the main path and training are described in `dv/model/README.md`, and those
of the weight refresh below.

At an `AT f` pause the testbench runs the host operations only once the source
has sent frame f - 1 and ingress has released every beat it took. Ingress can
still hold the first beats of a frame when the source stops, so a command
written at once could ride that frame. Waiting for the FIFOs to drain makes a
command at the pause apply to frame f, as the model assumes.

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
| `refresh` | `update_period`, `eps`, `s_floor`, `fc_fs` (a real, written as round(x 2^24)) and the `override` and `freeze` masks are written before ENABLE. With `eps_refused` the EPS write must answer PSLVERR and EPS must read back unchanged, and without it the vector writer refuses an EPS below 0x0010. `beams` gives delay row b as an `angle` (half-wavelength line at f_c) or as `delays` in sample periods. At each `wait` frame the source pauses and the host waits for the refresh of the frame before (`REFRESH` with `limit`) and clears REFRESH_DONE. `period_at` changes UPDATE_PERIOD at a paused frame, `window` is the number of candidate commit frames under traffic, and `watch` (`limit`, `min`, `frame`) and `counts` give `RWATCH` and `RCOUNT` |
| `signal` kind `array` | Wideband `sources`, each with an `angle` or `delays`, a `power_db` over the element noise (`noise: true` adds the noise) and an optional `name`. The sum is scaled to `peak_rms`. Inside each of the `windows` (`frames` first to end, exclusive) only the named sources listed in `on` are present |
| `measure`, `compare` | `POWER` of a beam over output frames, and `DB` of `num` over `den` (or `num` alone) against the model's float64 figure |
| `figures` | `wha` (w^H a in dB, worst bin per beam, within 0.05 dB) and `weights_a_over_n` (largest distance of any weight from a/N over its tolerance, which must be at most 1) |
| `mask_at` | FREEZE and OVERRIDE written at a paused frame, after JOB_STATUS shows the refresh running when `when` is `busy`, or after REFRESH_DONE and before the commit when it is `done` |
| `host_writes` | Weight writes at a paused frame, timed by `when` as above. The model decides which answer PSLVERR |
| `busy_table` | At these paused frames, a delay-table write and read while the refresh runs, both answering PSLVERR |
| `during_refresh` | On a segment: its mode change is written while JOB_STATUS shows a refresh running |
| `tables_at` | On a segment: paused frame of the previous mode at which its shadow tables are loaded, so that a change timed into a refresh aborts it at once |
| `settle_at` | In `refresh`: paused frames at which the host polls `STATUS.MODE_BUSY` low, so that a later boundary surely comes after the change has ended at egress |

The tolerance of a weight in the figures is half its own LSB, 2^(EXP - 18),
for the rounding of the word, plus 2^-15 for the solve.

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

## Commands under traffic

A few host operations run while the source is sending, so that a command can
be timed against a refresh rather than against a frame.

| Operation | Meaning |
| --- | --- |
| `RESUME` | Let the source run on to the next `AT` pause at once, while the operations that follow go on |
| `SHOW a` | Read register a and print it on a line starting `SHOW`, without a check |
| `NEAREND f c` | Wait until c clocks before the end of a refresh whose boundary frame is f, predicted from the span that the last `REFRESH` timed. It fails when that point has already passed |

`NEAREND` assumes that a refresh of the same mode with the same frames waiting
takes as long as the one timed, which holds at a fixed mode and solve set.

| Key | Meaning |
| --- | --- |
| segment `prepare_live` | `at`, `delay`: at the pause of frame `at`, whose boundary starts a refresh, the source resumes, the host polls REFRESH_DONE, waits `delay` clocks, prints WSTATUS and writes PREPARE. At the first frame of the segment it polls LAYOUT_READY and writes COMMIT. The segment must keep the mode in use, without table swap or weights |
| segment `commit_near_end` | `before`, `resume`: at the first frame of the segment a refresh of the segment before runs (its boundary one or two frames back). The host writes COMMIT without PREPARE `before` clocks ahead of the predicted end and resumes the source `resume` clocks later. The same restrictions apply |
| job `wdump_on`, `wdump_off` | WDUMP_BASE `base` and DUMP_CTRL.WEIGHTS written at a pause, and DUMP_CTRL cleared |
| job `wstatus` | WSTATUS.READY and VALID read at a pause |

The model takes the PREPARE of `prepare_live` at the following pause, because
it changes no output in between. A refresh's beams flip only when its commit
frame reached the engine before the PREPARE, so the window of candidate
commit frames reaches past the end of the segment, and WSTATUS is read for
READY only after the PREPARE and without the generation bits later on.

`top_refresh_prepare_live` runs N = 3, K = 16, M = 2, P = 3, R = 4 with
UPDATE_PERIOD = 40. Every segment has a refresh at frame 40 that the host
waits for, whose weight dump and WSTATUS are checked, and then a refresh at
frame 80 under traffic that a PREPARE meets 27, 70, 117, 170 or 214 clocks
after REFRESH_DONE. TRAIN_EN is cleared from frame 80 to the COMMIT, so no
frame is skipped behind that refresh. `top_refresh_prepare_live_reduced` is
the same on the reduced build with delays of 27, 50, 70, 100 and 214 clocks.
In both, the commit has reached the engine before the last PREPARE, so the
sweep covers a refresh that flips and one that does not.

The `top_commit_near_end_*` tests run K = 16, M = 2, R = 1 with
UPDATE_PERIOD = 24 at N = 4 P = 12, N = 5 P = 14 and N = 6 P = 14. The first
segment times a refresh with the boundary frame waiting, and each later
segment is entered by a COMMIT 90 to 140 clocks before its refresh would end,
with the boundary frame and the one after it waiting in the training buffers
and the source resumed 2 to 33 clocks after the COMMIT. The last segment
waits for its refresh and reads back the state.

## PREPARE meeting a commit

`dv/top/prepare_race.py` expands a scenario with the `prepare_race` key into
rounds of its first segment and writes the vectors. Each round takes one
PREPARE offset, and `kind` selects what the PREPARE meets.

With `kind` `host` every round has two segments of the same mode, and a
segment like the second of a round comes first, so that every round meets the
block in the same state. At the pause of local frame `at` of the first segment
of a round, the host writes new weights for beam 0, MODE0 and MODE1, and then
runs this operation:

| Operation | Meaning |
| --- | --- |
| `PRACE r f d p c m` | Let the source run on, write WCOMMIT = m p clocks after the sync beat of frame f is taken on lane 0 and PREPARE d clocks after the WCOMMIT (setup phase to setup phase), then poll STATUS.LAYOUT_READY for at most c clocks and read IRQ_STATUS and WSTATUS |

At the start of the second segment the host polls LAYOUT_READY, writes the
weights of both beams and WCOMMIT, and commits the mode. Under traffic in that
segment it then polls MODE_BUSY low, waits `idle` clocks, writes a PREPARE of
the same mode with no commit in flight and polls LAYOUT_READY for at most c
clocks again, and the next segment commits that PREPARE. `offsets` gives the
first and last d, `phase` gives p, `hold` the length of the second segment
and `layout_frames` the bound c in frames.

The commit can ride frame f, ride frame f + 1 or be dropped, and the model
runs the scenario once for each. `switch.txt` lists the three outputs of every
round as `SWITCH r f 3`, with the dropped commit as candidate 2. Each round's
candidate must agree with COMMIT_DONE. After a commit that rode, WSTATUS must
show every valid beam in bank 0, because the store copies them there, and
otherwise in the bank they were in before. The ports do not show when column
0 of the commit frame is released, so the test does not fix the offset at
which the outcome changes. It must change once over the sweep, from dropped to
riding, every commit that rides must ride the same frame, and a PREPARE a
frame period or more after the WCOMMIT must find the commit riding, because
the frame that carries it is released within one period.

With `kind` `refresh` the first segment is repeated once for every delay from
the first to the last of `delays`, and once more with `last_frames` frames.
Each repetition from the second on is entered through `prepare_live` at frame
`at` of the one before, with the PREPARE written the round's delay after the
host sees REFRESH_DONE and LAYOUT_READY polled right after it for at most
`layout_frames` frames. The `train_en_at`, `jobs` and refresh `wait`,
`settle_at` and `period_at` items of the first segment are repeated in every
repetition.

| Test | Sweep |
| --- | --- |
| `top_prepare_race_n4` | N = 4, K = 16, M = 2, P = 2, TRAIN = 0. The WCOMMIT follows the sync beat of frame f by 8 clocks and the PREPARE follows the WCOMMIT by 2 to 41 clocks, one offset in each of 40 rounds |
| `top_prepare_race_refresh_n4` | N = 4, K = 16, M = 2, P = 2, R = 6. Each segment waits for its refresh at frame 40 and checks its weight dump and WSTATUS, and at frame 80 sets UPDATE_PERIOD = 1 and clears TRAIN_EN. The PREPARE follows REFRESH_DONE of the refresh at frame 80 by 0 to 40 clocks, one delay in each of 41 rounds |

Both allow LAYOUT_READY 16 frames (256 clocks) after the PREPARE. In this
mode a commit frame reaches the engine about ten frames after its column 0 is
released, and the copy into bank 0 takes up to two more frames.

## AXI4 memory and port checks

`ib_axi_mem` is the write slave behind the block's AXI4 master. It keeps every
beat written, with a count of writes per beat, and draws AWREADY and WREADY at
random each clock (`+axi_ready` holds them high). A response follows the last
beat of its burst after 0 to `+axi_bdelay` clocks (40 by default), from a
generator seeded with `+seed`. Bursts whose beats meet the range set by
`AXIERR` answer SLVERR (2) or DECERR (3) and store nothing. The memory reports
an error for an AWLEN above 15, an AWSIZE other than 16 bytes, a burst that is
not INCR or leaves its 256-byte chunk (and so its 4 KB page), a nonzero ID, a
WSTRB that is not all ones, WLAST off the last beat, a beat before its burst's
awvalid has risen and more than four bursts outstanding. The bound checker
`rtl/chk/ib_axi_port_chk.sv` holds the same rules as concurrent assertions on
the ports of `ib_top`, together with the handshakes and the reset window.

At the end of every test each beat written must belong to an image that a
`MEMCHECK` has compared, so a test that writes nothing it expects fails on any
write.

## Scan and dump operations

| Operation | Meaning |
| --- | --- |
| `POLLANY a m c` | Read until any bit of mask m is set, for at most c clocks |
| `SCANTIME lim` | Read SCAN_CYCLES, which must be 1 to the clocks since the START write (and at most lim when lim > 0), and print it on a line starting `SCAN TIME` |
| `MEMCHECK name` | Compare the memory with `mem_<name>.txt` (beat address, 128-bit data, 1 when the beat must be written and 0 when it may be, and an optional second value). Every beat present must match and be written once. Beats with a second value may hold it from one beat on, in address order |
| `MEMCLEAR` | Fail on any beat written outside the images checked since the last clear, then empty the memory |
| `AXIERR first last resp` | Answer resp on bursts that meet beats first to last; resp 0 clears the range |
| `AXIREADY 0/1` | Random or constant AWREADY and WREADY |
| `WAITAXI c` | Wait until a burst has sent some but not all of its beats, for at most c clocks |
| `AXIIDLE c` | Wait until no burst is open |
| `SRSTWAIT c` | Back-to-back STATUS reads until SRST_BUSY falls. No burst may be open then, and none may start in the next 200 clocks |
| `HARDRESET c` | `WAITAXI c`, then rst_n in mid-burst (with c = 0, rst_n at once). awvalid, wvalid and bready must stay low through reset and the two synchronizer clocks, bready must be high in the clock after the first, and an ID read starts in the first |
| `IRQPIN v` | irq must read v |
| `ROWMARK` | Note TRAIN_ROW_CNT before a scan that runs under training |
| `ROWBASE r` | Read TRAIN_ROW_CNT, which must then hold r rows of the mode in use, and take the rest as the rows of earlier modes. `SCANGROUPS` leaves them out |
| `SCANGROUPS name G lo hi K step` | Group g of the scan must match `mem_<name>_g<g>_t<t>.txt` for some t from lo to hi trained frames. t may not fall from group to group and may rise by at most step, also from the frames trained when the scan started ((TRAIN_ROW_CNT - base) / K, base from `ROWBASE` or 0) |
| `PEAKS beat bin D a b tol` | The two largest local maxima of bin's spectrum in memory (direction d at angle d) must lie within tol of a and b, printed on a line starting `SCAN PEAKS` |

## Scan and dump scenarios

| Key | Meaning |
| --- | --- |
| `scan_setup` | `angles` (first, last, count): delay rows 8 and up for a half-wavelength line at f_c. `thesis` takes the stimulus and directions of `mvdr.thesis_scenario(seed)` (signal kind `thesis`) |
| `weight_dump` | WDUMP_BASE `base` and DUMP_CTRL.WEIGHTS, written before ENABLE |
| `jobs` | Steps at a paused frame (`at`) or after the closing reads (`at` absent or `end`), in order |
| `signal.zero_from` | Input samples are zero from this frame of the segment on |

A job step has a `do` kind and a `name` that names its memory image.

- `scan`: `dirs` (D), `sum`, `base`, `limit` (clocks). `errors` (first, last, resp) puts an error range on beats relative to the base, and `expect` is then `error`. `checks` adds a refused base, a second START and a delay table write while the scan runs. `irq` enables the job interrupts and checks the pin. `abort` is `prepare`, `soft_reset` or `reset`, given once a burst is in flight, or 100 clocks after START for a summed scan, whose only write ends it. `wait: false` leaves the wait to a later `scan_wait` step. `groups` checks a scan under training with `SCANGROUPS`, and `peaks` the thesis peaks. `delay_probe` reads and writes a scan-direction row of the delay table while the scan runs, both answering PSLVERR, and writes and reads back a beam-set row.
- `sdump`: `base`, `errors`, `expect`, `checks` (a second request and a state read while it runs), `irq`.
- `wdump_wait`: waits for the weight dump of the last refresh and checks it against the weights the engine reads after the commit. A host commit during the dump gives the beats it changes a second value, because the word at which its beams flip depends on timing.

The model settles a job when the host waits for it. Beats of jobs before a
failing one must be written, those of the failing job may be, and later jobs
write nothing. An aborted job may have written any of its beats. A soft reset
sweeps the state store, so a scan after it sees the swept state.

`top_scan_train_max` starts its scan while frames train at the legal maximum
rate (N = 16, K = 64, P = 4, R = 6), with the input zero from frame 32. An
analysis frame still holds 15 frames of earlier input through the prototype,
which makes frames 47 and later zero, and every frame that trains after the
start (48 on) is one of them. A group's state then depends only on
how many frames trained before it, and the model writes each group's image for
a window of counts. `top_scan_refresh` clears TRAIN_EN before its scan, so the
refresh at the boundary of frame 25 and the scan both see one state.

## Job overlaps and soft resets after the traffic

| Key | Meaning |
| --- | --- |
| `mask_at` item `read` | FREEZE, OVERRIDE, EFFECTIVE and WSTATUS are read back after the masks are written |
| `refresh.end_wait` | The last frame is an update boundary, and the host waits for its refresh after `END`. Its commit then waits for a frame that never comes, so WDUMP_BUSY stays high when DUMP_CTRL.WEIGHTS is set |
| job `soft_reset` | IRQ_STATUS is cleared and JOB_STATUS read, then a soft reset is written and `SRSTWAIT` puts an access in the first clock after the clear. Every register that the clear may touch is read, and the memory must hold only beats of the jobs it aborted. With `commit` (`n`, `klog`, `m`, `p`, `r`, `train`) a legal mode is committed first and waits for a frame, so the reset meets MODE_BUSY and PREPARED both high |
| job `hard_reset` | The last step: JOB_STATUS is read, then `HARDRESET` asserts rst_n in mid-burst. Every register must then read the reset value of a fresh model, and the memory may hold only beats of the aborted jobs |
| job `sdump` `status_mask` | Mask of the JOB_STATUS read when the dump has ended, for a scan that may or may not still run then |

`top_refresh_owners_m8` runs four refreshes at M = 8 with the masks of a
Latin square, so that each beam is solved, frozen, overridden and both in
one of them. The masks for the next refresh are written while the current one
runs, read back (EFFECTIVE must not follow them yet) and written again after
its commit. Host weight writes during each refresh answer as the model's
effective masks decide.

`top_jobs_wdump_srst` pauses after its first refresh, while the commit waits
for its frame and WDUMP_BUSY is high. There a state dump and then a host scan
are started, both images are checked, and UPDATE_PERIOD = 1 makes the frame
that carries the commit a boundary, which is skipped. After the traffic the
soft resets meet the weight dump waiting for its commit, a state dump, and a
committed mode change. A state dump of the swept state follows, and rst_n
in mid-burst of another state dump closes the test. AWREADY and WREADY are
held high, because a frame lasts 8 clocks and the dump keeps to one frame for
every 32 weights only while it writes a beat a clock.

## Random scenarios

`dv/model/random_scenario.py --seed S --out DIR` draws a whole scenario from one
seed with Python's `random`, checks it on the model and writes the vectors, the
drawn `scenario.json` and a summary of what it drew. A draw that the vector
writer refuses (a boundary whose outcome depends on timing, a pause that can
never end, a weight that was never written) is dropped and the next one drawn
from the same generator, so the seed still fixes the run. The testbench takes
its own random draws from `+seed`, which the tests set to the same seed.

The draw covers:

- one to three legal modes of N, K, M, P and R, each at least 16 frames long,
  with unity, random, steered or near-full-scale weights per beam, unity or
  random calibration, muted elements or zeroed bins, PREPARE ahead of the
  change, and changes that keep the tables;
- host weight commits of beam subsets at pauses, refused commands before the
  first mode and at pauses, shadow table writes while a change is in flight,
  weight writes outside the mode, junk beats ahead of the first sync (up to
  six a lane, cut so that the snapshots they begin differ by at most W) and
  flipped tuser bits;
- training with LAMBDA set at the start or changed at a pause, and state reads
  at a pause;
- update boundaries with random periods, freeze and override masks, EPS,
  S_FLOOR and steering rows, each boundary waited for at the frame after it,
  with mask changes, weight writes and delay table accesses timed into or after
  the refresh, and weight dumps after each commit;
- refreshes under traffic in one slow mode, with the commit checked over a
  window of frames;
- scans (per bin or summed, 1 to 64 directions) and state dumps at a pause with
  TRAIN_EN cleared, or after the traffic, with SLVERR or DECERR on a range of
  beats, the interrupt pin, refused second requests, and aborts by PREPARE,
  soft reset or reset;
- input gaps, sink stalls within the allowance of the slowest mode (or random
  stalls at P >= 4), AXI ready always high or random, and response delays of 0
  to 100 clocks;
- a reset, soft reset, ENABLE clear or egress overflow in mid-traffic, in runs
  without a pause.

Version 2 of the generator (`--version 2`) adds:

- a mode change written while a refresh runs, which aborts it (the mode before
  is stretched so that its last frame is a boundary);
- a weight dump still running at the next mode command, which drops it, so
  each of its beats may or may not be written (`wdump_dropped`);
- scans started by `SCAN_CTRL.PERIOD` = 1 at every boundary of the last mode
  after a pause that clears TRAIN_EN, each waited for with its refresh
  (`scan_period`);
- a scan while the last mode trains zero input, checked with `SCANGROUPS`;
- a state read answering PSLVERR while the first mode's array holds rows;
- refreshes under traffic in every mode of a run of two or three modes.

Version 3 (`--version 3`, which `make regress` draws) adds:

- a reset, soft reset or ENABLE clear in a run with pauses and several modes.
  It comes after input frame `reset_frame` and once output has started, and
  ahead of the first pause, so the replay from frame 0 meets every pause as
  the first run would have. The first pause is frame 17 or later, because the
  first output frame leaves only after 16 input frames. A run with a soft
  reset or ENABLE clear draws no update boundaries, because the specification
  does not say where the boundary count stands after the replay, and no sync
  faults, grouped scans or busy state reads, because those depend on counters
  that the soft reset keeps;
- `SCAN_CTRL.PERIOD` above 1. The write at the pause clears the boundary
  count, and the model starts a scan at every PERIOD-th decided boundary
  after it (`period` in `scan_period`);
- the scan under training of version 2 in the last mode of a run of two or
  three modes. A pause early in that mode reads `ROWBASE`, so `SCANGROUPS`
  counts only the frames trained in the last mode;
- draws for the reduced build with `--reduced`, which keep N, K and M within
  its limits and mark the scenario `"build": "reduced"`;
- no state reads at the pause after an update boundary, because they come
  ahead of the wait for its refresh.

Seeds drawn at versions 1 and 2 draw the same scenarios as before, and the
committed scenarios replay as before.

The bench settings reach the testbench as extra `meta.txt` lines:

| Key | Meaning |
| --- | --- |
| `gap_pct` | Input gap percentage of every lane |
| `stall_pct` | Random sink stall percentage |
| `stall_longest`, `stall_space`, `stall_count` | Sink stalls of 1 to `stall_longest` clocks per lane, 1 to 3 times `stall_space` clocks apart, at most `stall_count` of them |
| `axi_ready`, `axi_bdelay` | As `+axi_ready` and `+axi_bdelay` |
| `reset_test` | 1 reset, 2 soft reset, 3 ENABLE clear, 4 overflow, as `+test=` |
| `train_busy`, `refresh_busy`, `stall_window` | As the plusargs of the same names |
| `reset_frame` | The reset of `reset_test` comes once input frame `reset_frame` has entered and output has started, and the host program may hold pauses after it |

The `scenario.json` of a run also holds the bench settings under `bench`, and
`random_scenario.py --replay FILE --out DIR` writes the same run again.

`make regress COUNT=n` draws n new seeds and runs them two at a time, printing
each seed and its verdict. A seed divisible by 4 runs on the reduced build
(`+define+IB_REDUCED`) as `regress_reduced_<seed>`. The `top_rand_<seed>` tests of `dv/top/manifest.toml`
draw fixed seeds. A change to the generator changes what every seed draws, so
a seed that fails is kept as `dv/tests/cases/rand_<seed>.json` and replayed by
a `top_rand_<seed>` test with `known_issue = true`, which a later generator
change leaves alone.

## Mode sweep

`dv/top/sweep.py` lists every legal combination of N (2 to 16), K and M with
TRAIN clear and P at its smallest legal value, max(ceil(N/4), ceil(N M/16)),
which is 396 modes. Each mode runs 20 frames at full rate with random weights
and calibration. The next mode is loaded and prepared at frame 17 and
committed at the pause before its first frame, so every change meets a
pipeline full of the previous mode. The testbench prints the number of modes
and mode changes on a line starting `MODES`.

`top_sweep_ci` runs the modes in which an engine word spans about two bins
(M = 1 with N = 11 at K = 64 and 128, and N = 13 to 15 at every K), each
followed by a mode with K = 16 so that small frames follow large ones.
`make sweep` runs the other 368 modes in the eight runs of `dv/top/sweep.toml`,
two at a time. `make sweep-coverage` runs them on the coverage build next to
the CI suite's data in `build/tests` and then `dv/coverage.py --sweep`, which
merges both and fails when a mode bin of `cg_mode` is not hit. A bin counts
as legal unless its waiver reason starts with "Illegal mode".

The smallest P never reaches some legal bins of `cg_mode`, so three more runs
of `dv/top/sweep.toml` take their modes from the list `EDGE_PARTS` in
`dv/top/sweep.py`:

- `top_sweep_period_a` and `top_sweep_period_b` run every N at P = 4096 and
  at P from 17 to 4095, the N and P pairs that the smallest P skips (N = 2 to
  4 at P = 3, N = 5 at P = 4, N = 2 and 6 to 8 at P from 5 to 16), the M = 1
  modes with N = 13 to 15, and R above 1 with TRAIN clear.
- `top_sweep_train` runs TRAIN set at N = 10 (K = 64 and 128), 13, 14 and
  15, and at R = 4096.

A P = 4096 mode runs at K = 16 only, because its 20 frames take 20 x K/2 x
4096 clocks. The last mode of each of these runs stops after 3 frames, which
still enter the covergroup. The outputs are checked bit-exactly against the
model as in the other parts. No refresh is set up, so training changes no
weight. The training run also checks the row count and reads back the state
of three bins of its last mode.

## Races after reset

| Test | Sequence |
| --- | --- |
| `+test=prepare_first` | After rst_n the block is enabled in its reset mode, and `preroll` frames of that mode (N = 4, K = 16, P = 1) enter ahead of the scenario. The scenario's first PREPARE is written `+prepare_delay` clocks after the first of them is taken, and its COMMIT after they have all entered. No beam is valid in the reset mode, so each of those frames leaves as K/2 zero samples on lane 0 ahead of the scenario's output. A negative `+prepare_delay` holds those frames back until the COMMIT, so the PREPARE, the weights and WCOMMIT all come before the first frame. The scenario key `preroll_commit` adds a WCOMMIT of zero weights for beam 0 of the reset mode, which rides the first frame |
| `+test=soft_reset +prepare_clear` | After the soft reset the replayed stream is held and the mode in use is prepared again, before any beat enters or `+prepare_delay` clocks after the first replayed beat. The replay is checked in full, STATUS must show PREPARED and LAYOUT_READY after it, and the closing STATUS read leaves out MODE_BUSY and PREPARED |
| `+test=srst_race` | The `srst_race` segments run first (frames numbered from -1000), changing mode at their last segment. A soft reset is written at a clock swept over `+srst_window` clocks either side of the one in which COMMIT_DONE shows that the new mode's first frame reached the engine, with a hard reset and a rerun between passes. After each clear the scenario's weights for the new layout are written and committed, and its stream and output are checked in full |

Frame and row counters are not compared in either test, because the frames
ahead of the scenario count too.

## Realignment after a reset

A scenario with the `realign` key (see `dv/model/README.md`) runs with
`+test=soft_reset`, `+test=disable` or `+test=reset` as a source that is not
reset. The source stops lane 0 just after the sync beat of frame
`realign_frame` and every other lane just before its own, so the lanes sit one
beat apart across a frame sync. The reset is written there, and the source
then goes on from where it stopped instead of starting over at frame 0. From
the reset on the scoreboard compares the output with `rtx<e>.txt`, which the
model computes for a block that starts at the next frame. After the clear
(after the rerun of the start-up program for rst_n) STATUS.LOCKED must rise
within four frames. With rst_n, IN_FRAME_CNT and OUT_FRAME_CNT must equal
`realign_in_frames` and `realign_out_frames` of `meta.txt`. After a soft reset
they also hold frames from before it, so they are not compared.

When no output beat is held at the soft reset, the clear can end within a few
clocks. Input beats are then counted as taken during the clear up to one clock
before the last poll that still saw SRST_BUSY (or CTRL.SOFT_RESET) high.

Two plusargs tie the lanes of the source together:

| Plusarg | Meaning |
| --- | --- |
| `+lane_lag=d` | Lanes 1 to 3 offer a beat only once lane 0 has taken its beat of the same snapshot and column and d - 1 beats after it |
| `+lockstep` | Beats are offered in steps, and no lane offers the next step until every lane has had its beat taken, so one lane that is not ready stalls them all. With `+lane_lag=d`, lanes 1 to 3 offer each beat d steps after lane 0 |

Both are evaluated on the falling edge, so every lane sees one decision.
The `top_realign_srst_*`, `top_realign_disable_*` and `top_realign_reset_*`
tests use `+lane_lag=1`, and the `top_realign_lockstep_*` tests add
`+lockstep`.

### Free-running source

With `+realign_free` no lane is stopped. Each lane offers its next beat as
soon as the one before is taken, and the reset comes once every
active lane has had its sync beat of `realign_frame` taken. The soft reset and
ENABLE writes follow at once, without the random delay of the other tests,
because at K = 16 a lane that runs ahead can already be W snapshots into the
frame. No lane has then taken the sync beat of the next frame, so `rtx<e>.txt`
applies as before.

| Plusarg | Meaning |
| --- | --- |
| `+lane_rate=r` | A paced lane with no beat pending offers its next one in r percent of clocks, drawn each clock on the falling edge from a generator per lane seeded with `+seed` |
| `+rate_lanes=m` | Hex mask of the paced lanes, every lane by default |

At each clear of a realignment scenario the testbench prints the snapshot and
column that every lane offers. The snapshots begun on any two active lanes
(beats taken over S_l, rounded up) must differ by at most W of the mode, and no
lane may have taken the sync beat of the frame after `realign_frame`. Every
lane must hold a beat it has offered, unchanged, until it is taken, also
through rst_n. With `+realign_free` the testbench counts the clocks that begin
with no beat pending on a lane after its first beat. A free-running lane must
offer its next beat in each of them, and a paced lane in r percent of them,
within 6 points, once there are at least 500.

| Tests | Mode | Paced lanes |
| --- | --- | --- |
| `top_realign_free_*_n6` | N = 6, K = 16, M = 1, P = 6 (W = 3) | none |
| `top_realign_rate_*_n7` | N = 7, K = 16, M = 5, P = 3 (W = 3) | 0 to 2 at 80% |
| `top_realign_rate_*_n5` | N = 5, K = 16, M = 5, P = 3 (W = 3) | 0 at 80% |
| `top_realign_free_*_n2` | N = 2, K = 32, M = 4, P = 2 (W = 3) | none |
| `top_realign_rate_*_n16` | N = 16, K = 16, M = 4, P = 4 (W = 1) | 0 and 2 at 80% |
| `top_realign_free_*_n10` | N = 10, K = 32, M = 4, P = 3 (W = 1) | none |

Each runs with `srst`, `disable` and `reset` in its name for the three kinds
of clear. All take host weights without training and reset at frame 40 of 60.

### Clear after a mode change

`dv/top/realign_mode.py` writes the vectors of a scenario with two modes and
the `realign_change` key. The second mode is prepared at the pause before the
last frame of the first (`prepare_at`), and the source then runs on without a
pause at the change. Only the lanes listed in `ahead` go on into the new
mode's first frame, and the others are held before its sync beat. The COMMIT
is written under traffic, `lead` beats before lane 0 reaches that frame, or
with `late` once the lanes ahead have stopped. The held lanes then take their
sync beats and nothing more, and the soft reset or the ENABLE write follows.
After the clear the host reads ACTIVE0, ACTIVE1 and STATUS, writes new
weights for beam 0 and commits them, and only then does the source offer
every lane again. `realign_frame` is the new mode's first frame, and
`rtx<e>.txt` holds the output of the new mode from the frame after it, with
the new weights from that frame on.

| Operation | Meaning |
| --- | --- |
| `AHEAD f m c [d v]` | Let the source run on from the pause with only the lanes in hex mask m going on into frame f, and wait until each of them has had a beat on offer and not taken for c clocks in a row. With d, MODE_CMD = v is written once lane 0 has d beats left before its sync beat of frame f. Each lane ahead may take at most A_l beats of frame f, 3 on lane 0 and 2 on the others |
| `CLEAR [m]` | Let the held lanes in hex mask m (every lane without m) take their sync beats of `realign_frame`, then write CTRL.SOFT_RESET (`+test=soft_reset`), clear ENABLE (`+test=disable`) or assert rst_n (`+test=reset`), and hold every lane |
| `RELOCK` | Set ENABLE again for `+test=disable` and `+test=reset`, let every lane offer beats and wait for STATUS.LOCKED |

The clear is checked as for the free-running source, with W of the new mode
and snapshots counted from its first frame. Every lane must also have taken
its sync beat of that frame, and ACTIVE0 must show the new mode, which shows
that ingress took the change. The write starts in the clock after the last
sync beat is taken. A clear whose setup phase ends at that edge can stop
ingress before column 0 is released, and the change is then dropped.

| Test | Change | Lanes ahead | COMMIT |
| --- | --- | --- | --- |
| `top_realign_mode_disable_n4`, `top_realign_mode_srst_n4` | N = 4, K = 32, P = 2 (W = 3) to K = 16, P = 3 (W = 3) | 0 | 4 beats (8 clocks) ahead |
| `top_realign_mode_late_srst_n4` | The same | 0 | Late |
| `top_realign_mode_disable_n4_n9` | N = 4, K = 32, P = 2 (W = 3) to N = 9, K = 16, P = 3 (W = 1) | 1 to 3 | 4 beats ahead |
| `top_realign_mode_srst_n2_n16` | N = 2, K = 64, P = 2 (W = 3) to N = 16, K = 16, P = 4 (W = 1) | 0 and 1 | 4 beats ahead |

All run M = 1 with random host weights and calibration, and the change comes
at frame 24 (frame 20 from N = 2). Without A_l a lane ahead can take up to
its old W S_l beats. At N = 16 three beats begin only one snapshot of four
columns, so `top_realign_mode_srst_n2_n16` stays within W = 1 at the clear
even then and checks A_l and the lanes that the change turns on.

### Commit after a clear

With the `realign_commit` key, `realign_mode.py` writes a scenario in which
the second mode is committed only after the clear. The source pauses before
the last frame of the first mode and then runs on into it. The lanes not
listed in `ahead` stop before snapshot `snapshot` of that frame, and the lanes
ahead go on until ingress throttles them, which leaves them up to W snapshots
ahead. The clear that `+test` selects comes there (`CLEAR 0`), with every
lane where it stopped. After it the host loads the second
mode's tables, writes MODE0, MODE1 and MODE_CMD = COMMIT with TABLE_SWAP and
no PREPARE (the segment's `command` is `commit`), and then writes and commits
the weights of beam 0. RELOCK sets ENABLE where the clear cleared it and lets
every lane go on from where it stopped. `realign_frame` is the last frame of
the first mode, and `rtx<e>.txt` holds the output of the second mode from its
first frame on.

| Operation | Meaning |
| --- | --- |
| `HOLD f s m c` | Let the source run on from the pause with the lanes outside hex mask m held before snapshot s of frame f, and wait until each lane in m has had a beat on offer and not taken for c clocks in a row. Each lane in m must have taken beats past snapshot s |

The clear is checked as for the free-running source, with W of the first mode
and snapshots counted from its first frame. The programs for the three clears
differ only in the values read back, and `realign_mode.py --reset` writes the
one for rst_n. Rerunning the start-up program after rst_n would leave its
COMMIT in flight until the first frame, and the COMMIT of the second mode
would then be refused with code 11. The operations after CLEAR therefore set
the block up in the second mode as a start-up program does, and `meta.txt`
gives `realign_in_frames` and `realign_out_frames` of a block that starts
there.

| Tests | Change | Held lanes stop |
| --- | --- | --- |
| `top_realign_commit_*_k32_k16` | N = 4, K = 32, P = 2 to K = 16, P = 4 | Halfway through the frame, at snapshot 8 |
| `top_realign_commit_*_k16_k64` | N = 4, K = 16, P = 2 to K = 64, P = 2 | Before its sync beat, with lane 0 up to 3 beats into the frame |

Each runs with `disable`, `srst` and `reset` in its name for the three kinds
of clear, with M = 1, random host weights and calibration and lane 0 ahead.
The clear comes in frame 31 at K = 32 and in frame 47 at K = 16, so that
output is flowing by then. W = 3 in every mode with N = 4, and every lane
must lock on the next frame. With W and the search depth taken from K, lane 0
would be 7 snapshots ahead at K = 32 and lose its sync beat in a search of
depth 3, and at K = 64 the held lanes would keep their sync beats of the last
old frame until lane 0 took its own of the next.

## Soft reset sweep after a refresh

`+test=srst_sweep` takes a scenario whose first pause is the `wait` frame of a
refresh, so the commit of that refresh waits for a frame while the array
trains the boundary frame. REFRESH_DONE is enabled on irq. The first pass finds
the clock in which irq rises, counted from the first beat of the boundary
frame, and every later pass writes CTRL.SOFT_RESET at one offset from that
clock. The offsets run from `+srst_first` to `+srst_last` (0 and 200 by
default) in steps of one clock up to `+srst_fine` and of `+srst_step` clocks
from there on. By default every offset is taken.

After each clear the testbench checks with back-to-back polls that SRST_BUSY
falls, and then checks SRST_DONE, STATUS (MODE_BUSY, PREPARED, SRST_BUSY and
LOCKED all 0), JOB_STATUS (0) and WSTATUS (no beam ready, every committed beam
valid and its generation unchanged). The stream then replays from frame 0 into
the next pass, and the output of every replay must match `tx<e>.txt`. After
the last pass the scenario runs to its end with its own pauses. Refreshes that
completed before a clear are added to the expected REFRESH_CNT.

`top_srst_take_n4` and `top_srst_take_n2` run at N = 4 and N = 2, with K = 16,
P = 16, R = 1 and the boundary at frame 20. They take every offset from -4 to
39 and then every eighth up to 200. irq rises a clock after REFRESH_DONE is
set, and the clear follows its write by a few clocks, so every clock from
REFRESH_DONE to about 40 clocks after it holds a clear. The array takes the
rows of the boundary frame every ceil((N + 8)/2) clocks from about
REFRESH_DONE on, so several takes fall in that range.

## Further scenario keys

| Key | Meaning |
| --- | --- |
| `illegal` item `read` | MODE0 and MODE1 are read back before the command, which shows that every field keeps the value written |
| job `sdump` `wait: false` | The dump runs on while traffic resumes, and a later `sdump_wait` step waits for it and checks its image |
| job `sdump` `settle`, `hold` | Training settles before the request. With `hold` the segment's skips start at the third frame selected from the request on, because the dump holds the array |
| job `scan_dropped` | Waits for a scan that a mode command has aborted and checks the beats it wrote |
| segment `commit_first` | The mode's COMMIT is written right after its PREPARE, ahead of its weights and WCOMMIT |
| `delay_writes` | Beam-set rows (`beam`, `angle` or `delays`) written and read back at a paused frame while the refresh runs (`when: busy`). The running refresh does not see them and the next one does |
| job `scan_period` | `period`, `dirs`, `sum`, `base`: SCAN_BASE and SCAN_CTRL with PERIOD, written 2,000 clocks into the pause so that the boundary of the frame before it has been decided |
| job `scheduled_wait` | Waits for the running scan, which the boundary of the frame before the pause started, and checks its image and SCAN_CNT |
| job `scan_refused` | `period`, `dirs`, `base`, `name`: a host START that keeps PERIOD, then a START with PERIOD `period` that is refused while that scan runs, then the wait of `scheduled_wait` |
| job `scan_idle` | After 2,000 clocks JOB_STATUS.SCAN_BUSY must read 0 and SCAN_CNT must hold the model's count |

A refresh whose boundary comes while a `hold` dump has the array does not move the start of the skips, because the frames selected before the boundary train only after the dump. `top_dump_ahead_skip` requests the dump ahead of selected frame 40, the boundary of frame 41 latches a refresh, and the first skip falls on frame 48. `top_dump_ahead_boundary` requests it ahead of frame 39 with the boundary at frame 48, so the boundary frame itself is the first skip and frames 40 and 44 train before the refresh.

`top_dump_skip_hold` places update boundaries inside a dump's hold with pauses (N = 4, K = 32, P = 16, R = 2). The refresh of frame 24 is waited for at frame 25, where the dump is requested and UPDATE_PERIOD is set to 1, so the boundary of frame 25 is skipped while the commit is on its way. UPDATE_PERIOD = 3, written at frame 26, puts the next boundary at frame 28, which latches a refresh inside the hold. That refresh must solve on frame 26, selected after the skipped boundary, and its weights reach the outputs.

`top_scan_period_srst` runs scheduled scans with UPDATE_PERIOD = 3 and TRAIN_EN clear, each refresh waited for at the frame after its boundary. PERIOD 2 is written at frame 24, PERIOD 3 at frame 31 with one boundary counted, SCAN_CTRL with the same PERIOD at frame 34, and a soft reset at frame 44 with one boundary counted. Scans must start at the boundaries of frames 27, 39 and 53 only. `top_scan_period_change` writes PERIOD 3 at frame 24 and changes from N = 4 to N = 2 at frame 36 with one boundary counted. The boundaries of the change are not counted, so after the change has ended at egress the second decided boundary (frame 57) starts the scan. At frame 64, with two boundaries counted, it starts a host scan that keeps PERIOD and then writes a START with PERIOD 2, which is refused and clears the count, so the next scan starts at frame 69.

`top_train_skip` holds the array with a state dump started at frame 59, in a
mode (N = 2, K = 16, P = 1, R = 40) whose dump of 64 entries at 24 clocks an
entry lasts about 1,540 clocks. Frames are selected every 320 clocks, so the
two frames selected after the request fill both buffers and the third one is
skipped.

## Range scenarios

The range tests run the scenes of `dv/model/test_range.py` at the ports of the
product build, each with FC_FS = 0, EPS and S_FLOOR at reset and one refresh
whose weight dump is checked. They need these keys:

| Key | Meaning |
| --- | --- |
| `signal` `rms` as a list | One rms per part for each element |
| tone `delays` | Delays of each element in sample periods, in place of `angle`, so element n sees the tone with phase -2 pi (f_c/Fs + `freq`) tau_n |
| source `tones` (kind `array`) | `centres` makes the source one tone on every bin centre, `offsets` one tone in every bin at a random offset within it. The tones share the source's power equally, as in `mvdr.Scene` |
| `figures` item `weights_stored` | Largest distance of any weight from the float64 MVDR weights of the state that the refresh solved, with its loading, over its tolerance (at most 1, the bound of the few-row test of `test_range.py`) |

| Test | Scene | Check |
| --- | --- | --- |
| `top_refresh_near_look_n2` | N = 2, K = 16, P = 18, LAMBDA = 0xF000, tones of 0.2 full scale in bins 1, 2, 14 and 15 reaching element 1 0.15 samples late, noise of 0.0003, 60 frames trained, broadside beam | `wha` |
| `top_refresh_eps_min_n2` | The near-look scene with the tones reaching element 1 0.022, 0.03, 0.035 and 0.022 samples late, and an EPS write of 0x0001 that must answer PSLVERR and leave 0x0010 | `wha`, weight dump |
| `top_refresh_few_rows_n10`, `top_refresh_few_rows_n16` | K = 16, M = 2, P = 2 T_row(N), random calibration, complex noise rising from 0.05 to 0.6 rms across the elements, TRAIN_EN set for 5 (N = 10) or 12 (N = 16) frames from frame 8, two beams of a line with half a sample of spacing | `wha`, `weights_stored`, the state of every bin read back |
| `top_refresh_interferers_n16` | N = 16, K = 32, P = 24, a line with one sample of spacing, the look at 18.3 degrees as tones on the bin centres at 0 dB SNR, interferers at 73.5 and -29.6 degrees at 49.8 dB INR, 96 frames trained from frame 16 | SINR within 0.5 dB and residual interference within 1 dB of the float64 chain |

The state read back, the weight dump and the output samples are compared with
the model bit for bit, so a figure that the model computes from its own
weights holds for the block's weights too.

In `top_refresh_interferers_n16` the look, then the interference and noise,
then the interference alone pass through the adapted weights, and the powers
are taken on the beam's output samples as in `top_refresh_sinr`. The float64
SINR there is -35 dB, because at FC_FS = 0 bin 0 sees every direction almost
in phase and passes the interferer tones that fall in it.

## Weight word tests

Host weights, the weight dump and the solver's weights all use the weight word
of `doc/interface.rst` (re in bits 13:0, im in bits 27:14, EXP in bits 31:28).
`dv/model/vectors.py` has three weight kinds that bring every exponent and
both ends of each mantissa to the ports, with expected values from the model:

| Kind | Words |
| --- | --- |
| `exp_sweep` | EXP = (k + 3n + 5b) mod 16 for bin k, element n and beam b, so every element of every beam takes every exponent once in 16 bins. Each part is drawn within 0.75 2^(17 - EXP) / N (at least 1), so the weight stays near 1/N |
| `exp_extreme` | The same exponents, with each part at -8192 or 8191 |
| `exp_pairs` | Elements 2i and 2i + 1 take (-8192, -8192) and (8191, 8191), or (8191, -8192) and (-8192, 8191), at EXP = 4 (b + k) + i mod 16. Each pair sums to -1 - j, so a beam of equal inputs stays in range at every exponent while each product is as large as the word allows |

| Test | Scene | Check |
| --- | --- | --- |
| `top_weight_exp_n4_k16` | N = 4, K = 16, M = 4, P = 1, random calibration, a tone of 0.9 full scale at 0.19 cycles per sample over noise of 0.05. Beams 0 to 2 take `exp_sweep`, beam 3 `exp_extreme` | Output samples bit for bit |
| `top_weight_pairs_n8_k16` | N = 8, K = 16, M = 4, P = 2, a full-scale tone reaching every element alike at 0.13125 cycles per sample, calibration (32767, 32767) everywhere, `exp_pairs` on every beam | Output samples bit for bit |
| `top_weight_dump_n4_k16` | The scene of `top_dump_weights` with M = 3. Beam 0 is overridden and keeps `exp_extreme` words, beams 1 and 2 are solved | Weight dump and output samples bit for bit |

In `top_weight_pairs_n8_k16` the tone sits a tenth of a bin above the centre
of bin 2, so its phase turns through a full circle in 20 frames and the
calibrated sample of bin 2 visits every quadrant with parts of up to 0.83 of
full scale. Bin 2 therefore holds every exponent (four pairs on each of the
four beams) at full-scale input. The calibrated samples of a tone cannot reach
the ends of both parts at once, because the analysis bank has a gain of 0.6 at
a bin centre and each calibration part stays below 2. The engine's unit test
covers those ends.
